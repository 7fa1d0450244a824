// L1 receipt check property binding
bind alp_l1_epoch alp_l1_epoch_props #(
    .Cfg   (Cfg),
    .CoreId(CoreId)
) u_l1_epoch_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .inv_valid_i    (inv_valid_i),
    .inv_i          (inv_i),
    .epoch_i        (epoch_i),
    .check_item_i   (check_item_i),
    .check_epoch_i  (check_epoch_i),
    .check_current_i(check_current_o),
    .track_i        (1'b0)
);
