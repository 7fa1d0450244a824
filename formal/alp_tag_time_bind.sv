// Tag engine time bound binding
`ifndef ALP_TAG_CONTEXT_BOUND
`define ALP_TAG_CONTEXT_BOUND 65535
`endif
`ifndef ALP_TAG_BYPASS_BOUND
`define ALP_TAG_BYPASS_BOUND 65535
`endif
`ifndef ALP_TAG_REFUSAL_BOUND
`define ALP_TAG_REFUSAL_BOUND 65535
`endif
bind alp_tag_engine alp_tag_time_props #(
    .Cfg         (Cfg),
    .ContextBound(`ALP_TAG_CONTEXT_BOUND),
    .BypassBound (`ALP_TAG_BYPASS_BOUND),
    .RefusalBound(`ALP_TAG_REFUSAL_BOUND)
) u_tag_time_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .inv_valid_i(inv_valid_i),
    .inv_i      (inv_i)
);
