// L2 slice property binding
`ifndef ALP_SLICE_FILL_BOUND
`define ALP_SLICE_FILL_BOUND 65535
`endif

bind alp_l2_slice alp_l2_slice_props #(
    .Cfg      (Cfg),
    .FillBound(`ALP_SLICE_FILL_BOUND)
) u_l2_slice_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (req_valid_i),
    .req_i       (req_i),
    .req_pop_i   (req_pop_o),
    .fill_valid_i(fill_valid_o),
    .fill_i      (fill_o),
    .fill_ready_i(fill_ready_i),
    .watch_core_i('0),
    .watch_miss_i('0)
);
