// Walk progress property binding
`ifndef ALP_WALK_GRANT_BOUND
`define ALP_WALK_GRANT_BOUND 255
`endif
`ifndef ALP_WALK_SEGMENT_BOUND
`define ALP_WALK_SEGMENT_BOUND 1023
`endif
`ifndef ALP_WALK_MEM_LATENCY
`define ALP_WALK_MEM_LATENCY 2
`endif
`ifndef ALP_WALK_CALM_BOUND
`define ALP_WALK_CALM_BOUND 16383
`endif
`ifndef ALP_WALK_REFUSAL_BOUND
`define ALP_WALK_REFUSAL_BOUND 16383
`endif
`ifndef ALP_WALK_PROOF_INVALIDATIONS
`define ALP_WALK_PROOF_INVALIDATIONS 0
`endif
`ifndef ALP_WALK_PROOF_SINGLE
`define ALP_WALK_PROOF_SINGLE 0
`endif
`ifndef ALP_WALK_PROOF_STALLS
`define ALP_WALK_PROOF_STALLS 0
`endif
`ifndef ALP_WALK_PROOF_EVERY_CYCLE
`define ALP_WALK_PROOF_EVERY_CYCLE 0
`endif
`ifndef ALP_WALK_PROOF_STALL_BUDGETS
`define ALP_WALK_PROOF_STALL_BUDGETS 0
`endif
`ifndef ALP_WALK_PROOF_HOLD
`define ALP_WALK_PROOF_HOLD 0
`endif
`ifndef ALP_WALK_RESULT_STALL
`define ALP_WALK_RESULT_STALL 0
`endif
`ifndef ALP_WALK_MEM_STALL
`define ALP_WALK_MEM_STALL 0
`endif

bind alp_walk_sched alp_walk_bound_props #(
    .Cfg          (Cfg),
    .GrantBound   (`ALP_WALK_GRANT_BOUND),
    .SegmentBound (`ALP_WALK_SEGMENT_BOUND),
    .MemLatency   (`ALP_WALK_MEM_LATENCY),
    .CalmBound    (`ALP_WALK_CALM_BOUND),
    .RefusalBound (`ALP_WALK_REFUSAL_BOUND),
    .Invalidations(`ALP_WALK_PROOF_INVALIDATIONS),
    .SingleWalk   (`ALP_WALK_PROOF_SINGLE),
    .Stalls       (`ALP_WALK_PROOF_STALLS),
    .EveryCycle   (`ALP_WALK_PROOF_EVERY_CYCLE),
    .StallBudgets (`ALP_WALK_PROOF_STALL_BUDGETS),
    .ResultStall  (`ALP_WALK_RESULT_STALL),
    .MemStall     (`ALP_WALK_MEM_STALL),
    .StarvingHold (`ALP_WALK_PROOF_HOLD)
) u_walk_bound_props (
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
    .intake_valid_i (intake_valid_q),
    .intake_i       (intake_q),
    .alloc_valid_i  (alloc_valid),
    .alloc_index_i  (alloc_index),
    .ctx_i          (ctx_q),
    .marked_i       (marked_q),
    .step_ready_i   (step_ready),
    .grant_i        (grant),
    .in_pipe_i      (in_pipe_q),
    .active_i       (active_q),
    .inv_busy_i     (inv_busy),
    .p1_valid_i     (p1_valid_q),
    .p1_index_i     (p1_index_q),
    .p1_op_i        (p1_op_q),
    .p1_ctx_i       (p1_ctx_q),
    .p2_valid_i     (p2_valid_q),
    .p2_index_i     (p2_index_q),
    .p2_op_i        (p2_op_q),
    .p2_ctx_i       (p2_ctx_q),
    .p2_amo_match_i (p2_amo_match_q),
    .p3_valid_i     (p3_valid_q),
    .p3_index_i     (p3_index_q),
    .p3_op_i        (p3_op_q),
    .p3_ctx_i       (p3_ctx_q),
    .p3_amo_match_i (p3_amo_match_q),
    .mem_push_i     (mem_push),
    .result_push_i  (result_push)
);
