// Shootdown controller property binding
bind alp_top alp_shootdown_props #(
    .Cfg(Cfg)
) u_shootdown_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .inv_valid_i(u_inv_net.inv_valid_o),
    .inv_i      (u_inv_net.inv_o),
    .epoch_i    (u_inv_net.epoch_o),
    .ack_i      (u_inv_net.ack_vector)
);

bind alp_top alp_shootdown_hold_props u_shootdown_hold_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .starving_i(u_shootdown.walk_starving_i),
    .hold_i    (u_shootdown.hold_o),
    .running_i (u_shootdown.running_q)
);

bind alp_top alp_shootdown_order_props #(
    .Cfg        (Cfg),
    .Outstanding(16)
) u_shootdown_order_props (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .fence_valid_i    (fence_req_valid_i),
    .fence_ready_i    (fence_req_ready_o),
    .fence_i          (fence_req_i),
    .fence_ack_valid_i(fence_ack_valid_o),
    .fence_ack_i      (fence_ack_o),
    .cmd_valid_i      (u_shootdown.cmd_valid_i),
    .cmd_ready_i      (u_shootdown.cmd_ready_o),
    .cmd_hpa_first_i  (u_shootdown.cmd_hpa_first_i),
    .cmd_hpa_last_i   (u_shootdown.cmd_hpa_last_i),
    .cmd_done_i       (u_shootdown.cmd_done_o),
    .inv_valid_i      (u_inv_net.inv_valid_o),
    .inv_i            (u_inv_net.inv_o),
    .ack_i            (u_inv_net.ack_vector)
);
