// L1 front-end property binding
bind alp_core_front alp_l1_front_props #(
    .Cfg   (Cfg),
    .CoreId(CoreId)
) u_l1_front_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fill_valid_i(fill_valid_i),
    .fill_i      (fill_i),
    .fill_pop_i  (fill_pop_o),
    .inv_valid_i (inv_valid_i),
    .inv_i       (inv_i),
    .inv_ack_i   (inv_ack_o)
);
