// Tag engine time bound binding for proofs
`ifdef ALP_TAG_OPS_OFF
`define ALP_TAG_OPERATIONS 1'b0
`else
`define ALP_TAG_OPERATIONS 1'b1
`endif
bind alp_tag_engine alp_tag_time_props #(
    .Cfg         (Cfg),
    .ContextBound(`ALP_TAG_CONTEXT_BOUND),
    .BypassBound (`ALP_TAG_BYPASS_BOUND),
    .RefusalBound(`ALP_TAG_REFUSAL_BOUND),
    .MemLatency  (`ALP_TAG_MEM_LATENCY),
    .ResultStall (`ALP_TAG_RESULT_STALL),
    .Operations  (`ALP_TAG_OPERATIONS)
) u_tag_time_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .inv_valid_i(inv_valid_i),
    .inv_i      (inv_i)
);
