// Walk scheduler properties
module alp_walk_sched_props
  import alp_pkg::*;
  import alp_walk_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type mem_rsp_t = alp_pkg::mem_rsp_t,
    parameter type walk_ctx_t = alp_walk_pkg::walk_ctx_t,
    parameter int unsigned ResultBound = 65535,
    parameter int unsigned StepWaitBound = 255,
    parameter int unsigned ContextBound = 65535,
    localparam int unsigned Walkers = Cfg.NumWalkers,
    localparam int unsigned ContextWidth = (Walkers > 1) ? $clog2(Walkers) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk requests and results
    input logic      walk_valid_i [Cfg.NumSlices],
    input walk_req_t walk_i       [Cfg.NumSlices],
    input logic      walk_ready_i [Cfg.NumSlices],
    input logic      result_valid_i,
    input walk_rsp_t result_i,
    input logic      result_ready_i,

    // Memory port
    input logic     mem_req_valid_i,
    input mem_req_t mem_req_i,
    input logic     mem_req_ready_i,
    input logic     mem_rsp_valid_i,
    input mem_rsp_t mem_rsp_i,

    // Contexts
    input logic                    alloc_valid_i,
    input logic [ContextWidth-1:0] alloc_index_i,
    input walk_ctx_t               ctx_i        [Walkers],
    input logic [Walkers-1:0]      step_ready_i,
    input logic [Walkers-1:0]      grant_i
);

  localparam int unsigned KeyWidth = SliceIdWidth + SliceMissIdWidth;
  localparam int unsigned Keys = 1 << KeyWidth;
  localparam int unsigned AgeWidth = $clog2(ResultBound + 1);
  localparam int unsigned WaitWidth = $clog2(StepWaitBound + 1);

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [WaitWidth-1:0] wait_t;

  // Walks accepted from the slices, one per cycle
  logic accept;
  key_t accept_key;
  key_t result_key;
  logic result_take;
  logic mem_take;

  always_comb begin
    accept = 1'b0;
    accept_key = '0;
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      if (walk_valid_i[slice] && walk_ready_i[slice]) begin
        accept = 1'b1;
        accept_key = {walk_i[slice].slice, walk_i[slice].miss_id};
      end
    end
  end

  assign result_take = result_valid_i && result_ready_i;
  assign result_key = {result_i.slice, result_i.miss_id};
  assign mem_take = mem_req_valid_i && mem_req_ready_i;

  // Track each walk until its result
  logic [Keys-1:0] walk_pending_q;
  age_t            walk_age_q     [Keys];
  logic [Keys-1:0] walk_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_pending_q <= '0;
      for (int unsigned key = 0; key < Keys; key++) walk_age_q[key] <= '0;
    end else begin
      for (int unsigned key = 0; key < Keys; key++) begin
        if (walk_pending_q[key] && walk_age_q[key] != age_t'(ResultBound)) begin
          walk_age_q[key] <= walk_age_q[key] + age_t'(1);
        end
        if (result_take && result_key == key_t'(key)) walk_pending_q[key] <= 1'b0;
        if (accept && accept_key == key_t'(key)) begin
          walk_pending_q[key] <= 1'b1;
          walk_age_q[key] <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned key = 0; key < Keys; key++) begin
      walk_late[key] = walk_pending_q[key] && walk_age_q[key] >= age_t'(ResultBound);
    end
  end

  // Track each context's memory access until its answer
  logic [Walkers-1:0] access_owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_owed_q <= '0;
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (mem_rsp_valid_i && int'(mem_rsp_i.src) == walker) access_owed_q[walker] <= 1'b0;
        if (mem_take && int'(mem_req_i.src) == walker) access_owed_q[walker] <= 1'b1;
      end
    end
  end

  // Cycles a context has been ready to step without a grant
  wait_t              step_wait_q [Walkers];
  logic [Walkers-1:0] step_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned walker = 0; walker < Walkers; walker++) step_wait_q[walker] <= '0;
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (!step_ready_i[walker] || grant_i[walker]) begin
          step_wait_q[walker] <= '0;
        end else if (step_wait_q[walker] != wait_t'(StepWaitBound)) begin
          step_wait_q[walker] <= step_wait_q[walker] + wait_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      step_late[walker] = step_wait_q[walker] >= wait_t'(StepWaitBound);
    end
  end

  // Cycles since each context took its walk
  localparam int unsigned HoldWidth = $clog2(ContextBound + 1);

  typedef logic [HoldWidth-1:0] hold_t;

  hold_t              hold_q    [Walkers];
  logic [Walkers-1:0] hold_late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned walker = 0; walker < Walkers; walker++) hold_q[walker] <= '0;
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (alloc_valid_i && alloc_index_i == ContextWidth'(walker)) begin
          hold_q[walker] <= '0;
        end else if (ctx_i[walker].phase != PH_IDLE && hold_q[walker] != hold_t'(ContextBound)) begin
          hold_q[walker] <= hold_q[walker] + hold_t'(1);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      hold_late[walker] = ctx_i[walker].phase != PH_IDLE && hold_q[walker] >= hold_t'(ContextBound);
    end
  end

  // Conditions checked every cycle
  logic result_expected;
  logic access_single;
  logic answer_awaited;
  logic alloc_free;
  logic within_bound;
  logic steps_in_time;
  logic contexts_in_time;

  assign result_expected = !result_take || walk_pending_q[result_key];
  assign access_single = !mem_take ||
      (int'(mem_req_i.src) < Walkers && !access_owed_q[ContextWidth'(mem_req_i.src)]);
  assign answer_awaited = !mem_rsp_valid_i || (int'(mem_rsp_i.src) < Walkers &&
      ctx_i[ContextWidth'(mem_rsp_i.src)].phase inside {PH_WAIT, PH_AMO_WAIT});
  assign alloc_free = !alloc_valid_i || ctx_i[alloc_index_i].phase == PH_IDLE;
  assign within_bound = walk_late == '0;
  assign steps_in_time = step_late == '0;
  assign contexts_in_time = hold_late == '0;

`ifdef FORMAL
  // One-expression forms for the property checker
  result_for_walk :
  assert property (@(posedge clk_i) !rst_ni || result_expected);
  one_access_per_context :
  assert property (@(posedge clk_i) !rst_ni || access_single);
  answer_to_waiting_context :
  assert property (@(posedge clk_i) !rst_ni || answer_awaited);
  alloc_to_idle_context :
  assert property (@(posedge clk_i) !rst_ni || alloc_free);
  walk_in_time :
  assert property (@(posedge clk_i) !rst_ni || within_bound);
  step_in_time :
  assert property (@(posedge clk_i) !rst_ni || steps_in_time);
  context_in_time :
  assert property (@(posedge clk_i) !rst_ni || contexts_in_time);
`else
  // One result per walk
  alp_walk_sched_result_for_walk :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_take |-> walk_pending_q[result_key]);

  // One walk and one access per context
  alp_walk_sched_alloc_to_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_valid_i |-> ctx_i[alloc_index_i].phase == PH_IDLE);
  alp_walk_sched_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_take |-> !access_owed_q[ContextWidth'(mem_req_i.src)]);
  alp_walk_sched_answer_awaited :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rsp_valid_i |-> ctx_i[ContextWidth'(mem_rsp_i.src)].phase inside {PH_WAIT, PH_AMO_WAIT});

  // A context ready to step is granted within the bound
  for (genvar walker = 0; walker < Walkers; walker++) begin : gen_step_checks
    alp_walk_sched_step_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_ready_i[walker] |-> ##[0:StepWaitBound - 1] grant_i[walker] || !step_ready_i[walker]);
  end

  // Every context ends its walk within the bound
  for (genvar walker = 0; walker < Walkers; walker++) begin : gen_context_checks
    alp_walk_sched_context_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        alloc_valid_i && alloc_index_i == ContextWidth'(walker) |-> ##[1:ContextBound]
        ctx_i[walker].phase == PH_IDLE);
  end

  // Every walk ends within the bound
  property finished_in_time;
    key_t key;
    (accept, key = accept_key) |-> ##[1:ResultBound] result_take && result_key == key;
  endproperty
  alp_walk_sched_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finished_in_time);
`endif

endmodule
