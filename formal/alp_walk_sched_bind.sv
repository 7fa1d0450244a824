// Walk scheduler property binding
`ifndef ALP_WALK_RESULT_BOUND
`define ALP_WALK_RESULT_BOUND 65535
`endif
`ifndef ALP_WALK_CONTEXT_BOUND
`define ALP_WALK_CONTEXT_BOUND 65535
`endif
`ifndef ALP_WALK_STEP_WAIT_BOUND
`define ALP_WALK_STEP_WAIT_BOUND 255
`endif

bind alp_walk_sched alp_walk_sched_props #(
    .Cfg          (Cfg),
    .ResultBound  (`ALP_WALK_RESULT_BOUND),
    .StepWaitBound(`ALP_WALK_STEP_WAIT_BOUND),
    .ContextBound (`ALP_WALK_CONTEXT_BOUND)
) u_walk_sched_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .walk_valid_i   (walk_valid_i),
    .walk_i         (walk_i),
    .walk_ready_i   (walk_ready_o),
    .result_valid_i (result_valid_o),
    .result_i       (result_o),
    .result_ready_i (result_ready_i),
    .mem_req_valid_i(mem_req_valid_o),
    .mem_req_i      (mem_req_o),
    .mem_req_ready_i(mem_req_ready_i),
    .mem_rsp_valid_i(mem_rsp_valid_i),
    .mem_rsp_i      (mem_rsp_i),
    .alloc_valid_i  (alloc_valid),
    .alloc_index_i  (alloc_index),
    .ctx_i          (ctx_q),
    .step_ready_i   (step_ready),
    .grant_i        (grant)
);
