// Store walk result properties
module alp_walk_store_props
  import alp_pkg::*;
  import alp_walk_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type walk_ctx_t = alp_walk_pkg::walk_ctx_t,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type mem_rsp_t = alp_pkg::mem_rsp_t,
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

    // Memory answers
    input logic     mem_rsp_valid_i,
    input mem_rsp_t mem_rsp_i,

    // Intake, contexts and the step that pushes a result or an access
    input logic                         intake_valid_i,
    input walk_req_t                    intake_i,
    input walk_ctx_t                    ctx_i         [Walkers],
    input logic                         p3_valid_i,
    input logic      [ContextWidth-1:0] p3_index_i,
    input step_op_e                     p3_op_i,
    input walk_ctx_t                    p3_ctx_i,
    input logic                         result_push_i,
    input walk_rsp_t                    push_result_i,
    input logic                         mem_push_i,
    input mem_req_t                     push_req_i
);

  localparam int unsigned KeyWidth = SliceIdWidth + SliceMissIdWidth;
  localparam int unsigned Keys = 1 << KeyWidth;

  typedef logic [KeyWidth-1:0] key_t;

  // Rights of the request that a walk was started for
  typedef struct packed {
    logic store;
    priv_e priv;
    logic virt;
    logic sum;
    logic vs_sum;
    regime_e regime;
  } rights_t;

  function automatic rights_t rights_of(walk_req_t request);
    rights_t rights;
    rights.store = request.access == ACC_STORE || request.access == ACC_AMO;
    rights.priv = request.ctx.priv;
    rights.virt = request.ctx.virt;
    rights.sum = request.ctx.sum;
    rights.vs_sum = request.ctx.vs_sum;
    rights.regime = alp_regime(request.ctx);
    return rights;
  endfunction

  // The form that the slice assumes of a store walk result, with the front end's permission
  // check: a fault, a store fault, a leaf that refuses the store, or D set in every stage
  function automatic logic store_ready(fill_t fill, rights_t rights);
    logic has_vs;
    logic has_g;
    logic vs_sum;
    logic user_ok;
    logic allowed;
    logic clean;
    has_vs = fill.entry.regime inside {REGIME_SINGLE, REGIME_TWO};
    has_g = fill.entry.regime inside {REGIME_TWO, REGIME_GONLY};
    vs_sum = fill.entry.regime == REGIME_TWO ? rights.vs_sum : rights.sum;
    user_ok = rights.priv == PRIV_U ? fill.entry.vs_perm.u : (!fill.entry.vs_perm.u || vs_sum);
    allowed = (!has_vs || (user_ok && fill.entry.vs_perm.w && fill.entry.vs_perm.r)) &&
        (!has_g || (fill.entry.g_perm.w && fill.entry.g_perm.r));
    clean = (has_vs && !fill.entry.vs_perm.d) || (has_g && !fill.entry.g_perm.d);
    return fill.fault.kind != FAULT_NONE || fill.store_fault.kind != FAULT_NONE || !allowed ||
        !clean;
  endfunction

  // Record the rights of every request taken, by slice and miss entry
  rights_t [Keys-1:0] rights_q;
  logic    [Keys-1:0] recorded_q;
  logic               result_take;
  key_t               result_key;
  logic               result_ok;

  assign result_take = result_valid_i && result_ready_i;
  assign result_key = {result_i.slice, result_i.miss_id};
  assign result_ok = !rights_q[result_key].store || store_ready(
      result_i.fill, rights_q[result_key]
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recorded_q <= '0;
    end else begin
      for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
        if (walk_valid_i[slice] && walk_ready_i[slice]) begin
          recorded_q[{walk_i[slice].slice, walk_i[slice].miss_id}] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      if (walk_valid_i[slice] && walk_ready_i[slice]) begin
        rights_q[{walk_i[slice].slice, walk_i[slice].miss_id}] <= rights_of(walk_i[slice]);
      end
    end
  end

  // Whether memory holds the first-stage leaf of each walk with D set, as far as its answers
  // show: the D bit of the last first-stage PTE read, or a first-stage AtomicCompare that
  // matched and set D
  pte_word_t               sent_compare_q[Walkers];
  pte_word_t               sent_swap_q   [Walkers];
  logic      [Walkers-1:0] first_dirty_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_dirty_q <= '0;
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        automatic walk_ctx_t walk = ctx_i[walker];
        automatic pte_t answered = pte_t'(mem_rsp_i.data);
        automatic pte_t swapped = pte_t'(sent_swap_q[walker]);
        if (mem_rsp_valid_i && int'(mem_rsp_i.src) == walker && !walk.g_stage) begin
          if (walk.phase == PH_WAIT) first_dirty_q[walker] <= !mem_rsp_i.fault && answered.d;
          if (walk.phase == PH_AMO_WAIT) begin
            first_dirty_q[walker] <= !mem_rsp_i.fault &&
                mem_rsp_i.data == sent_compare_q[walker] && swapped.d;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_push_i && push_req_i.kind == MEM_PTE_AMO) begin
      sent_compare_q[p3_index_i] <= push_req_i.compare;
      sent_swap_q[p3_index_i] <= push_req_i.swap;
    end
  end

  // A G-stage AtomicCompare that sets D in the final page's leaf of a two-stage walk
  logic final_dirty_push;
  logic final_dirty_ok;

  always_comb begin
    automatic pte_t compared = pte_t'(push_req_i.compare);
    automatic pte_t swapped = pte_t'(push_req_i.swap);
    final_dirty_push = mem_push_i && push_req_i.kind == MEM_PTE_AMO &&
        p3_ctx_i.regime == REGIME_TWO && p3_ctx_i.g_stage && p3_ctx_i.purpose == GP_FINAL &&
        swapped.d && !compared.d;
  end

  assign final_dirty_ok = !final_dirty_push || first_dirty_q[p3_index_i];

`ifdef FORMAL
  // Store permission of a first-stage leaf, as the walk decides it
  function automatic logic leaf_allows(walk_ctx_t walk);
    pte_t leaf;
    leaf = pte_t'(walk.vs_pte);
    return store_allowed(leaf, walk.user, walk.sum);
  endfunction

  // A first-stage A or D update is in flight or being checked
  function automatic logic first_update(walk_ctx_t walk);
    return !walk.g_stage && (walk.phase == PH_AMO_WAIT || walk.phase == PH_AMO_CHECK);
  endfunction

  // Facts about a busy store walk that make its result ready for the store when it finishes
  function automatic logic [4:0] walk_sound(walk_ctx_t walk);
    pte_t leaf;
    pte_t guest;
    logic sf_set;
    logic [4:0] facts;
    leaf = pte_t'(walk.vs_pte);
    guest = pte_t'(walk.g_pte);
    sf_set = walk.store_fault.kind != FAULT_NONE;

    // Under Svade a clean first-stage leaf that allows the store carries a store fault
    facts[0] = !leaf_allows(walk) || leaf.d || walk.vs_adue || sf_set;

    // First-stage updates happen only with Svadu on
    facts[1] = walk.vs_adue || (!first_update(walk) && walk.purpose != GP_TABLE_WRITE);

    // The final translation of a two-stage walk starts once the first-stage leaf is dirty,
    // refuses the store, or has faulted it. Until then a first-stage read or update is for a
    // table or the leaf.
    facts[2] = !(walk.regime == REGIME_TWO && walk.purpose == GP_FINAL &&
                 walk.phase != PH_START) ||
        (walk.g_stage || walk.phase == PH_GLOOKUP) && (leaf.d || !leaf_allows(walk) || sf_set);

    // A pending first-stage update sets D unless the leaf needs none. A refused compare
    // clears the store fault, so this must hold without it.
    facts[3] = !(first_update(walk) || walk.purpose == GP_TABLE_WRITE) || walk.vs_upd_d || leaf.d ||
        !leaf_allows(walk);

    // A G-stage update of the final page sets D unless the page needs none
    facts[4] = !(walk.g_stage && walk.purpose == GP_FINAL &&
                 (walk.phase == PH_AMO_WAIT || walk.phase == PH_AMO_CHECK)) ||
        walk.g_upd_d || guest.d || !guest.w || sf_set || !walk.g_adue ||
        (walk.regime == REGIME_TWO && !leaf_allows(walk));
    return (walk.store && walk.phase != PH_IDLE) ? facts : '1;
  endfunction

  // Contexts carry the rights of the request they hold
  logic contexts_sound;
  logic [4:0] facts_sound;
  logic intake_sound;
  logic queue_sound;
  logic push_sound;

  always_comb begin
    contexts_sound = 1'b1;
    facts_sound = '1;
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      automatic walk_ctx_t walk = ctx_i[walker];
      automatic rights_t   rights = rights_q[{walk.slice, walk.miss_id}];
      facts_sound = facts_sound & walk_sound(walk);
      if (walk.phase != PH_IDLE &&
          (!recorded_q[{walk.slice, walk.miss_id}] || walk.store != rights.store ||
           walk.user != (rights.priv == PRIV_U) ||
           walk.sum != (rights.virt ? rights.vs_sum : rights.sum) || walk.regime != rights.regime)) begin
        contexts_sound = 1'b0;
      end
    end
  end

  // The step in P3 works on a sound context in a phase that steps
  logic pipe_sound;
  rights_t pipe_rights;

  assign pipe_rights = rights_q[{p3_ctx_i.slice, p3_ctx_i.miss_id}];
  assign pipe_sound = !p3_valid_i || (p3_op_i == step_of(
      p3_ctx_i
  ) && walk_sound(
      p3_ctx_i
  ) == '1 && p3_ctx_i.store == pipe_rights.store && p3_ctx_i.user == (pipe_rights.priv == PRIV_U) &&
      p3_ctx_i.sum == (pipe_rights.virt ? pipe_rights.vs_sum : pipe_rights.sum) &&
      p3_ctx_i.regime == pipe_rights.regime);

  // A recorded regime agrees with the virtualization mode it was formed from
  logic rights_sound;

  always_comb begin
    rights_sound = 1'b1;
    for (int unsigned key = 0; key < Keys; key++) begin
      if (recorded_q[key]) begin
        case (rights_q[key].regime)
          REGIME_SINGLE: if (rights_q[key].virt) rights_sound = 1'b0;
          REGIME_TWO, REGIME_GONLY: if (!rights_q[key].virt) rights_sound = 1'b0;
          default: ;
        endcase
      end
    end
  end

  assign intake_sound = !intake_valid_i || (recorded_q[{intake_i.slice, intake_i.miss_id}] &&
      rights_q[{intake_i.slice, intake_i.miss_id}] == rights_of(
      intake_i
  ));
  // Every queued result, not only the head, because a stalled port holds up to four
  always_comb begin
    queue_sound = 1'b1;
    for (int unsigned slot = 0; slot < ResultQueueDepth; slot++) begin
      automatic walk_rsp_t queued;
      automatic rights_t   rights;
      queued = alp_walk_sched.u_result_queue.slots_q[
          (int'(alp_walk_sched.u_result_queue.head_q) + slot) % ResultQueueDepth];
      rights = rights_q[{queued.slice, queued.miss_id}];
      if (slot < int'(alp_walk_sched.u_result_queue.count_q) &&
          !(recorded_q[{queued.slice, queued.miss_id}] &&
            (!rights.store || store_ready(
              queued.fill, rights
          )))) begin
        queue_sound = 1'b0;
      end
    end
  end

  // The recorded state of the first-stage leaf follows the walk from the leaf's read on
  function automatic logic dirty_sound(walk_ctx_t walk, logic first_dirty, pte_word_t compare,
                                       pte_word_t swap);
    pte_t leaf;
    pte_t read;
    pte_t swapped;
    logic updating;
    leaf = pte_t'(walk.vs_pte);
    read = pte_t'(walk.rsp_data);
    swapped = pte_t'(swap);
    updating = (walk.vs_upd_a || walk.vs_upd_d) && !(walk.vs_upd_d && leaf.d);
    if (walk.regime != REGIME_TWO || walk.phase == PH_IDLE) return 1'b1;
    if (!walk.g_stage && walk.phase == PH_DECODE) begin
      return first_dirty == (!walk.rsp_fault && read.d);
    end
    if (!walk.g_stage && walk.phase == PH_AMO_WAIT) begin
      return updating && first_dirty == leaf.d && compare == walk.vs_pte &&
          swapped.d == (leaf.d || walk.vs_upd_d);
    end
    if (!walk.g_stage && walk.phase == PH_AMO_CHECK) begin
      return updating && first_dirty ==
          (!walk.rsp_fault && walk.rsp_data == walk.vs_pte && (leaf.d || walk.vs_upd_d));
    end
    if ((walk.g_stage || walk.phase == PH_GLOOKUP) && walk.purpose != GP_TABLE_READ) begin
      return first_dirty == leaf.d && (walk.purpose != GP_TABLE_WRITE || updating);
    end
    return 1'b1;
  endfunction

  logic dirty_tracked;

  always_comb begin
    dirty_tracked = 1'b1;
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      if (!dirty_sound(
              ctx_i[walker], first_dirty_q[walker], sent_compare_q[walker], sent_swap_q[walker]
          )) begin
        dirty_tracked = 1'b0;
      end
    end
  end

  assign push_sound = !result_push_i ||
      !rights_q[{push_result_i.slice, push_result_i.miss_id}].store ||
      store_ready(
      push_result_i.fill, rights_q[{push_result_i.slice, push_result_i.miss_id}]
  );

  helper_store_facts :
  assert property (@(posedge clk_i) !rst_ni || facts_sound == '1);
  helper_store_contexts :
  assert property (@(posedge clk_i) !rst_ni || contexts_sound);
  helper_store_pipe :
  assert property (@(posedge clk_i) !rst_ni || pipe_sound);
  helper_store_rights :
  assert property (@(posedge clk_i) !rst_ni || rights_sound);
  helper_store_intake :
  assert property (@(posedge clk_i) !rst_ni || intake_sound);
  helper_store_push :
  assert property (@(posedge clk_i) !rst_ni || push_sound);
  helper_store_queue :
  assert property (@(posedge clk_i) !rst_ni || queue_sound);
  helper_first_dirty :
  assert property (@(posedge clk_i) !rst_ni || dirty_tracked);

  // One-expression forms for the property checker
  store_result_ready :
  assert property (@(posedge clk_i) !rst_ni || !result_take || result_ok);
  final_dirty_after_first :
  assert property (@(posedge clk_i) !rst_ni || final_dirty_ok);
`else
  logic unused_inputs;
  assign unused_inputs = ^{intake_valid_i, intake_i, result_push_i, push_result_i, recorded_q,
                          p3_valid_i, p3_op_i};

  for (genvar walker = 0; walker < Walkers; walker++) begin : gen_unused
    logic unused_ctx;
    assign unused_ctx = ^ctx_i[walker];
  end

  // A store walk result faults, refuses the store, or has D set in every stage it uses
  alp_walk_store_result_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_take |-> result_ok);

  // The final page of a two-stage walk gets D only once its first-stage leaf has D in memory
  alp_walk_store_final_dirty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_dirty_push |-> final_dirty_ok);

  // Count the checked updates
  int unsigned final_dirty_checked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) final_dirty_checked <= 0;
    else if (final_dirty_push) final_dirty_checked <= final_dirty_checked + 1;
  end

  final $display("walk store: %0d final-page D updates checked", final_dirty_checked);
`endif

endmodule
