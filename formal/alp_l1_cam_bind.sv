// L1 CAM property binding
bind alp_l1_cam alp_l1_cam_props #(
    .Entries(Entries)
) u_l1_cam_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .inv_sweep_i(inv_sweep_i),
    .inv_group_i(inv_group_i),
    .inv_i      (inv_i),
    .valid_i    (valid_q)
);
