// Slice acknowledgment property binding
bind alp_l2_inv alp_shootdown_target_props u_slice_target_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .inv_valid_i(inv_valid_i),
    .inv_ack_i  (inv_ack_o)
);
