// Tag engine flow invariants for induction
module alp_tag_flow_props
  import alp_pkg::*;
  import alp_tag_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter int unsigned BypassDepth = 2,
    localparam int unsigned Contexts = Cfg.TagContexts
) (
    input logic clk_i,
    input logic rst_ni
);

  // Passes in flight belong to a context that waits for them, in the step they were taken in
  logic helper_pipe;

  always_comb begin
    helper_pipe = !(alp_tag_engine.p1_valid_q && alp_tag_engine.p2_valid_q &&
        alp_tag_engine.p1_index_q == alp_tag_engine.p2_index_q);
    if (alp_tag_engine.p1_valid_q) begin
      helper_pipe = helper_pipe && alp_tag_engine.in_pipe_q[alp_tag_engine.p1_index_q] &&
          32'(alp_tag_engine.p1_index_q) < Contexts &&
          alp_tag_engine.p1_fill_q ==
          (alp_tag_engine.step_q[alp_tag_engine.p1_index_q] == STEP_FILL) &&
          (alp_tag_engine.step_q[alp_tag_engine.p1_index_q] == STEP_FILL ||
           alp_tag_engine.step_q[alp_tag_engine.p1_index_q] == STEP_LOOKUP) &&
          alp_tag_engine.p1_desc_q == alp_tag_engine.desc_q[alp_tag_engine.p1_index_q];
    end
    if (alp_tag_engine.p2_valid_q) begin
      helper_pipe = helper_pipe && alp_tag_engine.in_pipe_q[alp_tag_engine.p2_index_q] &&
          32'(alp_tag_engine.p2_index_q) < Contexts &&
          (alp_tag_engine.step_q[alp_tag_engine.p2_index_q] == STEP_FILL ||
           alp_tag_engine.step_q[alp_tag_engine.p2_index_q] == STEP_LOOKUP);
    end
    if (alp_tag_engine.p2_valid_q && !alp_tag_engine.p2_killed_q) begin
      helper_pipe = helper_pipe && alp_tag_engine.p2_fill_q ==
          (alp_tag_engine.step_q[alp_tag_engine.p2_index_q] == STEP_FILL) &&
          alp_tag_engine.p2_desc_q == alp_tag_engine.desc_q[alp_tag_engine.p2_index_q];
    end
    for (int unsigned index = 0; index < Contexts; index++) begin
      helper_pipe = helper_pipe && (!alp_tag_engine.in_pipe_q[index] ||
          (alp_tag_engine.p1_valid_q && alp_tag_engine.p1_index_q == index) ||
          (alp_tag_engine.p2_valid_q && alp_tag_engine.p2_index_q == index));
      helper_pipe = helper_pipe && alp_tag_engine.step_q[index] inside {STEP_FREE, STEP_LOOKUP,
          STEP_READ, STEP_WAIT, STEP_FILL, STEP_DONE};
    end
  end

  // A read in flight, queued or owed by memory, belongs to one waiting context
  logic helper_reads;

  always_comb begin
    helper_reads = !alp_tag_engine.mem_valid_q ||
        (alp_tag_engine.mem_req_q.src[MemSrcIdWidth-1] &&
         32'(alp_tag_engine.mem_req_q.src[MemSrcIdWidth-2:0]) < Contexts);
    for (int unsigned index = 0; index < Contexts; index++) begin
      logic queued;
      logic owed;
      queued = alp_tag_engine.mem_valid_q &&
          32'(alp_tag_engine.mem_req_q.src[MemSrcIdWidth-2:0]) == index;
      owed = alp_tag_engine_fv.owed_q[index];
      if (queued || owed) begin
        helper_reads = helper_reads && !(queued && owed) &&
            alp_tag_engine.step_q[index] == STEP_WAIT;
      end
      if (alp_tag_engine.step_q[index] == STEP_WAIT) begin
        helper_reads = helper_reads && (queued || owed);
      end
      if (alp_tag_engine.discard_q[index]) begin
        helper_reads = helper_reads && alp_tag_engine.step_q[index] == STEP_WAIT;
      end
    end
  end

  // The bypass queue keeps its shape
  logic helper_queue;
  int unsigned queue_end;

  always_comb begin
    queue_end = 32'(alp_tag_engine.u_out.head_q) + 32'(alp_tag_engine.u_out.count_q);
    if (queue_end >= BypassDepth) queue_end = queue_end - BypassDepth;
    helper_queue = 32'(alp_tag_engine.u_out.count_q) <= BypassDepth &&
        32'(alp_tag_engine.u_out.head_q) < BypassDepth &&
        32'(alp_tag_engine.u_out.tail_q) == queue_end;
  end

  // Every arbiter keeps one priority mark
  logic helper_marks;

  function automatic logic single(logic [Contexts-1:0] mark);
    return mark != '0 && (mark & (mark - 1'b1)) == '0;
  endfunction

  logic pass_mark;
  logic read_mark;
  logic done_mark;

  assign pass_mark = single(alp_tag_engine.u_pass_arb.priority_q);
  assign read_mark = single(alp_tag_engine.u_read_arb.priority_q);
  assign done_mark = single(alp_tag_engine.u_out.u_done_arb.priority_q);
  assign helper_marks = pass_mark && read_mark && done_mark;

  helper_flow_marks :
  assert property (@(posedge clk_i) !rst_ni || helper_marks);
  helper_flow_pipe :
  assert property (@(posedge clk_i) !rst_ni || helper_pipe);
  helper_flow_reads :
  assert property (@(posedge clk_i) !rst_ni || helper_reads);
  helper_flow_queue :
  assert property (@(posedge clk_i) !rst_ni || helper_queue);

endmodule
