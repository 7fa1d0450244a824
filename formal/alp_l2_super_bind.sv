// Superpage array property binding
bind alp_l2_super alp_l2_super_props #(
    .Entries(Entries)
) u_l2_super_props (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .flash_i            (flash_i),
    .inv_i              (inv_i),
    .fill_i             (s3_fill_i),
    .fill_entry_i       (s3_fill_entry_i),
    .fill_guest_region_i(s3_fill_guest_region_i),
    .valid_i            (valid_q)
);
