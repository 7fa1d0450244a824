// Core front-end property binding
`ifndef ALP_CORE_RESPONSE_BOUND
`define ALP_CORE_RESPONSE_BOUND 65535
`endif

bind alp_core_front alp_core_front_props #(
    .Cfg          (Cfg),
    .ResponseBound(`ALP_CORE_RESPONSE_BOUND)
) u_core_front_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_valid_i(req_valid),
    .req_i      (req),
    .req_ready_i(req_ready),
    .rsp_valid_i(rsp_valid),
    .rsp_i      (rsp),
    .watch_tag_i('0)
);
