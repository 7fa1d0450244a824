// Walk scheduler
module alp_walk_sched
  import alp_pkg::*;
  import alp_walk_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type ctrl_t = alp_pkg::ctrl_t,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type mem_rsp_t = alp_pkg::mem_rsp_t,
    parameter type inv_t = alp_pkg::inv_t
) (
    input logic  clk_i,
    // The step valid and the assertions read the reset synchronously
    // verilator lint_off SYNCASYNCNET
    input logic  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input ctrl_t ctrl_i,

    // Walk requests from the slices
    input  logic      walk_valid_i[Cfg.NumSlices],
    input  walk_req_t walk_i      [Cfg.NumSlices],
    output logic      walk_ready_o[Cfg.NumSlices],

    // Walk results
    output logic      result_valid_o,
    output walk_rsp_t result_o,
    input  logic      result_ready_i,

    // Memory port
    output logic     mem_req_valid_o,
    output mem_req_t mem_req_o,
    input  logic     mem_req_ready_i,
    input  logic     mem_rsp_valid_i,
    input  mem_rsp_t mem_rsp_i,

    // Invalidation channel
    input  logic   inv_valid_i,
    input  inv_t   inv_i,
    output logic   inv_ack_o,
    input  epoch_t epoch_i,

    // Busy contexts, and a walk that invalidations keep restarting
    output logic [BusyCountWidth-1:0] busy_o,
    output logic                      walk_starving_o
);

  localparam int unsigned Walkers = Cfg.NumWalkers;
  localparam int unsigned ContextWidth = (Walkers > 1) ? $clog2(Walkers) : 1;
  localparam int unsigned SliceWidth = (Cfg.NumSlices > 1) ? $clog2(Cfg.NumSlices) : 1;
  localparam int unsigned MemCountWidth = $clog2(MemQueueDepth + 1);
  localparam int unsigned ResultCountWidth = $clog2(ResultQueueDepth + 1);
  localparam int unsigned RestartCountWidth = $clog2(StarvingRestarts + 1);

  // Grants a ready context may lose before it goes ahead of older contexts. At one less than
  // the context count, no other context can win twice while it waits ahead.
  localparam int unsigned GrantPasses = (Walkers > 1) ? Walkers - 1 : 1;
  localparam int unsigned PassCountWidth = $clog2(GrantPasses + 1);

  typedef logic [ContextWidth-1:0] context_t;
  typedef logic [RestartCountWidth-1:0] restart_count_t;
  typedef logic [PassCountWidth-1:0] pass_count_t;

  // Contexts
  walk_ctx_t                             ctx_q                  [Walkers];
  walk_ctx_t                             ctx_data_q             [Walkers];
  walk_ctx_t                             ctx_d                  [Walkers];
  logic           [         Walkers-1:0] ctx_write;
  phase_e                                phase_q                [Walkers];
  logic           [         Walkers-1:0] marked_q;
  epoch_t                                epoch_q                [Walkers];
  logic           [         Walkers-1:0] idle;
  logic           [         Walkers-1:0] step_ready;
  logic           [         Walkers-1:0] in_pipe_q;
  logic           [         Walkers-1:0] leaving;
  logic           [         Walkers-1:0] grant;
  logic           [         Walkers-1:0] age_request;
  pass_count_t                           passes_q               [Walkers];
  logic           [         Walkers-1:0] overdue;
  logic                                  active_q;
  restart_count_t                        restarts_q             [Walkers];
  logic                                  starving;

  // Intake
  logic           [      SliceWidth-1:0] rotate_q;
  logic           [   Cfg.NumSlices-1:0] intake_grant;
  logic           [   Cfg.NumSlices-1:0] intake_after;
  logic                                  intake_open;
  logic                                  intake_accept;
  walk_req_t                             intake_request;
  logic                                  intake_valid_q;
  walk_req_t                             intake_q;
  logic                                  alloc_valid;
  context_t                              alloc_index;

  // Invalidation
  logic                                  inv_seen_q;
  logic           [                 1:0] inv_drain_q;
  logic                                  inv_ack_q;
  logic                                  inv_acked_q;
  epoch_t                                inv_epoch_q;
  logic                                  inv_start;
  logic                                  inv_busy;
  epoch_t                                local_epoch;
  epoch_t                                fresh_epoch;

  // Step pipeline
  logic                                  p1_valid_q;
  context_t                              p1_index_q;
  step_op_e                              p1_op_q;
  walk_ctx_t                             p1_ctx_q;
  logic                                  p2_valid_q;
  context_t                              p2_index_q;
  step_op_e                              p2_op_q;
  walk_ctx_t                             p2_ctx_q;
  pte_flags_t                            p2_flags_q;
  logic                                  p2_range_ok_q;
  logic                                  p2_amo_match_q;
  logic                                  p3_valid_q;
  context_t                              p3_index_q;
  step_op_e                              p3_op_q;
  walk_ctx_t                             p3_ctx_q;
  pte_flags_t                            p3_flags_q;
  logic                                  p3_range_ok_q;
  logic                                  p3_amo_match_q;
  logic                                  step_grant;
  context_t                              step_index;
  walk_ctx_t                             step_ctx;
  logic                                  credits_ok;
  int unsigned                           in_flight;
  logic                                  p3_marked;

  // Step outcome
  walk_ctx_t                             step_next;
  logic                                  step_mem_push;
  mem_req_t                              step_mem_req;
  logic                                  step_result_push;
  walk_rsp_t                             step_result;
  logic                                  mem_push;
  logic                                  result_push;
  logic                                  install_open;
  logic                                  step_vs_install;
  logic                                  step_g_nonleaf_install;
  logic                                  step_g_leaf_install;
  logic                                  step_g_leaf_evict;
  logic                                  g_leaf_evict;

  // Walk caches
  logic                                  vs_compare;
  logic                                  g_compare;
  logic                                  chain_decode;
  vaddr_t                                lookup_gpa;
  wc_key_t                               vs_lookup_key;
  wc_key_t                               g_lookup_key;
  logic                                  vs_hit;
  wc_key_t                               vs_hit_key;
  wc_data_t                              vs_hit_data;
  logic                                  g_leaf_hit;
  wc_key_t                               g_leaf_hit_key;
  wc_data_t                              g_leaf_hit_data;
  logic                                  g_nonleaf_hit;
  wc_key_t                               g_nonleaf_hit_key;
  wc_data_t                              g_nonleaf_hit_data;
  logic                                  vs_install;
  wc_key_t                               vs_install_key;
  wc_data_t                              vs_install_data;
  logic                                  g_nonleaf_install;
  wc_key_t                               g_nonleaf_install_key;
  wc_data_t                              g_nonleaf_install_data;
  logic                                  g_leaf_install;
  wc_key_t                               g_leaf_install_key;
  wc_data_t                              g_leaf_install_data;

  // Output queues
  logic           [   MemCountWidth-1:0] mem_count;
  logic           [ResultCountWidth-1:0] result_count;

  // Memory answers
  context_t                              rsp_index;

  // Accept requests from the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // Invalidation: mark, let the pipeline drain for three cycles, then acknowledge
  assign inv_start = inv_valid_i && !inv_seen_q;
  assign inv_busy  = inv_valid_i && !inv_acked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_seen_q  <= 1'b0;
      inv_drain_q <= '0;
      inv_ack_q   <= 1'b0;
      inv_acked_q <= 1'b0;
      inv_epoch_q <= '0;
    end else begin
      inv_drain_q <= {inv_drain_q[0], inv_start};
      inv_ack_q   <= inv_drain_q[1];
      if (inv_start) inv_epoch_q <= inv_i.epoch;
      if (!inv_valid_i) begin
        inv_seen_q  <= 1'b0;
        inv_acked_q <= 1'b0;
      end else begin
        inv_seen_q <= 1'b1;
        if (inv_ack_q) inv_acked_q <= 1'b1;
      end
    end
  end

  assign inv_ack_o   = inv_ack_q;

  // Count of operations applied here, ahead of the broadcast count until completion
  assign local_epoch = (inv_valid_i && inv_acked_q) ? inv_epoch_q : epoch_i;
  assign fresh_epoch = inv_ack_q ? inv_epoch_q : local_epoch;

  // Context states
  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      idle[walker] = ctx_q[walker].phase == PH_IDLE;
      leaving[walker] = p3_valid_q && p3_index_q == context_t'(walker);
      step_ready[walker] = phase_steps(ctx_q[walker].phase) && !in_pipe_q[walker];
    end
  end

  // Contexts from their grant until their step leaves P3, kept in flops for the grant path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_pipe_q <= '0;
    else in_pipe_q <= (in_pipe_q | grant) & ~leaving;
  end

  // Round robin over the slices: the lowest valid one from the pointer on, else the lowest
  always_comb begin
    intake_grant = '0;
    intake_after = '0;
    for (int unsigned slice = Cfg.NumSlices; slice > 0; slice--) begin
      if (walk_valid_i[slice-1]) begin
        intake_grant = '0;
        intake_grant[slice-1] = 1'b1;
        if (slice - 1 >= int'(rotate_q)) begin
          intake_after = '0;
          intake_after[slice-1] = 1'b1;
        end
      end
    end
    if (intake_after != '0) intake_grant = intake_after;
  end

  // A request waits a cycle in the intake register, then takes the lowest idle context
  assign alloc_valid = intake_valid_q && !inv_busy && idle != '0;
  assign intake_open = active_q && !inv_busy && (!intake_valid_q || idle != '0);

  always_comb begin
    intake_accept  = 1'b0;
    intake_request = walk_i[0];
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      walk_ready_o[slice] = intake_open && intake_grant[slice];
      if (intake_open && intake_grant[slice]) begin
        intake_accept  = 1'b1;
        intake_request = walk_i[slice];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      intake_valid_q <= 1'b0;
    end else if (intake_accept) begin
      intake_valid_q <= 1'b1;
    end else if (alloc_valid) begin
      intake_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (intake_accept) intake_q <= intake_request;
  end

  // Lowest idle context
  always_comb begin
    alloc_index = '0;
    for (int unsigned walker = Walkers; walker > 0; walker--) begin
      if (idle[walker-1]) alloc_index = context_t'(walker - 1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rotate_q <= '0;
    end else if (intake_accept) begin
      for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
        if (intake_grant[slice]) begin
          rotate_q <= (slice == Cfg.NumSlices - 1) ? '0 : SliceWidth'(slice + 1);
        end
      end
    end
  end

  // Oldest ready context takes the next step, when both queues can take its outcome
  assign in_flight = int'(p1_valid_q) + int'(p2_valid_q) + int'(p3_valid_q);
  assign credits_ok = int'(mem_count) + in_flight < int'(MemQueueDepth) &&
      int'(result_count) + in_flight < int'(ResultQueueDepth);

  // Count the grants each waiting context loses to another
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned walker = 0; walker < Walkers; walker++) passes_q[walker] <= '0;
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (!step_ready[walker] || grant[walker]) begin
          passes_q[walker] <= '0;
        end else if (age_request != '0 && passes_q[walker] != pass_count_t'(GrantPasses)) begin
          passes_q[walker] <= passes_q[walker] + 1'b1;
        end
      end
    end
  end

  // Overdue contexts alone compete, oldest first. A context that waits stays ready, so an
  // overdue one always requests and the grant is never withheld.
  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      overdue[walker] = passes_q[walker] == pass_count_t'(GrantPasses);
    end
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      age_request[walker] = step_ready[walker] && credits_ok && !inv_busy &&
          (overdue[walker] || overdue == '0);
    end
  end

  alp_walk_age #(
      .Cfg    (Cfg),
      .Entries(Walkers)
  ) u_age (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .alloc_valid_i(alloc_valid),
      .alloc_index_i(alloc_index),
      .request_i    (age_request),
      .grant_o      (grant)
  );

  always_comb begin
    step_grant = grant != '0;
    step_index = '0;
    step_ctx   = ctx_q[0];
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      if (grant[walker]) begin
        step_index = context_t'(walker);
        step_ctx   = ctx_q[walker];
      end
    end
  end

  // P1: chosen step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q <= 1'b0;
      p1_index_q <= '0;
      p1_op_q    <= OP_DECODE;
    end else begin
      p1_valid_q <= step_grant;
      if (step_grant) begin
        p1_index_q <= step_index;
        p1_op_q    <= step_of(step_ctx);
      end
    end
  end

  // Load the context copies only with a valid step, and reset them like the contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_ctx_q <= '0;
      p2_ctx_q <= '0;
      p3_ctx_q <= '0;
    end else begin
      if (step_grant) p1_ctx_q <= step_ctx;
      if (p1_valid_q) p2_ctx_q <= p1_ctx_q;
      if (p2_valid_q) p3_ctx_q <= p2_ctx_q;
    end
  end

  // P2: cache compares and PTE checks; a decode compares too, so that its install can
  // replace an entry another walk made meanwhile rather than add a second one
  assign vs_compare = p1_valid_q &&
      (p1_op_q == OP_VS_LOOKUP || (p1_op_q == OP_DECODE && !p1_ctx_q.g_stage));
  assign g_compare = p1_valid_q && (p1_op_q == OP_G_LOOKUP || chain_decode ||
      ((p1_op_q == OP_DECODE || p1_op_q == OP_AMO_CHECK) && p1_ctx_q.g_stage));

  // A first-stage decode of a two-stage walk looks up the address it leads to in the G-stage
  // caches, so the step can go on to the G stage without a lookup step of its own
  assign chain_decode = p1_op_q == OP_DECODE && !p1_ctx_q.g_stage && p1_ctx_q.regime == REGIME_TWO;
  assign lookup_gpa = chain_decode ? decode_gpa(p1_ctx_q) : p1_ctx_q.gpa;

  always_comb begin
    vs_lookup_key = '{
        regime: p1_ctx_q.regime,
        global_page: 1'b0,
        asid: p1_ctx_q.asid,
        vmid: p1_ctx_q.vmid,
        core: p1_ctx_q.core,
        wide: p1_ctx_q.vs_wide,
        level: '0,
        napot: 1'b0,
        vpn: p1_ctx_q.vpn[EntryVpnWidth-1:0]
    };
    g_lookup_key = '{
        regime: GuestCacheRegime,
        global_page: 1'b0,
        asid: '0,
        vmid: p1_ctx_q.vmid,
        core: p1_ctx_q.core,
        wide: p1_ctx_q.g_wide,
        level: '0,
        napot: 1'b0,
        vpn: lookup_gpa[PageOffsetWidth+:EntryVpnWidth]
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p2_valid_q     <= 1'b0;
      p2_index_q     <= '0;
      p2_op_q        <= OP_DECODE;
      p2_flags_q     <= '0;
      p2_range_ok_q  <= 1'b0;
      p2_amo_match_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
      if (p1_valid_q) begin
        p2_index_q <= p1_index_q;
        p2_op_q <= p1_op_q;
        p2_flags_q <= pte_check(
            p1_ctx_q.rsp_data,
            p1_ctx_q.g_stage ? p1_ctx_q.g_level : p1_ctx_q.vs_level,
            p1_ctx_q.g_stage ? p1_ctx_q.g_pbmte : p1_ctx_q.vs_pbmte
        );
        p2_amo_match_q <= p1_ctx_q.rsp_data == (p1_ctx_q.g_stage ? p1_ctx_q.g_pte : p1_ctx_q.vs_pte);
        case (p1_op_q)
          OP_BARE: p2_range_ok_q <= pa_in_range({p1_ctx_q.vpn, {PageOffsetWidth{1'b0}}});
          OP_VS_LOOKUP: p2_range_ok_q <= va_canonical(p1_ctx_q.vpn, p1_ctx_q.vs_wide);
          OP_G_LOOKUP, OP_DECODE: begin
            p2_range_ok_q <= p1_ctx_q.g_bare ? pa_in_range(lookup_gpa) :
                gpa_in_range(lookup_gpa, p1_ctx_q.g_wide);
          end
          default: p2_range_ok_q <= 1'b1;
        endcase
      end
    end
  end

  alp_walk_cache #(
      .Cfg    (Cfg),
      .Kind   (WC_VS_NONLEAF),
      .Entries(Cfg.VsNonLeafEntries),
      .inv_t  (inv_t)
  ) u_vs_nonleaf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .shared_ids_i   (ctrl_i.shared_ids),
      .lookup_valid_i (vs_compare),
      .lookup_key_i   (vs_lookup_key),
      .probe_level_i  (p1_ctx_q.vs_level),
      .hit_o          (vs_hit),
      .hit_key_o      (vs_hit_key),
      .hit_data_o     (vs_hit_data),
      .evict_i        (1'b0),
      .install_valid_i(vs_install),
      .install_key_i  (vs_install_key),
      .install_data_i (vs_install_data),
      .inv_start_i    (inv_start),
      .inv_i          (inv_i)
  );

  alp_walk_cache #(
      .Cfg    (Cfg),
      .Kind   (WC_G_NONLEAF),
      .Entries(Cfg.GNonLeafEntries),
      .inv_t  (inv_t)
  ) u_g_nonleaf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .shared_ids_i   (ctrl_i.shared_ids),
      .lookup_valid_i (g_compare),
      .lookup_key_i   (g_lookup_key),
      .probe_level_i  (p1_ctx_q.g_level),
      .hit_o          (g_nonleaf_hit),
      .hit_key_o      (g_nonleaf_hit_key),
      .hit_data_o     (g_nonleaf_hit_data),
      .evict_i        (1'b0),
      .install_valid_i(g_nonleaf_install),
      .install_key_i  (g_nonleaf_install_key),
      .install_data_i (g_nonleaf_install_data),
      .inv_start_i    (inv_start),
      .inv_i          (inv_i)
  );

  alp_walk_cache #(
      .Cfg    (Cfg),
      .Kind   (WC_G_LEAF),
      .Entries(Cfg.GLeafEntries),
      .inv_t  (inv_t)
  ) u_g_leaf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .shared_ids_i   (ctrl_i.shared_ids),
      .lookup_valid_i (g_compare),
      .lookup_key_i   (g_lookup_key),
      .probe_level_i  (p1_ctx_q.g_level),
      .hit_o          (g_leaf_hit),
      .hit_key_o      (g_leaf_hit_key),
      .hit_data_o     (g_leaf_hit_data),
      .evict_i        (g_leaf_evict),
      .install_valid_i(g_leaf_install),
      .install_key_i  (g_leaf_install_key),
      .install_data_i (g_leaf_install_data),
      .inv_start_i    (inv_start),
      .inv_i          (inv_i)
  );

  // P3: cache answers selected
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p3_valid_q     <= 1'b0;
      p3_index_q     <= '0;
      p3_op_q        <= OP_DECODE;
      p3_flags_q     <= '0;
      p3_range_ok_q  <= 1'b0;
      p3_amo_match_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
      if (p2_valid_q) begin
        p3_index_q     <= p2_index_q;
        p3_op_q        <= p2_op_q;
        p3_flags_q     <= p2_flags_q;
        p3_range_ok_q  <= p2_range_ok_q;
        p3_amo_match_q <= p2_amo_match_q;
      end
    end
  end

  // P4: resolve the step
  alp_walk_step #(
      .Cfg       (Cfg),
      .walk_rsp_t(walk_rsp_t),
      .mem_req_t (mem_req_t)
  ) u_step (
      .valid_i                 (p3_valid_q && rst_ni),
      .op_i                    (p3_op_q),
      .index_i                 (p3_index_q),
      .ctx_i                   (p3_ctx_q),
      .flags_i                 (p3_flags_q),
      .range_ok_i              (p3_range_ok_q),
      .amo_match_i             (p3_amo_match_q),
      .epoch_i                 (epoch_q[p3_index_q]),
      .vs_hit_i                (vs_hit),
      .vs_key_i                (vs_hit_key),
      .vs_data_i               (vs_hit_data),
      .g_leaf_hit_i            (g_leaf_hit),
      .g_leaf_key_i            (g_leaf_hit_key),
      .g_leaf_data_i           (g_leaf_hit_data),
      .g_nonleaf_hit_i         (g_nonleaf_hit),
      .g_nonleaf_key_i         (g_nonleaf_hit_key),
      .g_nonleaf_data_i        (g_nonleaf_hit_data),
      .next_o                  (step_next),
      .mem_push_o              (step_mem_push),
      .mem_req_o               (step_mem_req),
      .result_push_o           (step_result_push),
      .result_o                (step_result),
      .vs_install_o            (step_vs_install),
      .vs_install_key_o        (vs_install_key),
      .vs_install_data_o       (vs_install_data),
      .g_nonleaf_install_o     (step_g_nonleaf_install),
      .g_nonleaf_install_key_o (g_nonleaf_install_key),
      .g_nonleaf_install_data_o(g_nonleaf_install_data),
      .g_leaf_evict_o          (step_g_leaf_evict),
      .g_leaf_install_o        (step_g_leaf_install),
      .g_leaf_install_key_o    (g_leaf_install_key),
      .g_leaf_install_data_o   (g_leaf_install_data)
  );

  // A marked walk restarts instead; no cache takes an install while an operation is applied
  assign p3_marked = marked_q[p3_index_q];
  assign mem_push = p3_valid_q && !p3_marked && step_mem_push;
  assign result_push = p3_valid_q && !p3_marked && step_result_push;
  assign install_open = p3_valid_q && !p3_marked && !inv_busy;
  assign vs_install = install_open && step_vs_install;
  assign g_nonleaf_install = install_open && step_g_nonleaf_install;
  assign g_leaf_install = install_open && step_g_leaf_install;
  assign g_leaf_evict = p3_valid_q && step_g_leaf_evict;

  // Contexts: allocation, step write-back and memory answers
  assign rsp_index = context_t'(mem_rsp_i.src);

  // Keep the phase in flops of its own beside the rest of the context. The context data is
  // reset too, because unreset data costs the bounded proof of the scheduler far more
  // solver time, although every field is written when the context is allocated.
  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      ctx_q[walker] = ctx_data_q[walker];
      ctx_q[walker].phase = phase_q[walker];
    end
  end

  // Choose each context's next value
  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      ctx_d[walker] = ctx_q[walker];
      ctx_write[walker] = 1'b1;
      if (alloc_valid && alloc_index == context_t'(walker)) begin
        ctx_d[walker] = ctx_restarted(ctx_from_request(intake_q));
      end else if (p3_valid_q && p3_index_q == context_t'(walker)) begin
        ctx_d[walker] = marked_q[walker] ? ctx_restarted(p3_ctx_q) : step_next;
      end else if (mem_rsp_valid_i && rsp_index == context_t'(walker)) begin
        // Data of a marked walk's access is dropped
        if (marked_q[walker]) begin
          ctx_d[walker] = ctx_restarted(ctx_q[walker]);
        end else begin
          ctx_d[walker].rsp_data = mem_rsp_i.data;
          ctx_d[walker].rsp_fault = mem_rsp_i.fault;
          ctx_d[walker].phase = (ctx_q[walker].phase == PH_AMO_WAIT) ? PH_AMO_CHECK : PH_DECODE;
        end
      end else begin
        ctx_write[walker] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned walker = 0; walker < Walkers; walker++) ctx_data_q[walker] <= '0;
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (ctx_write[walker]) ctx_data_q[walker] <= ctx_d[walker];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        phase_q[walker] <= PH_IDLE;
        epoch_q[walker] <= '0;
      end
      marked_q <= '0;
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        phase_q[walker] <= ctx_d[walker].phase;

        // Refresh the epoch of every walk the operation left alone
        if (inv_ack_q && !idle[walker] && !marked_q[walker]) epoch_q[walker] <= inv_epoch_q;

        // Restart a marked walk with the current epoch
        if ((alloc_valid && alloc_index == context_t'(walker)) ||
            (marked_q[walker] && ((p3_valid_q && p3_index_q == context_t'(walker)) ||
                                  (mem_rsp_valid_i && rsp_index == context_t'(walker))))) begin
          epoch_q[walker]  <= fresh_epoch;
          marked_q[walker] <= 1'b0;
        end

        // Mark the walks an operation may touch
        if (inv_start && !idle[walker] && walk_overlaps(inv_i, ctx_q[walker])) begin
          marked_q[walker] <= 1'b1;
        end
      end
    end
  end

  // Output queues
  alp_walk_queue #(
      .Cfg   (Cfg),
      .data_t(mem_req_t),
      .Depth (MemQueueDepth)
  ) u_mem_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (mem_push),
      .push_data_i(step_mem_req),
      .valid_o    (mem_req_valid_o),
      .data_o     (mem_req_o),
      .pop_i      (mem_req_valid_o && mem_req_ready_i),
      .count_o    (mem_count)
  );

  alp_walk_queue #(
      .Cfg   (Cfg),
      .data_t(walk_rsp_t),
      .Depth (ResultQueueDepth)
  ) u_result_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .push_i     (result_push),
      .push_data_i(step_result),
      .valid_o    (result_valid_o),
      .data_o     (result_o),
      .pop_i      (result_valid_o && result_ready_i),
      .count_o    (result_count)
  );

  // Busy contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_o <= '0;
    end else begin
      busy_o <= BusyCountWidth'(Walkers - $countones(idle));
    end
  end

  // Restarts by invalidations since allocation, counted up to the starving mark
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned walker = 0; walker < Walkers; walker++) restarts_q[walker] <= '0;
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (alloc_valid && alloc_index == context_t'(walker)) begin
          restarts_q[walker] <= '0;
        end else if (marked_q[walker] && restarts_q[walker] != restart_count_t'(StarvingRestarts) &&
                     ((p3_valid_q && p3_index_q == context_t'(walker)) ||
                      (mem_rsp_valid_i && rsp_index == context_t'(walker)))) begin
          restarts_q[walker] <= restarts_q[walker] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    starving = 1'b0;
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      if (!idle[walker] && restarts_q[walker] == restart_count_t'(StarvingRestarts)) begin
        starving = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) walk_starving_o <= 1'b0;
    else walk_starving_o <= starving;
  end

  // Fields the walker has no use for
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.tag_enable, ctrl_i.tag_base, ctrl_i.tag_regions, inv_i.global_op,
                           inv_i.core, inv_i.hpa_first, inv_i.hpa_last, mem_rsp_i.src};

`ifndef SYNTHESIS
  logic        [Walkers-1:0] outstanding_q;
  int unsigned               steps_q       [Walkers];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      for (int unsigned walker = 0; walker < Walkers; walker++) steps_q[walker] <= 0;
    end else begin
      if (mem_push) outstanding_q[p3_index_q] <= 1'b1;
      if (mem_rsp_valid_i) outstanding_q[rsp_index] <= 1'b0;
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if ((alloc_valid && alloc_index == context_t'(walker)) ||
            (mem_rsp_valid_i && rsp_index == context_t'(walker)) ||
            (p3_valid_q && p3_marked && p3_index_q == context_t'(walker))) begin
          steps_q[walker] <= 0;
        end else if (step_grant && step_index == context_t'(walker)) begin
          steps_q[walker] <= steps_q[walker] + 1;
        end
      end
    end
  end

  // Contexts
  logic [Walkers-1:0] staged;

  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      staged[walker] = (p1_valid_q && p1_index_q == context_t'(walker)) ||
          (p2_valid_q && p2_index_q == context_t'(walker)) ||
          (p3_valid_q && p3_index_q == context_t'(walker));
    end
  end

  alp_walk_sched_in_pipe_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_pipe_q == staged);

  alp_walk_sched_alloc_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid |-> idle[alloc_index]);

  alp_walk_sched_push_single_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_push |-> !outstanding_q[p3_index_q]);

  alp_walk_sched_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rsp_valid_i |-> int'(mem_rsp_i.src) < int'(Walkers) && outstanding_q[rsp_index] &&
      (ctx_q[rsp_index].phase == PH_WAIT || ctx_q[rsp_index].phase == PH_AMO_WAIT));

  alp_walk_sched_waiting_has_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p3_valid_q && step_next.phase inside {PH_WAIT, PH_AMO_WAIT} && !p3_marked |-> mem_push);

  alp_walk_sched_writers_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      p3_valid_q && mem_rsp_valid_i |-> p3_index_q != rsp_index);

  alp_walk_sched_step_in_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p3_valid_q |-> phase_steps(
      ctx_q[p3_index_q].phase
  ));

  alp_walk_sched_overdue_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (overdue & ~step_ready) == '0);

  alp_walk_sched_overdue_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      overdue != '0 && step_grant |-> (grant & overdue) != '0);

  alp_walk_sched_step_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      step_grant |-> steps_q[step_index] < MaxStepsPerAccess);

  // Handshakes
  alp_walk_sched_result_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && !result_ready_i |=> result_valid_o && $stable(
      result_o
  ));

  alp_walk_sched_mem_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid_o && !mem_req_ready_i |=> mem_req_valid_o && $stable(
      mem_req_o
  ));

  // A held request is compared with a registered copy rather than through $stable, which
  // one simulator samples differently on an element of an unpacked port array
  for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_walk_checks
    logic      held_q;
    walk_req_t held_request_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) held_q <= 1'b0;
      else held_q <= walk_valid_i[slice] && !walk_ready_o[slice];
    end

    always_ff @(posedge clk_i) begin
      held_request_q <= walk_i[slice];
    end

    alp_walk_sched_request_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held_q |-> walk_valid_i[slice] && walk_i[slice] == held_request_q);

    alp_walk_sched_request_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(walk_valid_i[slice]));
  end

  // Invalidation channel
  alp_walk_sched_ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ack_o |=> !inv_ack_o);

  alp_walk_sched_ack_in_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ack_o |-> inv_valid_i);

  alp_walk_sched_pipeline_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inv_ack_o |-> !p1_valid_q && !p2_valid_q && !p3_valid_q);
`endif

endmodule
