// Tag engine time bound properties
module alp_tag_time_props
  import alp_pkg::*;
  import alp_tag_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter int unsigned BypassDepth = 2,
    parameter int unsigned ContextBound = 65535,
    parameter int unsigned BypassBound = 65535,
    parameter int unsigned RefusalBound = 65535,
    parameter int unsigned MemLatency = 2,
    parameter int unsigned ResultStall = 0,
    parameter bit Operations = 1'b1,
    localparam int unsigned Contexts = Cfg.TagContexts,
    localparam int unsigned LongerBound = (ContextBound > BypassBound) ? ContextBound : BypassBound,
    localparam int unsigned LongestBound = (LongerBound > RefusalBound) ? LongerBound : RefusalBound,
    localparam int unsigned AgeWidth = $clog2(LongestBound + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Invalidation channel
    input logic inv_valid_i,
    input inv_t inv_i
);

  typedef logic [AgeWidth-1:0] age_t;

  // Count again from the first cycle of a tag-policy operation, which restarts contexts
  logic valid_q;
  logic restart;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= inv_valid_i;
  end

  assign restart = inv_valid_i && !valid_q && inv_i.op == INV_TAG_POLICY;

  // Age of the item in each context
  age_t context_age_q[Contexts];
  logic [Contexts-1:0] context_busy;
  logic [Contexts-1:0] context_load;

  always_comb begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      context_busy[index] = alp_tag_engine.step_q[index] != STEP_FREE;
      context_load[index] = alp_tag_engine.in_accept && !alp_tag_engine.in_bypass &&
          alp_tag_engine.free_index == index;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Contexts; index++) context_age_q[index] <= '0;
    end else begin
      for (int unsigned index = 0; index < Contexts; index++) begin
        if (context_load[index] || restart) context_age_q[index] <= age_t'(1);
        else if (context_age_q[index] != '1) context_age_q[index] <= context_age_q[index] + 1'b1;
      end
    end
  end

  // Age of the item in each bypass slot
  age_t slot_age_q[BypassDepth];
  logic [BypassDepth-1:0] slot_busy;
  logic [BypassDepth-1:0] slot_load;

  always_comb begin
    for (int unsigned slot = 0; slot < BypassDepth; slot++) begin
      int unsigned offset;
      offset = (slot >= 32'(alp_tag_engine.u_out.head_q)) ?
          slot - 32'(alp_tag_engine.u_out.head_q) :
          slot + BypassDepth - 32'(alp_tag_engine.u_out.head_q);
      slot_busy[slot] = offset < 32'(alp_tag_engine.u_out.count_q);
      slot_load[slot] = alp_tag_engine.bypass_push && 32'(alp_tag_engine.u_out.tail_q) == slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < BypassDepth; slot++) slot_age_q[slot] <= '0;
    end else begin
      for (int unsigned slot = 0; slot < BypassDepth; slot++) begin
        if (slot_load[slot]) slot_age_q[slot] <= age_t'(1);
        else if (slot_age_q[slot] != '1) slot_age_q[slot] <= slot_age_q[slot] + 1'b1;
      end
    end
  end

  // Cycles for which the result on offer has been refused
  age_t refused_q;
  logic refused;

  assign refused = alp_tag_engine.walk_valid_i && !alp_tag_engine.walk_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) refused_q <= '0;
    else if (!refused || restart) refused_q <= '0;
    else if (refused_q != '1) refused_q <= refused_q + 1'b1;
  end

  // An item still held when its bound runs out
  logic context_late;
  logic slot_late;

  logic refused_late;

  assign refused_late = refused && 32'(refused_q) >= RefusalBound;

  always_comb begin
    context_late = 1'b0;
    for (int unsigned index = 0; index < Contexts; index++) begin
      if (context_busy[index] && 32'(context_age_q[index]) >= ContextBound) context_late = 1'b1;
    end
    slot_late = 1'b0;
    for (int unsigned slot = 0; slot < BypassDepth; slot++) begin
      if (slot_busy[slot] && 32'(slot_age_q[slot]) >= BypassBound) slot_late = 1'b1;
    end
  end

`ifdef FORMAL
  // Cycle budgets at the worst latency, arbitration and stalls
  localparam int unsigned N = MemLatency;
  localparam int unsigned S = ResultStall;
  localparam int unsigned ProcessBound = Operations ? 3 * N + 23 : 2 * N + 23;
  localparam int unsigned OutputBound = 4 * S + 3;

  // Cycles after the pass in hand, four for each pass and N + 3 for each read
  function automatic int unsigned after_pass(tag_step_e step, logic desc);
    if (step == STEP_LOOKUP && !desc) return 2 * N + 18;
    if (step == STEP_FILL && !desc) return N + 11;
    if (step == STEP_LOOKUP) return N + 7;
    return 0;
  endfunction

  // Lost arbitration in the cycle before
  logic [Contexts-1:0] want_pass;
  logic [Contexts-1:0] want_read;
  logic [Contexts-1:0] lost_pass_q;
  logic [Contexts-1:0] lost_read_q;
  logic [Contexts-1:0] context_done;
  age_t done_age_q[Contexts];

  always_comb begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      want_pass[index] = alp_tag_engine.want_pass[index];
      want_read[index] = alp_tag_engine.want_read[index];
      context_done[index] = alp_tag_engine.step_q[index] == STEP_DONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_pass_q <= '0;
      lost_read_q <= '0;
      for (int unsigned index = 0; index < Contexts; index++) done_age_q[index] <= '0;
    end else begin
      for (int unsigned index = 0; index < Contexts; index++) begin
        lost_pass_q[index] <= want_pass[index] && !alp_tag_engine.flush &&
            !(alp_tag_engine.pick_take && alp_tag_engine.pick_index == index);
        lost_read_q[index] <= want_read[index] && !alp_tag_engine.flush &&
            !(alp_tag_engine.issue_take && alp_tag_engine.issue_index == index);
        if (!context_done[index]) done_age_q[index] <= '0;
        else if (done_age_q[index] != '1) done_age_q[index] <= done_age_q[index] + 1'b1;
      end
    end
  end

  // Cycles until a context reaches its done step
  int unsigned remaining[Contexts];

  always_comb begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      tag_step_e step;
      logic desc;
      logic queued;
      int unsigned read_left;
      step = alp_tag_engine.step_q[index];
      desc = alp_tag_engine.desc_q[index];
      queued = alp_tag_engine.mem_valid_q &&
          32'(alp_tag_engine.mem_req_q.src[MemSrcIdWidth-2:0]) == index;
      if (step == STEP_READ) read_left = lost_read_q[index] ? N + 2 : N + 3;
      else if (queued) read_left = N + 1;
      else read_left = N + 1 - 32'(alp_tag_engine_fv.read_age_q[index]);
      remaining[index] = 0;
      if (step == STEP_LOOKUP || step == STEP_FILL) begin
        if (alp_tag_engine.p2_valid_q && alp_tag_engine.p2_index_q == index) begin
          remaining[index] = alp_tag_engine.p2_killed_q ? 5 : 1;
        end else if (alp_tag_engine.p1_valid_q && alp_tag_engine.p1_index_q == index) begin
          remaining[index] = 2;
        end else begin
          remaining[index] = lost_pass_q[index] ? 3 : 4;
        end
        remaining[index] = remaining[index] + after_pass(step, desc);
      end else if (step == STEP_READ || step == STEP_WAIT) begin
        remaining[index] = read_left + (alp_tag_engine.discard_q[index] ? 2 * N + 22 :
            desc ? 4 : N + 15);
      end
    end
  end

  // Turns of the output register left before a context or a queued result takes it
  int unsigned first_free;
  int unsigned done_turns[Contexts];
  int unsigned slot_turns[BypassDepth];

  always_comb begin
    first_free = alp_tag_engine.fill_valid_o ? S - 32'(alp_tag_engine_fv.stall_q) : 0;
    for (int unsigned index = 0; index < Contexts; index++) begin
      done_turns[index] = (alp_tag_engine.u_out.prefer_bypass_q ? 1 : 0) +
          (alp_tag_engine.u_out.u_done_arb.priority_q[index] ? 0 : 2);
    end
    for (int unsigned slot = 0; slot < BypassDepth; slot++) begin
      int unsigned offset;
      offset = (slot >= 32'(alp_tag_engine.u_out.head_q)) ?
          slot - 32'(alp_tag_engine.u_out.head_q) :
          slot + BypassDepth - 32'(alp_tag_engine.u_out.head_q);
      slot_turns[slot] = (alp_tag_engine.u_out.prefer_bypass_q ? 0 : 1) + 2 * offset;
    end
  end

  logic helper_budget;

  always_comb begin
    helper_budget = 32'(alp_tag_engine_fv.stall_q) <= S &&
        (alp_tag_engine.fill_valid_o || alp_tag_engine_fv.stall_q == '0);
    for (int unsigned index = 0; index < Contexts; index++) begin
      logic queued;
      queued = alp_tag_engine.mem_valid_q &&
          32'(alp_tag_engine.mem_req_q.src[MemSrcIdWidth-2:0]) == index;
      helper_budget = helper_budget && (!alp_tag_engine_fv.owed_q[index] ||
          (alp_tag_engine_fv.read_age_q[index] != '0 &&
           32'(alp_tag_engine_fv.read_age_q[index]) <= N));
      helper_budget = helper_budget && (!alp_tag_engine.discard_q[index] || !queued);
      if (want_pass[index] && lost_pass_q[index]) begin
        helper_budget = helper_budget && alp_tag_engine.pick_index == index;
      end
      if (want_read[index] && lost_read_q[index]) begin
        helper_budget = helper_budget && alp_tag_engine.issue_index == index;
      end
      if (context_busy[index] && !context_done[index]) begin
        helper_budget = helper_budget &&
            32'(context_age_q[index]) + remaining[index] <= ProcessBound;
      end
      if (context_done[index]) begin
        helper_budget = helper_budget &&
            32'(context_age_q[index]) <= ProcessBound + 32'(done_age_q[index]) &&
            32'(done_age_q[index]) + first_free + done_turns[index] * (S + 1) <= OutputBound;
      end
    end
    for (int unsigned index = 0; index < Contexts; index++) begin
      if (refused_q != '0 && context_busy[index]) begin
        helper_budget = helper_budget && context_age_q[index] > refused_q;
      end
    end
    for (int unsigned slot = 0; slot < BypassDepth; slot++) begin
      if (refused_q != '0 && slot_busy[slot]) begin
        helper_budget = helper_budget && slot_age_q[slot] > refused_q;
      end
      if (slot_busy[slot]) begin
        helper_budget = helper_budget && slot_age_q[slot] != '0 &&
            32'(slot_age_q[slot]) + first_free + slot_turns[slot] * (S + 1) <= 4 * S + 4;
      end
    end
  end

  helper_time_budget :
  assert property (@(posedge clk_i) !rst_ni || helper_budget);
`endif

`ifdef FORMAL
  context_in_time :
  assert property (@(posedge clk_i) !rst_ni || !context_late);
  bypass_in_time :
  assert property (@(posedge clk_i) !rst_ni || !slot_late);
  refusal_in_time :
  assert property (@(posedge clk_i) !rst_ni || !refused_late);
`else
  // An item that needs a table read leaves its context for the output within its bound, and
  // one that needs none leaves the bypass queue within its own
  alp_tag_context_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !context_late);
  alp_tag_bypass_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !slot_late);

  // A result on offer is refused for no more cycles than the longest hold of a context
  alp_tag_refusal_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !refused_late);
`endif

endmodule
