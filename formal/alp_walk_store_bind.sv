// Store walk result property binding
bind alp_walk_sched alp_walk_store_props #(
    .Cfg(Cfg)
) u_walk_store_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .walk_valid_i   (walk_valid_i),
    .walk_i         (walk_i),
    .walk_ready_i   (walk_ready_o),
    .result_valid_i (result_valid_o),
    .result_i       (result_o),
    .result_ready_i (result_ready_i),
    .mem_rsp_valid_i(mem_rsp_valid_i),
    .mem_rsp_i      (mem_rsp_i),
    .intake_valid_i (intake_valid_q),
    .intake_i       (intake_q),
    .ctx_i          (ctx_q),
    .p3_valid_i     (p3_valid_q),
    .p3_index_i     (p3_index_q),
    .p3_op_i        (p3_op_q),
    .p3_ctx_i       (p3_ctx_q),
    .result_push_i  (result_push),
    .push_result_i  (step_result),
    .mem_push_i     (mem_push),
    .push_req_i     (step_mem_req)
);
