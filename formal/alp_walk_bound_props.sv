// Walk progress properties
module alp_walk_bound_props
  import alp_pkg::*;
  import alp_walk_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type mem_rsp_t = alp_pkg::mem_rsp_t,
    parameter type walk_ctx_t = alp_walk_pkg::walk_ctx_t,
    parameter int unsigned GrantBound = 255,
    parameter int unsigned SegmentBound = 1023,
    parameter int unsigned MemLatency = 2,
    parameter int unsigned CalmBound = 16383,
    parameter int unsigned RefusalBound = 16383,
    // Proof settings: invalidations on, or one walk at a time
    parameter bit Invalidations = 1'b0,
    parameter bit SingleWalk = 1'b0,
    parameter bit Stalls = 1'b0,
    // Count the grant wait in every cycle, operation cycles included
    parameter bit EveryCycle = 1'b0,
    // Keep the time budgets with stalled ports: the result port holds an offered result for at
    // most ResultStall cycles and the memory-request port an offered access for MemStall
    parameter bit StallBudgets = 1'b0,
    parameter int unsigned ResultStall = 0,
    parameter int unsigned MemStall = 0,
    // Operations may start only while the starving output was low two cycles before, as the
    // shootdown controller's hold gives through the network register. The budgets then count
    // the cycles outside operations, and the bounds from acceptance count every cycle.
    parameter bit StarvingHold = 1'b0,
    localparam int unsigned Walkers = Cfg.NumWalkers,
    localparam int unsigned ContextWidth = (Walkers > 1) ? $clog2(Walkers) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk requests and results
    input logic      walk_valid_i  [Cfg.NumSlices],
    input walk_req_t walk_i        [Cfg.NumSlices],
    input logic      walk_ready_i  [Cfg.NumSlices],
    input logic      result_valid_i,
    input walk_rsp_t result_i,
    input logic      result_ready_i,

    // Memory port
    input logic     mem_req_valid_i,
    input mem_req_t mem_req_i,
    input logic     mem_req_ready_i,
    input logic     mem_rsp_valid_i,
    input mem_rsp_t mem_rsp_i,

    // Intake and contexts
    input logic                         intake_valid_i,
    input walk_req_t                    intake_i,
    input logic                         alloc_valid_i,
    input logic      [ContextWidth-1:0] alloc_index_i,
    input walk_ctx_t                    ctx_i         [Walkers],
    input logic      [     Walkers-1:0] marked_i,
    input logic      [     Walkers-1:0] step_ready_i,
    input logic      [     Walkers-1:0] grant_i,
    input logic      [     Walkers-1:0] in_pipe_i,
    input logic                         active_i,
    input logic                         inv_busy_i,

    // Step pipeline
    input logic                         p1_valid_i,
    input logic      [ContextWidth-1:0] p1_index_i,
    input step_op_e                     p1_op_i,
    input walk_ctx_t                    p1_ctx_i,
    input logic                         p2_valid_i,
    input logic      [ContextWidth-1:0] p2_index_i,
    input step_op_e                     p2_op_i,
    input walk_ctx_t                    p2_ctx_i,
    input logic                         p2_amo_match_i,
    input logic                         p3_valid_i,
    input logic      [ContextWidth-1:0] p3_index_i,
    input step_op_e                     p3_op_i,
    input walk_ctx_t                    p3_ctx_i,
    input logic                         p3_amo_match_i,
    input logic                         mem_push_i,
    input logic                         result_push_i
);

  localparam int unsigned KeyWidth = SliceIdWidth + SliceMissIdWidth;
  localparam int unsigned Keys = 1 << KeyWidth;
  // Long result stalls push the request bound past 16 bits
  localparam int unsigned CostWidth = (StallBudgets && StarvingHold) ? 20 :
      (StallBudgets || StarvingHold) ? 18 : 16;
  localparam int unsigned HoldWidth = CostWidth;
  localparam int unsigned SegmentWidth = $clog2(SegmentBound + 2);
  localparam int unsigned WaitWidth = $clog2(GrantBound + 2);
  localparam int unsigned AgeWidth = $clog2(MemLatency + 2);

  // A step spends four cycles in the pipeline, plus a cycle's wait while another context steps.
  // A stalled result port can fill the result queue, and a waiting context then waits for up
  // to two pops besides the grant it loses.
  localparam int unsigned GrantWait = SingleWalk ? 0 : (StallBudgets ? 2 * ResultStall + 3 : 1);
  localparam int unsigned StepCost = 4 + GrantWait;

  // An access queued behind the other context's waits for two stalls and a pop
  localparam int unsigned QueueWait = StallBudgets ? 2 * MemStall : 0;

  // A result waits behind at most three others in the result queue
  localparam int unsigned ResultWait = StallBudgets ? ResultQueueDepth * (ResultStall + 1) : 0;
  localparam int unsigned StallWidth = $clog2(ResultStall + MemStall + 2);

  // Restarts a walk can take: up to the starving mark, and one more from an operation that
  // starts before the hold can reach the channel
  localparam int unsigned HeldLives = StarvingRestarts + 1;
  localparam int unsigned OperationShare = 5;

  typedef logic [KeyWidth-1:0] key_t;
  typedef logic [CostWidth-1:0] cost_t;
  typedef logic [HoldWidth-1:0] hold_t;
  typedef logic [SegmentWidth-1:0] segment_t;
  typedef logic [WaitWidth-1:0] wait_t;
  typedef logic [AgeWidth-1:0] age_t;

  // Helpers read a few fields of whole contexts
  // verilator lint_off UNUSEDSIGNAL

  // Table depths
  function automatic cost_t first_top(walk_ctx_t walk);
    return walk.vs_wide ? cost_t'(3) : cost_t'(2);
  endfunction

  function automatic cost_t guest_top(walk_ctx_t walk);
    return walk.g_wide ? cost_t'(3) : cost_t'(2);
  endfunction

  // One G-stage translation from the root: a read a level and one A/D update
  function automatic cost_t guest_walk(walk_ctx_t walk);
    return guest_top(walk) + cost_t'(2);
  endfunction

  // After a first-stage leaf is read: its A/D update, then the final translation
  function automatic cost_t leaf_tail(walk_ctx_t walk);
    return cost_t'(2) * guest_walk(walk) + cost_t'(1);
  endfunction

  // After the first-stage PTE of a level is read
  function automatic cost_t first_from(walk_ctx_t walk, level_t level);
    return cost_t'(level) * (guest_walk(walk) + cost_t'(1)) + leaf_tail(walk);
  endfunction

  // Answer of an update that differs from the compared PTE, as the step will see it
  function automatic logic refused(walk_ctx_t walk);
    return !walk.rsp_fault && walk.rsp_data != (walk.g_stage ? walk.g_pte : walk.vs_pte);
  endfunction

  // Whether a two-stage walk has read its first-stage leaf
  function automatic logic leaf_known(walk_ctx_t walk);
    case (walk.phase)
      PH_START: return 1'b0;
      PH_GLOOKUP: return walk.purpose != GP_TABLE_READ;
      PH_WAIT, PH_DECODE: return walk.g_stage && walk.purpose != GP_TABLE_READ;
      PH_AMO_WAIT: return !walk.g_stage || walk.purpose != GP_TABLE_READ;
      PH_AMO_CHECK: return walk.g_stage ? walk.purpose != GP_TABLE_READ : !refused(walk);
      default: return 1'b0;
    endcase
  endfunction

  // Accesses after the G-stage translation in progress
  function automatic cost_t after_guest(walk_ctx_t walk);
    case (walk.purpose)
      GP_TABLE_READ: return cost_t'(1) + first_from(walk, walk.vs_level);
      GP_TABLE_WRITE: return guest_walk(walk) + cost_t'(1);
      default: return '0;
    endcase
  endfunction

  // Most accesses still to come if no further compare is refused
  function automatic cost_t remaining(walk_ctx_t walk);
    cost_t  top;
    level_t level;
    level = walk.g_stage ? walk.g_level : walk.vs_level;
    top   = (walk.regime == REGIME_SINGLE) ? first_top(walk) : guest_top(walk);
    case (walk.regime)
      REGIME_SINGLE, REGIME_GONLY: begin
        case (walk.phase)
          PH_START: return top + cost_t'(2);
          PH_WAIT, PH_DECODE: return cost_t'(level) + cost_t'(1);
          PH_AMO_CHECK: return refused(walk) ? cost_t'(level) + cost_t'(2) : '0;
          default: return '0;
        endcase
      end
      REGIME_TWO: begin
        case (walk.phase)
          PH_START: begin
            return guest_walk(walk) + cost_t'(1) + first_from(walk, level_t'(first_top(walk)));
          end
          PH_GLOOKUP: return guest_walk(walk) + after_guest(walk);
          PH_WAIT, PH_DECODE: begin
            if (!walk.g_stage) return first_from(walk, walk.vs_level);
            return cost_t'(walk.g_level) + cost_t'(1) + after_guest(walk);
          end
          PH_AMO_WAIT, PH_AMO_CHECK: begin
            if (walk.g_stage) begin
              if (walk.phase == PH_AMO_CHECK && refused(walk)) begin
                return cost_t'(walk.g_level) + cost_t'(2) + after_guest(walk);
              end
              return after_guest(walk);
            end
            if (walk.phase == PH_AMO_CHECK && refused(walk)) begin
              return cost_t'(1) + first_from(walk, walk.vs_level);
            end
            return guest_walk(walk);
          end
          default: return '0;
        endcase
      end
      default: return '0;
    endcase
  endfunction

  // Most accesses that one refused compare can add from here
  function automatic cost_t refusal_cost(walk_ctx_t walk);
    level_t level;
    level = walk.g_stage ? walk.g_level : walk.vs_level;
    case (walk.regime)
      REGIME_SINGLE, REGIME_GONLY: begin
        case (walk.phase)
          PH_START, PH_WAIT, PH_DECODE: return cost_t'(2);
          PH_AMO_WAIT: return cost_t'(level) + cost_t'(2);
          PH_AMO_CHECK: return refused(walk) ? cost_t'(2) : '0;
          default: return '0;
        endcase
      end
      REGIME_TWO: begin
        if (walk.phase == PH_IDLE) return '0;
        if (leaf_known(walk)) return cost_t'(1) + first_from(walk, walk.vs_level);
        return leaf_tail(walk) + cost_t'(1);
      end
      default: return '0;
    endcase
  endfunction

  // Accesses of a whole walk without and with a refused compare
  function automatic walk_ctx_t fresh(walk_ctx_t walk);
    walk_ctx_t start;
    start = walk;
    start.phase = PH_START;
    return start;
  endfunction

  function automatic cost_t walk_accesses(walk_ctx_t walk);
    return remaining(fresh(walk));
  endfunction

  function automatic cost_t refusal_accesses(walk_ctx_t walk);
    return refusal_cost(fresh(walk));
  endfunction

  // Most steps before the next access or the result. A failed G-stage translation of the
  // first-stage leaf's D update takes one more lookup, of the final guest page.
  function automatic cost_t steps_left(walk_ctx_t walk);
    if (walk.regime != REGIME_TWO) return cost_t'(1);
    case (walk.phase)
      PH_START, PH_DECODE, PH_AMO_CHECK: return cost_t'(2);
      PH_GLOOKUP: return (walk.purpose == GP_TABLE_WRITE) ? cost_t'(2) : cost_t'(1);
      default: return '0;
    endcase
  endfunction

  // Cycles from an answer to the next access or the result: a step cost for each of at most
  // two steps (one outside two-stage walks), the answer's cycle and the grant wait
  function automatic cost_t segment_limit(walk_ctx_t walk);
    return cost_t'(StepCost) * ((walk.regime == REGIME_TWO) ? cost_t'(2) : cost_t'(1)) +
        cost_t'(1) + cost_t'(GrantWait) + cost_t'(QueueWait);
  endfunction

  // A result is pushed in P3 of the last step, so it needs neither the queue nor the last cycle
  function automatic cost_t result_limit(walk_ctx_t walk);
    return segment_limit(walk) - cost_t'(StepCost) + cost_t'(3) - cost_t'(QueueWait);
  endfunction

  // Cycles from allocation to the result
  function automatic hold_t walk_limit(walk_ctx_t walk);
    return hold_t'((walk_accesses(walk) + refusal_accesses(walk)) *
                   (cost_t'(MemLatency) + segment_limit(walk)) + result_limit(walk));
  endfunction

  // Cycles a busy context can still hold its walk
  function automatic hold_t busy_limit(walk_ctx_t walk);
    return hold_t'((walk_accesses(walk) + refusal_accesses(walk)) *
                   (cost_t'(MemLatency) + segment_limit(walk)) + segment_limit(walk));
  endfunction

  // The longest walk is Sv48 over Sv48x4, and a new walk waits in the intake register for
  // at most that long before it takes a context
  function automatic hold_t intake_limit();
    walk_ctx_t walk;
    walk = '0;
    walk.regime = REGIME_TWO;
    walk.vs_wide = 1'b1;
    walk.g_wide = 1'b1;
    if (StarvingHold) return hold_t'(HeldLives + 1) * busy_limit(walk) + hold_t'(1);
    return busy_limit(walk) + hold_t'(1);
  endfunction

  // Cycles outside operations from allocation to the result, over every restart the hold allows
  function automatic hold_t held_limit(walk_ctx_t walk);
    return hold_t'(HeldLives) * busy_limit(walk) + walk_limit(walk);
  endfunction

  // Restarts times the busy limit, in adds to keep the solver away from a multiplier
  function automatic hold_t lived(logic [2:0] lives, hold_t limit);
    return (lives[0] ? limit : '0) + (lives[1] ? limit << 1 : '0) + (lives[2] ? limit << 2 : '0);
  endfunction

  // Every cycle, counting the operation runs of at most four cycles between the others
  function automatic hold_t every_cycle(hold_t outside);
    return hold_t'(OperationShare) * outside;
  endfunction

  // Cycles from the end of the last invalidation to the restart of a walk that it marked
  function automatic hold_t restart_limit(walk_ctx_t walk);
    return hold_t'(segment_limit(walk)) + hold_t'(MemLatency);
  endfunction

  // Longest wait of a refused request: a context must free, and with invalidations the walks
  // may first restart
  function automatic hold_t refusal_limit();
    walk_ctx_t walk;
    walk = '0;
    walk.regime = REGIME_TWO;
    walk.vs_wide = 1'b1;
    walk.g_wide = 1'b1;
    if (StarvingHold) return intake_limit();
    if (Invalidations) return intake_limit() + restart_limit(walk);
    return hold_t'(Cfg.NumSlices) * intake_limit();
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Port events
  logic accept;
  key_t accept_key;
  logic result_take;
  key_t result_key;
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

  // Context events
  logic [Walkers-1:0] take;
  logic [Walkers-1:0] restart;
  logic [Walkers-1:0] answer;
  logic [Walkers-1:0] issue;
  logic [Walkers-1:0] push;
  logic [Walkers-1:0] finish;
  logic [Walkers-1:0] refusal;
  logic [Walkers-1:0] idle;

  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      take[walker] = alloc_valid_i && alloc_index_i == ContextWidth'(walker);
      answer[walker] = mem_rsp_valid_i && int'(mem_rsp_i.src) == walker;
      restart[walker] = marked_i[walker] &&
          ((p3_valid_i && p3_index_i == ContextWidth'(walker)) || answer[walker]);
      issue[walker] = mem_take && int'(mem_req_i.src) == walker;
      push[walker] = mem_push_i && p3_index_i == ContextWidth'(walker);
      finish[walker] = p3_valid_i && p3_index_i == ContextWidth'(walker) && result_push_i;
      refusal[walker] = answer[walker] && ctx_i[walker].phase == PH_AMO_WAIT &&
          !mem_rsp_i.fault &&
          mem_rsp_i.data != (ctx_i[walker].g_stage ? ctx_i[walker].g_pte : ctx_i[walker].vs_pte);
      idle[walker] = ctx_i[walker].phase == PH_IDLE;
    end
  end

  // Walks accepted and not yet answered
  logic [Keys-1:0] pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int unsigned key = 0; key < Keys; key++) begin
        if (result_take && result_key == key_t'(key)) pending_q[key] <= 1'b0;
        if (accept && accept_key == key_t'(key)) pending_q[key] <= 1'b1;
      end
    end
  end

  // Cycles since each pending walk was taken
  hold_t wait_for_result_q[Keys];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned key = 0; key < Keys; key++) wait_for_result_q[key] <= '0;
    end else begin
      for (int unsigned key = 0; key < Keys; key++) begin
        if (accept && accept_key == key_t'(key)) begin
          wait_for_result_q[key] <= hold_t'(1);
        end else if (pending_q[key] && wait_for_result_q[key] != '1 &&
                     !(StarvingHold && inv_busy_i)) begin
          wait_for_result_q[key] <= wait_for_result_q[key] + hold_t'(1);
        end
      end
    end
  end

  // Per context: accesses, answers and refused compares of the walk, accesses owed by memory
  cost_t               accesses_q[Walkers];
  cost_t               answers_q [Walkers];
  cost_t               refusals_q[Walkers];
  logic  [Walkers-1:0] owed_q;
  age_t                age_q     [Walkers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        accesses_q[walker] <= '0;
        answers_q[walker] <= '0;
        refusals_q[walker] <= '0;
        age_q[walker] <= '0;
      end
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (owed_q[walker] && age_q[walker] != age_t'(MemLatency + 1)) begin
          age_q[walker] <= age_q[walker] + age_t'(1);
        end
        if (answer[walker]) owed_q[walker] <= 1'b0;
        if (issue[walker]) begin
          owed_q[walker] <= 1'b1;
          age_q[walker]  <= age_t'(1);
        end
        if (take[walker] || restart[walker]) begin
          accesses_q[walker] <= '0;
          answers_q[walker]  <= '0;
          refusals_q[walker] <= '0;
        end else begin
          if (push[walker] && accesses_q[walker] != '1) begin
            accesses_q[walker] <= accesses_q[walker] + cost_t'(1);
          end
          if (answer[walker] && answers_q[walker] != '1) begin
            answers_q[walker] <= answers_q[walker] + cost_t'(1);
          end
          if (refusal[walker] && refusals_q[walker] != '1) begin
            refusals_q[walker] <= refusals_q[walker] + cost_t'(1);
          end
        end
      end
    end
  end

  // Per context: cycles waiting for a grant, in the current segment and since allocation
  wait_t                  wait_q       [Walkers];
  logic     [Walkers-1:0] segment_q;
  segment_t               segment_age_q[Walkers];
  hold_t                  hold_q       [Walkers];

  // An invalidation holds back grants and intake until its acknowledgment, so every count below
  // starts again in each cycle of one and the bounds count from the end of the last, except the
  // grant wait when it is counted in every cycle
  hold_t                  since_calm_q [Walkers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      segment_q <= '0;
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        wait_q[walker] <= '0;
        segment_age_q[walker] <= '0;
        hold_q[walker] <= '0;
        since_calm_q[walker] <= '0;
      end
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (!step_ready_i[walker] || grant_i[walker] ||
            (inv_busy_i && !EveryCycle && !StarvingHold)) begin
          wait_q[walker] <= '0;
        end else if (wait_q[walker] != '1 && !(StarvingHold && inv_busy_i)) begin
          wait_q[walker] <= wait_q[walker] + wait_t'(1);
        end

        if (take[walker] || answer[walker] || restart[walker]) begin
          segment_q[walker] <= 1'b1;
          segment_age_q[walker] <= segment_t'(1);
        end else if (issue[walker] || finish[walker]) begin
          segment_q[walker] <= 1'b0;
        end else if (inv_busy_i && !StarvingHold) begin
          segment_age_q[walker] <= segment_t'(1);
        end else if (segment_q[walker] && segment_age_q[walker] != '1 && !inv_busy_i) begin
          segment_age_q[walker] <= segment_age_q[walker] + segment_t'(1);
        end

        if (take[walker] || restart[walker] || (inv_busy_i && !StarvingHold)) begin
          hold_q[walker] <= hold_t'(1);
        end else if (!idle[walker] && hold_q[walker] != '1 && !inv_busy_i) begin
          hold_q[walker] <= hold_q[walker] + hold_t'(1);
        end

        // Unlike the walk count, a restart leaves this one running
        if (take[walker] || (inv_busy_i && !StarvingHold)) since_calm_q[walker] <= hold_t'(1);
        else if (!idle[walker] && since_calm_q[walker] != '1 && !inv_busy_i)
          since_calm_q[walker] <= since_calm_q[walker] + hold_t'(1);
      end
    end
  end

  // Cycles a slice request has been refused, counted from the end of the last invalidation
  hold_t refused_q[Cfg.NumSlices];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) refused_q[slice] <= '0;
    end else begin
      for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
        if (!walk_valid_i[slice] || walk_ready_i[slice] || (inv_busy_i && !StarvingHold)) begin
          refused_q[slice] <= '0;
        end else if (refused_q[slice] != '1 && !inv_busy_i) begin
          refused_q[slice] <= refused_q[slice] + hold_t'(1);
        end
      end
    end
  end

  // Whether the intake took another slice's request during a refusal, and the refused count
  // in the cycle after it did
  logic  [Cfg.NumSlices-1:0] passed_q;
  hold_t                     pass_base_q[Cfg.NumSlices];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
      for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) pass_base_q[slice] <= '0;
    end else begin
      for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
        if (!walk_valid_i[slice] || walk_ready_i[slice] || inv_busy_i) begin
          passed_q[slice] <= 1'b0;
        end else if (accept && !passed_q[slice]) begin
          passed_q[slice] <= 1'b1;
          pass_base_q[slice] <= refused_q[slice] + hold_t'(1);
        end
      end
    end
  end

  // Restarts of each walk since allocation, cycles at the starving mark, operations that
  // started at the mark or in the cycle of the restart that reached it, and the starving output
  // as the shootdown controller saw it one and two cycles later
  typedef logic [2:0] life_t;
  typedef logic [1:0] late_t;

  localparam life_t StarvingMark = life_t'(StarvingRestarts);

  life_t lives_q     [Walkers];
  late_t starved_q   [Walkers];
  late_t late_q      [Walkers];
  logic  starving_q;
  logic  starving_2q;
  logic  op_start;
  life_t restarts    [Walkers];

  assign op_start = alp_walk_sched.inv_start;

  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      restarts[walker] = life_t'(alp_walk_sched.restarts_q[walker]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starving_q  <= 1'b0;
      starving_2q <= 1'b0;
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        lives_q[walker]   <= '0;
        starved_q[walker] <= '0;
        late_q[walker]    <= '0;
      end
    end else begin
      starving_q  <= alp_walk_sched.walk_starving_o;
      starving_2q <= starving_q;
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (take[walker]) begin
          lives_q[walker]   <= '0;
          starved_q[walker] <= '0;
          late_q[walker]    <= '0;
        end else begin
          if (restart[walker] && lives_q[walker] != '1) lives_q[walker] <= lives_q[walker] + 1'b1;
          if (!idle[walker] && restarts[walker] == StarvingMark && starved_q[walker] != '1) begin
            starved_q[walker] <= starved_q[walker] + 1'b1;
          end
          if (op_start && !idle[walker] && late_q[walker] != '1 &&
              (restarts[walker] == StarvingMark ||
               (restarts[walker] == StarvingMark - 1'b1 && restart[walker]))) begin
            late_q[walker] <= late_q[walker] + 1'b1;
          end
        end
      end
    end
  end

  // Cycles since acceptance of each pending walk and since allocation of each busy context,
  // operation cycles included
  hold_t span_q[Keys];
  hold_t reach_q[Walkers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned key = 0; key < Keys; key++) span_q[key] <= '0;
      for (int unsigned walker = 0; walker < Walkers; walker++) reach_q[walker] <= '0;
    end else begin
      for (int unsigned key = 0; key < Keys; key++) begin
        if (accept && accept_key == key_t'(key)) span_q[key] <= hold_t'(1);
        else if (pending_q[key] && span_q[key] != '1) span_q[key] <= span_q[key] + hold_t'(1);
      end
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (take[walker]) reach_q[walker] <= hold_t'(1);
        else if (!idle[walker] && reach_q[walker] != '1)
          reach_q[walker] <= reach_q[walker] + hold_t'(1);
      end
    end
  end

  // Per waiting context: grants lost to other contexts, cycles without step credits outside
  // operations, and operation cycles, with the length of the operation run so far
  localparam int unsigned LostBound = 2 * (Walkers - 1);
  localparam int unsigned SplitWidth = 8;

  typedef logic [SplitWidth-1:0] split_t;

  logic   credits_ok;
  split_t lost_q   [Walkers];
  split_t blocked_q[Walkers];
  split_t busy_q   [Walkers];
  split_t pops_q   [Walkers];
  split_t run_q;

  assign credits_ok = alp_walk_sched.credits_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= '0;
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        lost_q[walker] <= '0;
        blocked_q[walker] <= '0;
        busy_q[walker] <= '0;
        pops_q[walker] <= '0;
      end
    end else begin
      if (!inv_busy_i) run_q <= '0;
      else if (run_q != '1) run_q <= run_q + split_t'(1);
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        // Where the grant wait starts again at each operation, so does its split
        if (!step_ready_i[walker] || grant_i[walker] ||
            (inv_busy_i && !EveryCycle && !StarvingHold)) begin
          pops_q[walker] <= '0;
        end else if (result_take && pops_q[walker] != '1) begin
          pops_q[walker] <= pops_q[walker] + split_t'(1);
        end

        if (!step_ready_i[walker] || grant_i[walker] ||
            (inv_busy_i && !EveryCycle && !StarvingHold)) begin
          lost_q[walker] <= '0;
          blocked_q[walker] <= '0;
          busy_q[walker] <= '0;
        end else if (grant_i != '0) begin
          if (lost_q[walker] != '1) lost_q[walker] <= lost_q[walker] + split_t'(1);
        end else if (inv_busy_i) begin
          if (busy_q[walker] != '1 && !StarvingHold) busy_q[walker] <= busy_q[walker] + split_t'(1);
        end else if (!credits_ok && blocked_q[walker] != '1) begin
          blocked_q[walker] <= blocked_q[walker] + split_t'(1);
        end
      end
    end
  end

  // Cycles the head of each output queue has been offered and refused
  typedef logic [StallWidth-1:0] stall_t;

  stall_t result_stall_q;
  stall_t mem_stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_stall_q <= '0;
      mem_stall_q <= '0;
    end else begin
      if (result_valid_i && !result_ready_i && result_stall_q != '1) begin
        result_stall_q <= result_stall_q + stall_t'(1);
      end else if (!result_valid_i || result_ready_i) begin
        result_stall_q <= '0;
      end
      if (mem_req_valid_i && !mem_req_ready_i && mem_stall_q != '1) begin
        mem_stall_q <= mem_stall_q + stall_t'(1);
      end else if (!mem_req_valid_i || mem_req_ready_i) begin
        mem_stall_q <= '0;
      end
    end
  end

  // Conditions checked every cycle
  logic [Walkers-1:0] lost_in_time;
  logic [Walkers-1:0] within_accesses;
  logic [Walkers-1:0] grant_in_time;
  logic [Walkers-1:0] segment_in_time;
  logic [Walkers-1:0] last_in_time;
  logic [Walkers-1:0] walk_in_time;
  logic [Walkers-1:0] calm_in_time;
  logic [Walkers-1:0] held_in_time;
  logic [Walkers-1:0] lives_in_time;
  logic               result_owed;
  logic               refusal_in_time;

  logic [   Keys-1:0] result_in_time;

  assign result_owed = !result_take || pending_q[result_key];

  always_comb begin
    for (int unsigned key = 0; key < Keys; key++) begin
      result_in_time[key] = !pending_q[key] ||
          wait_for_result_q[key] <= hold_t'(2) * intake_limit() + hold_t'(1) + hold_t'(ResultWait);
      if (StarvingHold) begin
        result_in_time[key] = !pending_q[key] || span_q[key] <=
            every_cycle(hold_t'(2) * intake_limit() + hold_t'(1) + hold_t'(ResultWait));
      end
    end
  end

  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      within_accesses[walker] = idle[walker] || accesses_q[walker] <=
          walk_accesses(ctx_i[walker]) + refusals_q[walker] * refusal_accesses(ctx_i[walker]);
      grant_in_time[walker] = wait_q[walker] <= wait_t'(GrantBound);
      lost_in_time[walker] = lost_q[walker] <= split_t'(LostBound);
      segment_in_time[walker] = !segment_q[walker] ||
          cost_t'(segment_age_q[walker]) <= segment_limit(ctx_i[walker]);
      last_in_time[walker] = !finish[walker] ||
          cost_t'(segment_age_q[walker]) <= result_limit(ctx_i[walker]);
      walk_in_time[walker] = !finish[walker] || hold_q[walker] <= walk_limit(ctx_i[walker]);
      calm_in_time[walker] = !finish[walker] ||
          since_calm_q[walker] <= walk_limit(ctx_i[walker]) + restart_limit(ctx_i[walker]);
      held_in_time[walker] = !finish[walker] ||
          reach_q[walker] <= every_cycle(held_limit(ctx_i[walker]));
      lives_in_time[walker] = idle[walker] || lives_q[walker] <= life_t'(HeldLives);
    end
  end

  always_comb begin
    refusal_in_time = 1'b1;
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      if (refused_q[slice] > refusal_limit()) refusal_in_time = 1'b0;
    end
  end

`ifdef FORMAL
  // Environment as seen from the contexts: memory answers only what it owes, within the
  // latency, refuses at most one compare a walk, and a slice sends a miss again only after
  // its result
  for (genvar walker = 0; walker < Walkers; walker++) begin : gen_environment
    assume_answer_owed :
    assume property (@(posedge clk_i) !answer[walker] || owed_q[walker]);
    assume_answer_latency :
    assume property (@(posedge clk_i)
        !owed_q[walker] || age_q[walker] < age_t'(MemLatency) || answer[walker]);
    assume_one_refusal :
    assume property (@(posedge clk_i) !refusal[walker] || refusals_q[walker] == '0);
  end

  if (StallBudgets) begin : gen_stall_environment
    assume_result_stall :
    assume property (@(posedge clk_i) int'(result_stall_q) < ResultStall || result_ready_i);
    assume_mem_stall :
    assume property (@(posedge clk_i) int'(mem_stall_q) < MemStall || mem_req_ready_i);
  end

  // No operation starts while the starving output was up two cycles before: the controller's
  // start rule (shootdown_start_not_starving) seen through the network register
  if (StarvingHold) begin : gen_hold_environment
    assume_starving_hold :
    assume property (@(posedge clk_i) !rst_ni || !op_start || !starving_2q);
  end

  assume_walk_not_pending :
  assume property (@(posedge clk_i) !accept || !pending_q[accept_key]);
  assume_single_walk :
  assume property (@(posedge clk_i) !SingleWalk || !accept || pending_q == '0);

  // Step pipeline copies
  logic [Walkers-1:0] staged;
  logic               pipe_ok;

  always_comb begin
    pipe_ok = 1'b1;
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      staged[walker] = (p1_valid_i && p1_index_i == ContextWidth'(walker)) ||
          (p2_valid_i && p2_index_i == ContextWidth'(walker)) ||
          (p3_valid_i && p3_index_i == ContextWidth'(walker));
    end
    if (in_pipe_i != staged) pipe_ok = 1'b0;
    for (int unsigned row = 0; row < Walkers; row++) begin
      for (int unsigned column = row + 1; column < Walkers; column++) begin
        if (alp_walk_sched.u_age.older_q[row][column] == alp_walk_sched.u_age.older_q[column][row]) begin
          pipe_ok = 1'b0;
        end
      end
    end
    if (p1_valid_i && p2_valid_i && p1_index_i == p2_index_i) pipe_ok = 1'b0;
    if (Stalls && int'(alp_walk_sched.u_result_queue.count_q) + int'(p1_valid_i) +
        int'(p2_valid_i) + int'(p3_valid_i) > ResultQueueDepth) begin
      pipe_ok = 1'b0;
    end
    if (p1_valid_i && p3_valid_i && p1_index_i == p3_index_i) pipe_ok = 1'b0;
    if (p2_valid_i && p3_valid_i && p2_index_i == p3_index_i) pipe_ok = 1'b0;
    if (p1_valid_i && (p1_ctx_i != ctx_i[p1_index_i] || p1_op_i != step_of(
            p1_ctx_i
        ) || !phase_steps(
            p1_ctx_i.phase
        ))) begin
      pipe_ok = 1'b0;
    end
    if (p2_valid_i && (p2_ctx_i != ctx_i[p2_index_i] || p2_op_i != step_of(
            p2_ctx_i
        ) || !phase_steps(
            p2_ctx_i.phase
        ) || p2_amo_match_i !=
            (p2_ctx_i.rsp_data == (p2_ctx_i.g_stage ? p2_ctx_i.g_pte : p2_ctx_i.vs_pte)))) begin
      pipe_ok = 1'b0;
    end
    if (p3_valid_i && (p3_ctx_i != ctx_i[p3_index_i] || p3_op_i != step_of(
            p3_ctx_i
        ) || !phase_steps(
            p3_ctx_i.phase
        ) || p3_amo_match_i !=
            (p3_ctx_i.rsp_data == (p3_ctx_i.g_stage ? p3_ctx_i.g_pte : p3_ctx_i.vs_pte)))) begin
      pipe_ok = 1'b0;
    end
  end

  // Memory queue: each context has at most one access, queued or owed, while it waits
  localparam int unsigned QueueDepth = MemQueueDepth;

  int unsigned queued   [Walkers];
  int unsigned position [Walkers];
  logic        queue_ok;

  always_comb begin
    queue_ok = int'(alp_walk_sched.u_mem_queue.count_q) <= QueueDepth &&
        int'(alp_walk_sched.u_mem_queue.tail_q) ==
        (int'(alp_walk_sched.u_mem_queue.head_q) + int'(alp_walk_sched.u_mem_queue.count_q)) %
        QueueDepth;
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      queued[walker]   = 0;
      position[walker] = 0;
    end
    for (int unsigned slot = 0; slot < QueueDepth; slot++) begin
      if (slot < int'(alp_walk_sched.u_mem_queue.count_q)) begin
        if (int'(alp_walk_sched.u_mem_queue.slots_q[
            (int'(alp_walk_sched.u_mem_queue.head_q) + slot) % QueueDepth].src) >= Walkers) begin
          queue_ok = 1'b0;
        end
        for (int unsigned walker = 0; walker < Walkers; walker++) begin
          if (int'(alp_walk_sched.u_mem_queue.slots_q[
              (int'(alp_walk_sched.u_mem_queue.head_q) + slot) % QueueDepth].src) == walker) begin
            queued[walker]   = queued[walker] + 1;
            position[walker] = slot;
          end
        end
      end
    end
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      if (queued[walker] + int'(owed_q[walker]) !=
          int'(ctx_i[walker].phase inside {PH_WAIT, PH_AMO_WAIT})) begin
        queue_ok = 1'b0;
      end
    end
  end

  // Result queue: every pending walk is held in exactly one place. Under the hold a context
  // keeps its walk across restarts, so its whole hold counts.
  logic results_ok;
  hold_t held[Walkers];

  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      held[walker] = StarvingHold ? since_calm_q[walker] : hold_q[walker];
    end
  end

  always_comb begin
    int unsigned holders;
    results_ok = int'(alp_walk_sched.u_result_queue.count_q) <= (Stalls ? ResultQueueDepth : 1) &&
        int'(alp_walk_sched.u_result_queue.tail_q) ==
        (int'(alp_walk_sched.u_result_queue.head_q) +
         int'(alp_walk_sched.u_result_queue.count_q)) % ResultQueueDepth;
    for (int unsigned key = 0; key < Keys; key++) begin
      holders = 0;
      if (intake_valid_i && {intake_i.slice, intake_i.miss_id} == key_t'(key)) holders++;
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (!idle[walker] && {ctx_i[walker].slice, ctx_i[walker].miss_id} == key_t'(key)) begin
          holders++;
        end
      end
      for (int unsigned slot = 0; slot < (Stalls ? ResultQueueDepth : 1); slot++) begin
        if (slot < int'(alp_walk_sched.u_result_queue.count_q) &&
            {alp_walk_sched.u_result_queue.slots_q[
             (int'(alp_walk_sched.u_result_queue.head_q) + slot) % ResultQueueDepth].slice,
             alp_walk_sched.u_result_queue.slots_q[
             (int'(alp_walk_sched.u_result_queue.head_q) + slot) % ResultQueueDepth].miss_id} ==
            key_t'(key)) begin
          holders++;
        end
      end
      if (holders != int'(pending_q[key])) results_ok = 1'b0;

      // Waits of a pending walk by its place, which invalidations and stalls stretch
      if ((Invalidations && !StarvingHold) || (Stalls && !StallBudgets)) continue;
      if (intake_valid_i && {intake_i.slice, intake_i.miss_id} == key_t'(key)) begin
        if (wait_for_result_q[key] > intake_limit()) results_ok = 1'b0;
        for (int unsigned walker = 0; walker < Walkers; walker++) begin
          if (!idle[walker] && wait_for_result_q[key] > held[walker]) results_ok = 1'b0;
        end
      end
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (!idle[walker] && {ctx_i[walker].slice, ctx_i[walker].miss_id} == key_t'(key) &&
            wait_for_result_q[key] > held[walker] + intake_limit()) begin
          results_ok = 1'b0;
        end
      end
      if (!StallBudgets && alp_walk_sched.u_result_queue.count_q != '0 &&
          {alp_walk_sched.u_result_queue.slots_q[alp_walk_sched.u_result_queue.head_q].slice,
           alp_walk_sched.u_result_queue.slots_q[alp_walk_sched.u_result_queue.head_q].miss_id} ==
          key_t'(key) && wait_for_result_q[key] > hold_t'(2) * intake_limit()) begin
        results_ok = 1'b0;
      end

      // A queued result leaves after the stalls of those ahead of it and its own
      for (int unsigned slot = 0; slot < (StallBudgets ? ResultQueueDepth : 0); slot++) begin
        if (slot < int'(alp_walk_sched.u_result_queue.count_q) &&
            {alp_walk_sched.u_result_queue.slots_q[
             (int'(alp_walk_sched.u_result_queue.head_q) + slot) % ResultQueueDepth].slice,
             alp_walk_sched.u_result_queue.slots_q[
             (int'(alp_walk_sched.u_result_queue.head_q) + slot) % ResultQueueDepth].miss_id} ==
            key_t'(key) && wait_for_result_q[key] + hold_t'(ResultStall) -
            hold_t'(result_stall_q) + hold_t'(slot * (ResultStall + 1)) >
            hold_t'(2) * intake_limit() + hold_t'(ResultWait)) begin
          results_ok = 1'b0;
        end

        // Under the hold the wait alone is bounded too, so that the sum above cannot wrap
        if (StarvingHold && slot < int'(alp_walk_sched.u_result_queue.count_q) &&
            {alp_walk_sched.u_result_queue.slots_q[
             (int'(alp_walk_sched.u_result_queue.head_q) + slot) % ResultQueueDepth].slice,
             alp_walk_sched.u_result_queue.slots_q[
             (int'(alp_walk_sched.u_result_queue.head_q) + slot) % ResultQueueDepth].miss_id} ==
            key_t'(key) &&
            wait_for_result_q[key] > hold_t'(2) * intake_limit() + hold_t'(ResultWait)) begin
          results_ok = 1'b0;
        end
      end
    end
  end

  // Contexts keep the shape of their regime, and no operation marks them
  logic contexts_ok;

  always_comb begin
    contexts_ok = Invalidations || marked_i == '0;
    if (SingleWalk && $countones(pending_q) > 1) contexts_ok = 1'b0;
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      if (ctx_i[walker].phase > PH_AMO_CHECK || ctx_i[walker].purpose > GP_FINAL) begin
        contexts_ok = 1'b0;
      end
      if (!idle[walker]) begin
        case (ctx_i[walker].regime)
          REGIME_BARE: if (ctx_i[walker].phase != PH_START) contexts_ok = 1'b0;
          REGIME_SINGLE: begin
            if (ctx_i[walker].g_stage || ctx_i[walker].phase == PH_GLOOKUP) contexts_ok = 1'b0;
          end
          REGIME_GONLY: begin
            if (ctx_i[walker].purpose != GP_FINAL || ctx_i[walker].phase == PH_GLOOKUP ||
                (ctx_i[walker].phase != PH_START && !ctx_i[walker].g_stage)) begin
              contexts_ok = 1'b0;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Non-leaf walk caches answer only levels that have a level below
  localparam int unsigned Slots = Cfg.VsNonLeafEntries;

  if (Cfg.GNonLeafEntries != Slots) begin : gen_slots_differ
    $error("both non-leaf walk caches need the same number of entries here");
  end

  function automatic logic levels_ok(
      logic [Slots-1:0] valid, logic [Slots-1:0] match, wc_key_t keys[Slots], logic [3:0] level_any,
      logic install_valid, wc_key_t install_key, logic hit, wc_key_t hit_key);
    logic ok;
    logic [3:0] levels;
    ok = !(install_valid && install_key.level == '0) && !(hit && hit_key.level == '0);
    levels = '0;
    for (int unsigned entry = 0; entry < Slots; entry++) begin
      if ((valid[entry] || match[entry]) && keys[entry].level == '0) ok = 1'b0;
      if (match[entry]) levels[keys[entry].level] = 1'b1;
    end
    return ok && levels == level_any;
  endfunction

  logic caches_ok;

  assign caches_ok = levels_ok(
      alp_walk_sched.u_vs_nonleaf.valid_q,
      alp_walk_sched.u_vs_nonleaf.match_q,
      alp_walk_sched.u_vs_nonleaf.keys_q,
      alp_walk_sched.u_vs_nonleaf.level_any_q,
      alp_walk_sched.u_vs_nonleaf.install_valid_q,
      alp_walk_sched.u_vs_nonleaf.install_key_q,
      alp_walk_sched.u_vs_nonleaf.hit_q,
      alp_walk_sched.u_vs_nonleaf.hit_key_q
  ) && levels_ok(
      alp_walk_sched.u_g_nonleaf.valid_q,
      alp_walk_sched.u_g_nonleaf.match_q,
      alp_walk_sched.u_g_nonleaf.keys_q,
      alp_walk_sched.u_g_nonleaf.level_any_q,
      alp_walk_sched.u_g_nonleaf.install_valid_q,
      alp_walk_sched.u_g_nonleaf.install_key_q,
      alp_walk_sched.u_g_nonleaf.hit_q,
      alp_walk_sched.u_g_nonleaf.hit_key_q
  );

  // Potentials: accesses left, cycles left in the segment, and time spent so far
  logic [Walkers-1:0] access_budget_ok;
  logic [Walkers-1:0] segment_budget_ok;
  logic [Walkers-1:0] walk_budget_ok;
  logic [Walkers-1:0] calm_ok;

  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      automatic walk_ctx_t walk = ctx_i[walker];
      automatic cost_t spent = accesses_q[walker];
      automatic cost_t left = remaining(walk);
      automatic cost_t whole = walk_accesses(walk);
      automatic cost_t spare = refusal_accesses(walk);
      automatic cost_t stage = '0;
      automatic cost_t cycles = '0;
      automatic cost_t per_access = cost_t'(MemLatency) + segment_limit(walk);
      automatic cost_t step_cycles = cost_t'(StepCost) * steps_left(walk);
      automatic cost_t answered;

      // Accesses
      access_budget_ok[walker] = idle[walker] || (refusals_q[walker] <= cost_t'(1) &&
          (refusals_q[walker] != '0 || spent + left <= whole) &&
          (refusals_q[walker] != '0 || spent + left + refusal_cost(walk) <= whole + spare) &&
          spent + left <= whole + spare && answers_q[walker] <= spent &&
          answers_q[walker] + cost_t'(queued[walker]) + cost_t'(owed_q[walker]) == spent);

      // Segment: a step cost a step, less the cycles already in the pipeline or waited
      if (p1_valid_i && p1_index_i == ContextWidth'(walker)) stage = cost_t'(1);
      if (p2_valid_i && p2_index_i == ContextWidth'(walker)) stage = cost_t'(2);
      if (p3_valid_i && p3_index_i == ContextWidth'(walker)) stage = cost_t'(3);
      if (stage != '0) cycles = step_cycles - stage;
      else if (phase_steps(walk.phase))
        cycles = step_cycles + cost_t'(GrantWait) - cost_t'(wait_q[walker]);
      else if (StallBudgets)
        cycles = cost_t'(MemStall) - cost_t'(mem_stall_q) +
            cost_t'(position[walker]) * cost_t'(MemStall + 1);
      else cycles = cost_t'(position[walker]);
      if (stage != '0 || phase_steps(walk.phase)) cycles = cycles + cost_t'(QueueWait);
      segment_budget_ok[walker] = wait_q[walker] <= wait_t'(GrantWait) &&
          (StallBudgets || StarvingHold || wait_q[walker] == '0 ||
           (p1_valid_i && p1_index_i != ContextWidth'(walker))) &&
          (!StarvingHold || StallBudgets || !step_ready_i[walker] || (credits_ok &&
           int'(alp_walk_sched.passes_q[walker]) == int'(wait_q[walker]))) &&
          (!StarvingHold || $countones(alp_walk_sched.overdue) <= 1) &&
          segment_q[walker] == (!idle[walker] && !owed_q[walker]) &&
          (!segment_q[walker] || (steps_left(walk) != '0 || !phase_steps(walk.phase)) &&
           cost_t'(segment_age_q[walker]) + cycles <= segment_limit(walk)) &&
          (!owed_q[walker] || (age_q[walker] != '0 && age_q[walker] <= age_t'(MemLatency)));

      // Whole walk: each answered access costs at most the latency and one segment
      answered = answers_q[walker] * per_access;
      walk_budget_ok[walker] = idle[walker] || hold_q[walker] <= busy_limit(walk) &&
          (segment_q[walker] && hold_q[walker] <= answered + cost_t'(segment_age_q[walker]) ||
           owed_q[walker] &&
           hold_q[walker] <= answered + segment_limit(walk) + cost_t'(age_q[walker]));

      // Since the last invalidation: a marked walk has not restarted yet and restarts within
      // its segment or memory wait, and a walk that has restarted is behind by at most that
      // A walk that finishes as an operation starts is marked too, until its context is taken
      if (idle[walker]) begin
        calm_ok[walker] = 1'b1;
      end else if (marked_i[walker]) begin
        calm_ok[walker] = since_calm_q[walker] == hold_q[walker] &&
            (segment_q[walker] ? since_calm_q[walker] == hold_t'(segment_age_q[walker]) :
             since_calm_q[walker] <= hold_t'(segment_limit(walk)) + hold_t'(age_q[walker]));
      end else begin
        calm_ok[walker] = since_calm_q[walker] <= hold_q[walker] + restart_limit(walk) &&
            (Invalidations || since_calm_q[walker] == hold_q[walker]);
      end

      // Under the hold the whole hold is the restarts so far, each within the busy limit, and the
      // current walk
      if (StarvingHold) begin
        calm_ok[walker] = idle[walker] || (since_calm_q[walker] != '0 &&
            since_calm_q[walker] <= lived(lives_q[walker], busy_limit(walk)) + hold_q[walker]);
      end

      // With stalled ports only the grant wait is bounded, so the time budgets are left out
      if (Stalls && !StallBudgets) begin
        segment_budget_ok[walker] = wait_q[walker] <= wait_t'(GrantBound) &&
            segment_q[walker] == (!idle[walker] && !owed_q[walker]) &&
            (!owed_q[walker] || (age_q[walker] != '0 && age_q[walker] <= age_t'(MemLatency)));
        walk_budget_ok[walker] = 1'b1;
        calm_ok[walker] = 1'b1;
      end
    end
  end

  // A refused request waits only while every context is busy, each since before it
  logic refusal_ok;

  always_comb begin
    refusal_ok = active_i || (idle == '1 && !intake_valid_i);
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      if (!active_i && refused_q[slice] != '0) refusal_ok = 1'b0;
      if (Cfg.NumSlices == 1) begin
        for (int unsigned walker = 0; walker < Walkers; walker++) begin
          if (!idle[walker] && refused_q[slice] > since_calm_q[walker]) refusal_ok = 1'b0;
        end
      end else if (refused_q[slice] != '0 && !passed_q[slice]) begin
        // Refused while the intake was full, so every busy context is older than the refusal,
        // or in the cycle after reset
        if (!(intake_valid_i || (idle == '1 && refused_q[slice] == hold_t'(1))) ||
            (idle != '0 && refused_q[slice] > intake_limit())) begin
          refusal_ok = 1'b0;
        end
        for (int unsigned walker = 0; walker < Walkers; walker++) begin
          if (!idle[walker] && refused_q[slice] > since_calm_q[walker]) refusal_ok = 1'b0;
        end
      end else if (refused_q[slice] != '0) begin
        // Passed over once, so it is next, and no context is taken until it is
        if (int'(alp_walk_sched.rotate_q) != slice || !intake_valid_i ||
            pass_base_q[slice] > intake_limit() + hold_t'(1) ||
            refused_q[slice] < pass_base_q[slice]) begin
          refusal_ok = 1'b0;
        end
        for (int unsigned walker = 0; walker < Walkers; walker++) begin
          if (!idle[walker] && refused_q[slice] - pass_base_q[slice] > since_calm_q[walker]) begin
            refusal_ok = 1'b0;
          end
        end
      end
    end
  end

  if (Cfg.NumSlices > 1 && (Invalidations || SingleWalk)) begin : gen_slices
    $error("the refusal helper for several slices is written for invalidations off");
  end

  // Grant wait split into lost, blocked and operation cycles. An operation holds grants for
  // exactly four cycles, from its first cycle to its acknowledgment, so each lost or blocked
  // cycle follows at most four operation cycles. The scheduler's own count of lost grants
  // follows the lost count up to its mark.
  logic grant_split_ok;
  logic operation_ok;

  always_comb begin
    automatic int unsigned stage = 0;
    operation_ok = run_q <= split_t'(4);
    if (alp_walk_sched.inv_drain_q[0]) stage = 1;
    if (alp_walk_sched.inv_drain_q[1]) stage = 2;
    if (alp_walk_sched.inv_ack_q) stage = 3;
    if (int'(alp_walk_sched.inv_drain_q[0]) + int'(alp_walk_sched.inv_drain_q[1]) +
        int'(alp_walk_sched.inv_ack_q) > 1) begin
      operation_ok = 1'b0;
    end
    if (inv_busy_i && (alp_walk_sched.inv_seen_q ? (stage == 0 || int'(run_q) != stage) :
                       (stage != 0 || run_q != '0))) begin
      operation_ok = 1'b0;
    end
    if (!inv_busy_i && stage != 0) operation_ok = 1'b0;
  end

  always_comb begin
    grant_split_ok = operation_ok;
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      if (int'(alp_walk_sched.passes_q[walker]) !=
          ((int'(lost_q[walker]) < Walkers - 1) ? int'(lost_q[walker]) : Walkers - 1)) begin
        grant_split_ok = 1'b0;
      end
      if (step_ready_i[walker] &&
          (int'(wait_q[walker]) != int'(busy_q[walker]) + int'(lost_q[walker]) +
           int'(blocked_q[walker]) ||
           int'(busy_q[walker]) > 4 * (int'(lost_q[walker]) + int'(blocked_q[walker])) +
           int'(run_q))) begin
        grant_split_ok = 1'b0;
      end
      if (!step_ready_i[walker] &&
          (wait_q[walker] != '0 || lost_q[walker] != '0 || blocked_q[walker] != '0 ||
           busy_q[walker] != '0)) begin
        grant_split_ok = 1'b0;
      end
    end
  end

  // Grant wait with a stalled result port. A waiting context loses at most one grant, after
  // which it is overdue. Every other cycle of its wait lacks result-queue credits, which leaves
  // three or more results queued, so the head is offered and pops within ResultStall + 1
  // cycles. Each pop since the wait began was paid for by a result of a step in flight or
  // granted meanwhile, so at a blocked cycle there have been no more pops than lost grants.
  logic grant_stall_ok;

  always_comb begin
    automatic int unsigned flight = int'(p1_valid_i) + int'(p2_valid_i) + int'(p3_valid_i);
    automatic int unsigned losers = 0;
    grant_stall_ok = int'(result_stall_q) <= ResultStall && int'(mem_stall_q) <= MemStall &&
        (result_stall_q == '0 || result_valid_i) && (mem_stall_q == '0 || mem_req_valid_i);
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      // An operation clears the lost count but not the scheduler's, so a context can stay
      // overdue across it without a lost grant of its own
      if (Invalidations) begin
        if (lost_q[walker] != '0 && int'(alp_walk_sched.passes_q[walker]) != Walkers - 1) begin
          grant_stall_ok = 1'b0;
        end
      end else if (int'(alp_walk_sched.passes_q[walker]) !=
                   ((int'(lost_q[walker]) < Walkers - 1) ? int'(lost_q[walker]) : Walkers - 1))
      begin
        grant_stall_ok = 1'b0;
      end
      if (lost_q[walker] != '0) losers++;
      if (step_ready_i[walker]) begin
        if (int'(wait_q[walker]) != int'(lost_q[walker]) + int'(blocked_q[walker]) ||
            busy_q[walker] != '0 || lost_q[walker] > split_t'(1) ||
            int'(pops_q[walker]) + int'(alp_walk_sched.u_result_queue.count_q) + flight >
            ResultQueueDepth + int'(lost_q[walker]) ||
            int'(blocked_q[walker]) >
            int'(pops_q[walker]) * (ResultStall + 1) + int'(result_stall_q) ||
            int'(blocked_q[walker]) > int'(lost_q[walker]) * (ResultStall + 1) + ResultStall + 1)
        begin
          grant_stall_ok = 1'b0;
        end
      end else if (wait_q[walker] != '0 || lost_q[walker] != '0 || blocked_q[walker] != '0 ||
                   busy_q[walker] != '0 || pops_q[walker] != '0) begin
        grant_stall_ok = 1'b0;
      end
    end
    if (losers > 1) grant_stall_ok = 1'b0;
    if (Invalidations && $countones(alp_walk_sched.overdue) > 1) grant_stall_ok = 1'b0;
  end

  if (StallBudgets) begin : gen_stall_budgets
    if (Walkers != 2) begin : gen_size
      $error("the stall budgets are written for two contexts");
    end

    helper_grant_stall :
    assert property (@(posedge clk_i) !rst_ni || grant_stall_ok);
  end

  // Restarts under the hold. Below the starving mark the scheduler's count follows the walk's
  // restarts. An operation can still start in the cycle of the restart that reaches the mark or
  // in the two cycles after it, before the raised output reaches the controller and back, and
  // that one operation holds the channel until the hold has arrived.
  logic [Walkers-1:0] lives_ok;
  logic               span_ok;

  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      lives_ok[walker] = 1'b1;
      if (!idle[walker]) begin
        if (lives_q[walker] > life_t'(HeldLives) || late_q[walker] > late_t'(1)) begin
          lives_ok[walker] = 1'b0;
        end
        if (lives_q[walker] < StarvingMark) begin
          if (restarts[walker] != lives_q[walker] || starved_q[walker] != '0 ||
              late_q[walker] != '0) begin
            lives_ok[walker] = 1'b0;
          end
        end else if (restarts[walker] != StarvingMark ||
                     int'(lives_q[walker]) + int'(marked_i[walker]) >
                     StarvingRestarts + int'(late_q[walker])) begin
          lives_ok[walker] = 1'b0;
        end
        if ((starved_q[walker] >= late_t'(1) && !alp_walk_sched.walk_starving_o) ||
            (starved_q[walker] >= late_t'(2) && !starving_q) ||
            (starved_q[walker] == late_t'(3) && !starving_2q)) begin
          lives_ok[walker] = 1'b0;
        end
        if (late_q[walker] == late_t'(1) && starved_q[walker] != late_t'(3) &&
            (!inv_busy_i || run_q == '0 || int'(run_q) > int'(starved_q[walker]) + 1)) begin
          lives_ok[walker] = 1'b0;
        end
      end
    end
  end

  // Every cycle against the cycles outside operations: at most five for each of those after
  // the first, plus the current operation run
  typedef logic [HoldWidth+3:0] wide_t;

  function automatic logic spread(hold_t every, hold_t outside, split_t run);
    return outside != '0 && wide_t'(every) + wide_t'(4) <=
        (wide_t'(outside) << 2) + wide_t'(outside) + wide_t'(run);
  endfunction

  always_comb begin
    span_ok = 1'b1;
    for (int unsigned key = 0; key < Keys; key++) begin
      if (pending_q[key] && !spread(span_q[key], wait_for_result_q[key], run_q)) span_ok = 1'b0;
    end
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      if (!idle[walker] && !spread(reach_q[walker], since_calm_q[walker], run_q)) span_ok = 1'b0;
    end
  end

  if (StarvingHold) begin : gen_hold
    if (Walkers != 2 || !Invalidations || (Stalls && !StallBudgets) || Cfg.NumSlices != 1)
    begin : gen_size
      $error("the hold bounds are written for two contexts, one slice and the stall budgets");
    end

    helper_operation_run :
    assert property (@(posedge clk_i) !rst_ni || operation_ok);
    helper_lives :
    assert property (@(posedge clk_i) !rst_ni || lives_ok == '1);
    helper_span :
    assert property (@(posedge clk_i) !rst_ni || span_ok);
    restarts_in_bound :
    assert property (@(posedge clk_i) !rst_ni || lives_in_time == '1);
    held_in_bound :
    assert property (@(posedge clk_i) !rst_ni || held_in_time == '1);
  end

  if (EveryCycle) begin : gen_every_cycle
    helper_grant_split :
    assert property (@(posedge clk_i) !rst_ni || grant_split_ok);
    lost_in_bound :
    assert property (@(posedge clk_i) !rst_ni || lost_in_time == '1);
  end

  helper_pipeline :
  assert property (@(posedge clk_i) !rst_ni || pipe_ok);
  helper_memory_queue :
  assert property (@(posedge clk_i) !rst_ni || queue_ok);
  helper_result_holders :
  assert property (@(posedge clk_i) !rst_ni || results_ok);
  helper_contexts :
  assert property (@(posedge clk_i) !rst_ni || contexts_ok);
  helper_cache_levels :
  assert property (@(posedge clk_i) !rst_ni || caches_ok);
  helper_access_budget :
  assert property (@(posedge clk_i) !rst_ni || access_budget_ok == '1);
  helper_segment_budget :
  assert property (@(posedge clk_i) !rst_ni || segment_budget_ok == '1);
  helper_walk_budget :
  assert property (@(posedge clk_i) !rst_ni || walk_budget_ok == '1);
  helper_calm :
  assert property (@(posedge clk_i) !rst_ni || calm_ok == '1);
  helper_refusal :
  assert property (@(posedge clk_i) !rst_ni || refusal_ok);

  // One-expression forms for the property checker
  result_once :
  assert property (@(posedge clk_i) !rst_ni || result_owed);
  accesses_in_bound :
  assert property (@(posedge clk_i) !rst_ni || within_accesses == '1);
  grant_in_bound :
  assert property (@(posedge clk_i) !rst_ni || grant_in_time == '1);
  segment_in_bound :
  assert property (@(posedge clk_i) !rst_ni || segment_in_time == '1);
  last_answer_in_bound :
  assert property (@(posedge clk_i) !rst_ni || last_in_time == '1);
  result_in_bound :
  assert property (@(posedge clk_i) !rst_ni || result_in_time == '1);
  walk_in_bound :
  assert property (@(posedge clk_i) !rst_ni || walk_in_time == '1);
  calm_in_bound :
  assert property (@(posedge clk_i) !rst_ni || calm_in_time == '1);
  refusal_in_bound :
  assert property (@(posedge clk_i) !rst_ni || refusal_in_time);

`ifdef ALP_WALK_COVER
  // Behaviour the proofs must not rule out
  logic two_stage_result;
  logic refused_result;
  logic both_walking;
  logic slow_segment;

  always_comb begin
    two_stage_result = 1'b0;
    refused_result = 1'b0;
    slow_segment = 1'b0;
    both_walking = !idle[0] && !idle[1] && accesses_q[0] != '0 && accesses_q[1] != '0;
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      if (finish[walker] && ctx_i[walker].regime == REGIME_TWO && accesses_q[walker] != '0) begin
        two_stage_result = 1'b1;
      end
      if (issue[walker] && refusals_q[walker] != '0) refused_result = 1'b1;
      if (issue[walker] && segment_age_q[walker] >= segment_t'(8)) slow_segment = 1'b1;
    end
  end

  cover_two_stage_result :
  cover property (@(posedge clk_i) rst_ni && two_stage_result);
  cover_refused_result :
  cover property (@(posedge clk_i) rst_ni && refused_result);
  cover_both_walking :
  cover property (@(posedge clk_i) rst_ni && both_walking);
  cover_grant_wait :
  cover property (@(posedge clk_i) rst_ni && wait_q[0] != '0);
  cover_slow_segment :
  cover property (@(posedge clk_i) rst_ni && slow_segment);

  // A stalled result port fills the result queue and holds a ready context back
  if (StallBudgets) begin : gen_stall_covers
    cover_result_queue_full :
    cover property (@(posedge clk_i)
        rst_ni && int'(alp_walk_sched.u_result_queue.count_q) == ResultQueueDepth);
    cover_stall_grant_wait :
    cover property (@(posedge clk_i) rst_ni && (int'(wait_q[0]) >= 3 || int'(wait_q[1]) >= 3));
  end
`endif
`else
  // One result per walk taken, for that walk
  alp_walk_bound_result_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_take |-> pending_q[result_key]);

  for (genvar walker = 0; walker < Walkers; walker++) begin : gen_checks
    // Accesses of a walk, with one allowance for each compare that memory refused
    alp_walk_bound_accesses :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        push[walker] |-> accesses_q[walker] < walk_accesses(
        ctx_i[walker]
    ) + refusals_q[walker] * refusal_accesses(
        ctx_i[walker]
    ));

    // A waiting context loses at most 2 x (contexts - 1) grants to others
    alp_walk_bound_lost :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_ready_i[walker] |-> lost_q[walker] <= split_t'(LostBound));

    // A context ready to step is granted within the bound
    alp_walk_bound_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        step_ready_i[walker] |-> ##[0:GrantBound] grant_i[walker] || !step_ready_i[walker]);

    // The next access or the result follows an answer within the bound
    alp_walk_bound_segment :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        answer[walker] && !marked_i[walker] |-> ##[1:SegmentBound] issue[walker] || finish[walker]);

    // The result follows the allocation or the end of the last invalidation within the bound
    alp_walk_bound_calm :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        finish[walker] |-> since_calm_q[walker] <= hold_t'(CalmBound));
  end

  // A refused walk request is taken within the bound
  for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_refusal_checks
    alp_walk_bound_refusal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        walk_valid_i[slice] && !walk_ready_i[slice] |-> refused_q[slice] <= hold_t'(RefusalBound));
  end

  if (StallBudgets) begin : gen_stall_checks
    // The stall budgets hold only while the environment keeps the rules of the proof. Each
    // check counts from the last cycle in which the scheduler held nothing, and is skipped
    // until it is empty again once a rule is broken.
    logic rules_broken;
    logic drained;
    logic rules_kept_q;
    int unsigned walks_checked;
    int unsigned walks_skipped;
    int unsigned results_checked;
    int unsigned results_skipped;
    int unsigned longest_wait;
    int unsigned longest_result_stall;
    int unsigned longest_mem_stall;
    int unsigned most_results;
    int unsigned longest_refusal;

    always_comb begin
      rules_broken = int'(result_stall_q) > ResultStall || int'(mem_stall_q) > MemStall ||
          (inv_busy_i && !Invalidations);
      drained = pending_q == '0 && idle == '1 && owed_q == '0 && !intake_valid_i;
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (owed_q[walker] && int'(age_q[walker]) > MemLatency) rules_broken = 1'b1;
        if (refusals_q[walker] > cost_t'(1)) rules_broken = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) rules_kept_q <= 1'b1;
      else if (rules_broken) rules_kept_q <= 1'b0;
      else if (drained) rules_kept_q <= 1'b1;
    end

    // Count the checked and skipped walks and results
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walks_checked <= 0;
        walks_skipped <= 0;
        results_checked <= 0;
        results_skipped <= 0;
        longest_wait <= 0;
        longest_result_stall <= 0;
        longest_mem_stall <= 0;
        most_results <= 0;
        longest_refusal <= 0;
      end else begin
        for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
          if (rules_kept_q && !rules_broken && int'(refused_q[slice]) > longest_refusal) begin
            longest_refusal <= int'(refused_q[slice]);
          end
        end
        if (int'(result_stall_q) > longest_result_stall) begin
          longest_result_stall <= int'(result_stall_q);
        end
        if (int'(mem_stall_q) > longest_mem_stall) longest_mem_stall <= int'(mem_stall_q);
        if (int'(alp_walk_sched.u_result_queue.count_q) > most_results) begin
          most_results <= int'(alp_walk_sched.u_result_queue.count_q);
        end
        for (int unsigned walker = 0; walker < Walkers; walker++) begin
          if (rules_kept_q && !rules_broken && int'(wait_q[walker]) > longest_wait) begin
            longest_wait <= int'(wait_q[walker]);
          end
        end
        if (finish != '0 && rules_kept_q && !rules_broken) walks_checked <= walks_checked + 1;
        if (finish != '0 && !(rules_kept_q && !rules_broken)) walks_skipped <= walks_skipped + 1;
        if (result_take && rules_kept_q && !rules_broken) results_checked <= results_checked + 1;
        if (result_take && !(rules_kept_q && !rules_broken)) begin
          results_skipped <= results_skipped + 1;
        end
      end
    end

    final begin
      $display("walk stall budgets: %0d walks and %0d results checked, %0d and %0d skipped",
               walks_checked, results_checked, walks_skipped, results_skipped);
      $display("walk stall budgets: longest checked grant wait %0d, %s %0d and %0d, %s %0d",
               longest_wait, "longest result and memory-request stall", longest_result_stall,
               longest_mem_stall, "most queued results", most_results);
      $display("walk stall budgets: longest checked refusal %0d", longest_refusal);
    end

    for (genvar walker = 0; walker < Walkers; walker++) begin : gen_walker
      hold_t limit;

      assign limit = walk_limit(ctx_i[walker]);

      // A context ready to step is granted within the stall grant wait
      alp_walk_bound_stall_grant :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          step_ready_i[walker] && rules_kept_q && !rules_broken |->
          int'(wait_q[walker]) <= GrantWait);

      // The next access or the result follows an answer within the segment budget
      alp_walk_bound_stall_segment :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rules_kept_q && !rules_broken |-> segment_in_time[walker] && last_in_time[walker]);

      // The result is pushed within the whole-walk bound
      alp_walk_bound_stall_walk :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          finish[walker] && rules_kept_q && !rules_broken |-> hold_q[walker] <= limit);

      // With invalidations, the result is pushed within the walk bound and the restart time of
      // the later of the allocation and the last acknowledgment
      if (Invalidations && !StarvingHold) begin : gen_calm
        alp_walk_bound_stall_calm :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            rules_kept_q && !rules_broken |-> calm_in_time[walker]);
      end
    end

    // A refused request is taken within the refusal bound
    for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_slice
      alp_walk_bound_stall_refusal :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rules_kept_q && !rules_broken |-> refused_q[slice] <= refusal_limit());
    end

    // A request gets its result within the request bound, which operations lengthen without
    // limit
    if (!Invalidations) begin : gen_result
      alp_walk_bound_stall_result :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          result_take && rules_kept_q && !rules_broken |->
          wait_for_result_q[result_key] <=
          hold_t'(2) * intake_limit() + hold_t'(1) + hold_t'(ResultWait));
    end
  end

  if (StarvingHold) begin : gen_hold_checks
    // The hold bounds count only while the environment keeps the rules of the proof, from the
    // last cycle in which the scheduler held nothing, as the stall checks do
    logic rules_broken;
    logic drained;
    logic rules_kept_q;
    int unsigned walks_checked;
    int unsigned walks_skipped;
    int unsigned results_checked;
    int unsigned results_skipped;
    int unsigned most_restarts;
    int unsigned longest_walk;
    int unsigned longest_result;
    int unsigned held_starts;

    always_comb begin
      rules_broken = op_start && starving_2q;
      if (StallBudgets) begin
        if (int'(result_stall_q) > ResultStall || int'(mem_stall_q) > MemStall) rules_broken = 1'b1;
      end else if ((result_valid_i && !result_ready_i) || (mem_req_valid_i && !mem_req_ready_i)) begin
        rules_broken = 1'b1;
      end
      drained = pending_q == '0 && idle == '1 && owed_q == '0 && !intake_valid_i;
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (owed_q[walker] && int'(age_q[walker]) > MemLatency) rules_broken = 1'b1;
        if (refusals_q[walker] > cost_t'(1)) rules_broken = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) rules_kept_q <= 1'b1;
      else if (rules_broken) rules_kept_q <= 1'b0;
      else if (drained) rules_kept_q <= 1'b1;
    end

    // Count the checked and skipped walks and results
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        walks_checked <= 0;
        walks_skipped <= 0;
        results_checked <= 0;
        results_skipped <= 0;
        most_restarts <= 0;
        longest_walk <= 0;
        longest_result <= 0;
        held_starts <= 0;
      end else begin
        if (op_start && alp_walk_sched.walk_starving_o) held_starts <= held_starts + 1;
        for (int unsigned walker = 0; walker < Walkers; walker++) begin
          if (finish[walker] && rules_kept_q && !rules_broken) begin
            if (int'(lives_q[walker]) > most_restarts) most_restarts <= int'(lives_q[walker]);
            if (int'(reach_q[walker]) > longest_walk) longest_walk <= int'(reach_q[walker]);
          end
        end
        if (finish != '0 && rules_kept_q && !rules_broken) walks_checked <= walks_checked + 1;
        if (finish != '0 && !(rules_kept_q && !rules_broken)) walks_skipped <= walks_skipped + 1;
        if (result_take && rules_kept_q && !rules_broken) begin
          results_checked <= results_checked + 1;
          if (int'(span_q[result_key]) > longest_result) begin
            longest_result <= int'(span_q[result_key]);
          end
        end
        if (result_take && !(rules_kept_q && !rules_broken)) begin
          results_skipped <= results_skipped + 1;
        end
      end
    end

    final begin
      $display("walk hold bounds: %0d walks and %0d results checked, %0d and %0d skipped",
               walks_checked, results_checked, walks_skipped, results_skipped);
      $display("walk hold bounds: most restarts of a checked walk %0d, longest walk %0d, %s %0d",
               most_restarts, longest_walk, "longest request", longest_result);
      $display("walk hold bounds: %0d operations started with the starving output up", held_starts);
    end

    for (genvar walker = 0; walker < Walkers; walker++) begin : gen_walker
      hold_t limit;

      assign limit = every_cycle(held_limit(ctx_i[walker]));

      // A walk restarts at most once past the starving mark
      alp_walk_bound_hold_restarts :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !idle[walker] && rules_kept_q && !rules_broken |-> lives_q[walker] <= life_t'(HeldLives));

      // The result is pushed within the held bound of the allocation, every cycle counted
      alp_walk_bound_hold_walk :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          finish[walker] && rules_kept_q && !rules_broken |-> reach_q[walker] <= limit);
    end

    // A request gets its result within the held request bound, every cycle counted
    alp_walk_bound_hold_result :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        result_take && rules_kept_q && !rules_broken |->
        span_q[result_key] <= every_cycle(
        hold_t'(2) * intake_limit() + hold_t'(1) + hold_t'(ResultWait)
    ));
  end
`endif

endmodule
