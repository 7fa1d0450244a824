// Core front-end bound under invalidations, binding
`ifndef ALP_CORE_QUIET_BOUND
`define ALP_CORE_QUIET_BOUND 65535
`endif

bind alp_core_front alp_core_front_inv_props #(
    .QuietBound(`ALP_CORE_QUIET_BOUND)
) u_core_front_inv_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid),
    .req_i      (req),
    .req_ready_i(req_ready),
    .rsp_valid_i(rsp_valid),
    .rsp_i      (rsp),
    .inv_valid_i(inv_valid_i),
    .watch_tag_i('0)
);
