// Fill link credit property binding
`ifndef ALP_CORE_CREDIT_STALL
`define ALP_CORE_CREDIT_STALL \
  (Cfg.RespWaitEntries + Cfg.NumSlices + 2 * ((Cfg.NumSlices + 2) / 3) + 1)
`endif

bind alp_xbar alp_core_front_link_props #(
    .Cfg        (Cfg),
    .CreditStall(`ALP_CORE_CREDIT_STALL)
) u_core_front_link_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .fill_ready_i(slice_fill_ready_o)
);
