// Walk scheduler acknowledgment property binding
bind alp_walk_sched alp_shootdown_target_props u_walk_target_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .inv_valid_i(inv_valid_i),
    .inv_ack_i  (inv_ack_o)
);
