// L2 slice fill epoch property binding
bind alp_l2_slice alp_l2_slice_epoch_props #(
    .Cfg(Cfg)
) u_l2_slice_epoch_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (req_valid_i),
    .req_i       (req_i),
    .req_pop_i   (req_pop_o),
    .fill_valid_i(fill_valid_o),
    .fill_i      (fill_o),
    .fill_ready_i(fill_ready_i),
    .inv_valid_i (inv_valid_i),
    .epoch_i     (epoch_i),
    .watch_core_i('0),
    .watch_miss_i('0)
);
