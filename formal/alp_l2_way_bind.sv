// Slice way array and receipt property binding
bind alp_l2_slice alp_l2_way_props #(
    .Cfg(Cfg)
) u_way_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .inv_valid_i  (inv_valid_i),
    .inv_i        (inv_i),
    .inv_ack_i    (inv_ack_o),
    .flash_i      (inv_flash),
    .busy_i       (inv_busy),
    .acked_i      (u_inv.acked_q),
    .write_slot_i (write_slot),
    .abort_i      (install_abort),
    .super_i      (install_super),
    .set_i        (s3_set_q),
    .way_i        (target_way),
    .entry_i      (install_entry),
    .gpa_vpn_i    (u_fill.rsp_q.fill.gpa_vpn),
    .g_leaf_512g_i(u_fill.rsp_q.fill.g_leaf_512g),
    .item_epoch_i (u_fill.rsp_q.fill.epoch),
    .valid_i      (u_ways.valid_q)
);
