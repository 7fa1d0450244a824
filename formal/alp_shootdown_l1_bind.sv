// L1 acknowledgment property binding
bind alp_l1_epoch alp_shootdown_target_props u_l1_target_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .inv_valid_i(inv_valid_i),
    .inv_ack_i  (inv_ack_o)
);
