// Core front-end property binding
`ifndef ALP_CORE_RESPONSE_BOUND
`define ALP_CORE_RESPONSE_BOUND 65535
`endif

`ifndef ALP_CORE_HOLD_BOUND
`define ALP_CORE_HOLD_BOUND \
  (Cfg.RespWaitEntries + Cfg.NumSlices + 2 * ((Cfg.NumSlices + 2) / 3))
`endif

bind alp_core_front alp_core_front_props #(
    .Cfg          (Cfg),
    .l1_fill_t    (l1_fill_t),
    .ResponseBound(`ALP_CORE_RESPONSE_BOUND),
    .HoldBound    (`ALP_CORE_HOLD_BOUND)
) u_core_front_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (req_valid),
    .req_i       (req),
    .req_ready_i (req_ready),
    .rsp_valid_i (rsp_valid),
    .rsp_i       (rsp),
    .fill_valid_i(fill_valid_i),
    .fill_i      (fill_i),
    .fill_pop_i  (fill_pop_o),
    .copy_ready_i(copy_ready),
    .inv_valid_i (inv_valid_i),
    .watch_tag_i ('0)
);
