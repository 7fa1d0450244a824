// Tag engine stale attribute property binding
bind alp_tag_engine alp_tag_stale_props #(
    .Cfg(Cfg)
) u_tag_stale_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .watch_i     (1'b1),
    .inv_valid_i (inv_valid_i),
    .inv_i       (inv_i),
    .inv_ack_i   (inv_ack_o),
    .fill_valid_i(fill_valid_o),
    .fill_i      (fill_o)
);
