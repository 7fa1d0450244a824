// Walk scheduler invalidation property binding
bind alp_walk_sched alp_walk_inv_props u_walk_inv_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .inv_valid_i     (inv_valid_i),
    .inv_ack_i       (inv_ack_o),
    .cache_clear_i   ({u_vs_nonleaf.inv_start_i, u_g_nonleaf.inv_start_i, u_g_leaf.inv_start_i}),
    .cache_install_i ({vs_install, g_nonleaf_install, g_leaf_install}),
    .install_marked_i(marked_q[p3_index_q])
);
