// L2 slice proof harness
module alp_l2_slice_fv
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter int unsigned Sets = 4,
    parameter int unsigned MissEntries = 2,
    parameter int unsigned SuperEntries = 2,
    parameter int unsigned WalkLatency = 2,
    parameter int unsigned WalkRefusal = 0,
    parameter int unsigned FillStall = 0,
    parameter int unsigned FillBound = 64,
    parameter bit LinkAny = 1'b0,
    parameter bit DirtyFree = 1'b0,
    parameter bit RightsFree = 1'b0,
    parameter bit InvOn = 1'b0,
    localparam int unsigned NumCores = 2,
    localparam int unsigned PageBits = 2,
    localparam int unsigned Walks = 1 << SliceMissIdWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Misses, built from a few free bits each
    input logic                       req_load_i  [NumCores],
    input l1_miss_id_t                req_miss_i  [NumCores],
    input logic        [PageBits-1:0] req_page_i  [NumCores],
    input access_e                    req_access_i[NumCores],
    input logic                       req_walk_i  [NumCores],
    input logic                       req_virt_i  [NumCores],
    input logic                       req_asid_i  [NumCores],
    input priv_e                      req_priv_i  [NumCores],
    input logic                       req_sum_i   [NumCores],
    input logic                       req_vs_sum_i[NumCores],
    input logic                       watch_core_i,
    input l1_miss_id_t                watch_miss_i,
    input logic                       pair_core_i,
    input l1_miss_id_t                pair_miss_i,
    input logic                       shared_ids_i,

    // Walk results
    input logic                 walk_ready_i,
    input logic                 result_load_i,
    input slice_miss_id_t       result_miss_i,
    input page_size_e           result_size_i,
    input logic           [7:0] result_perms_i,
    input logic           [1:0] result_ppn_i,
    input fault_e               result_fault_i,
    input logic           [1:0] result_dirty_i,
    input fault_e               result_store_fault_i,
    input logic                 result_ahead_i,
    input logic                 result_newer_i,

    // Fill links, stalled only when FillStall is set
    input logic fill_ready_i[NumCores],

    // Invalidations, when turned on
    input logic                         inv_load_i,
    input logic                         inv_leave_i,
    input alp_pkg::inv_op_e             inv_op_i,
    input logic                         inv_addr_i,
    input logic                         inv_asid_valid_i,
    input logic                         inv_vmid_valid_i,
    input logic          [PageBits-1:0] inv_page_i,
    input logic                         inv_asid_i,
    input logic                         inv_vmid_i,
    input logic          [         1:0] inv_first_i,
    input logic          [         1:0] inv_last_i,
    input logic                         inv_full_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, NumCores);
    cfg.L2Sets = Sets;
    cfg.SliceMissEntries = MissEntries;
    cfg.SuperEntries = SuperEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam int unsigned WaitWidth = $clog2(WalkLatency + 1);

  // Build a miss of the core's own link
  function automatic miss_req_t miss_of(int unsigned core, l1_miss_id_t miss,
                                        logic [PageBits-1:0] page, access_e access,
                                        logic walk_required, logic virt, logic asid);
    miss_req_t request;
    request = '0;
    request.core = core_id_t'(core);
    request.miss_id = miss;
    request.vpn = vpn_t'(page);
    request.access = access;
    request.walk_required = walk_required;
    request.ctx.priv = PRIV_S;
    request.ctx.virt = virt;
    request.ctx.satp_mode = AtpSv39;
    request.ctx.vsatp_mode = AtpSv39;
    request.ctx.hgatp_mode = AtpSv39;
    request.ctx.satp_asid = asid_t'(asid);
    request.ctx.vsatp_asid = asid_t'(asid);
    return request;
  endfunction

  // Request-link receive buffers, one miss each
  logic                         req_valid_q[NumCores];
  miss_req_t                    req_q      [NumCores];
  logic                         req_pop    [NumCores];
  l1_miss_mask_t [NumCores-1:0] owed_q;
  logic                         req_new    [NumCores];

  for (genvar core = 0; core < NumCores; core++) begin : gen_link
    logic free;
    miss_req_t built;

    assign free = !req_valid_q[core] || req_pop[core];
    assign req_new[core] = free && req_load_i[core];

    // Take privilege and SUM free when asked, else keep those of miss_of
    always_comb begin
      built = miss_of(
          core,
          req_miss_i[core],
          req_page_i[core],
          req_access_i[core],
          req_walk_i[core],
          req_virt_i[core],
          req_asid_i[core]
      );
      if (RightsFree) begin
        built.ctx.priv = req_priv_i[core];
        built.ctx.sum = req_sum_i[core];
        built.ctx.vs_sum = req_vs_sum_i[core];
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        req_valid_q[core] <= 1'b0;
      end else if (free) begin
        req_valid_q[core] <= req_load_i[core];
      end
      if (req_new[core]) req_q[core] <= built;
    end

    // The L1 sends a miss entry again only after its fill
    logic resend_ok;

    assign resend_ok = !req_new[core] || (!owed_q[core][req_miss_i[core]] &&
        !(req_valid_q[core] && req_q[core].miss_id == req_miss_i[core]));

    assume_miss_owed_once :
    assume property (@(posedge clk_i) resend_ok);
  end

  // Invalidation channel: one operation at a time, numbered one past the counter, held
  // through the acknowledgment, and the counter moves when it leaves
  logic   inv_valid_q;
  inv_t   inv_q;
  logic   inv_acked_q;
  epoch_t epoch_q;
  logic   inv_ack;
  logic   inv_leave;
  logic   inv_load;

  assign inv_load  = InvOn && !inv_valid_q && inv_load_i;
  assign inv_leave = inv_valid_q && inv_acked_q && inv_leave_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inv_valid_q <= 1'b0;
      inv_acked_q <= 1'b0;
      epoch_q <= '0;
    end else begin
      if (inv_ack) inv_acked_q <= 1'b1;
      if (inv_leave) begin
        inv_valid_q <= 1'b0;
        inv_acked_q <= 1'b0;
        epoch_q <= inv_q.epoch;
      end else if (inv_load) begin
        inv_valid_q <= 1'b1;
      end
    end
    if (inv_load) begin
      inv_q <= '0;
      inv_q.epoch <= epoch_q + 1'b1;
      inv_q.op <= inv_op_i;
      inv_q.addr_valid <= inv_addr_i;
      inv_q.vpn <= vpn_t'(inv_page_i);
      inv_q.asid_valid <= inv_asid_valid_i;
      inv_q.asid <= asid_t'(inv_asid_i);
      inv_q.vmid_valid <= inv_vmid_valid_i;
      inv_q.vmid <= vmid_t'(inv_vmid_i);
      inv_q.hpa_first <= inv_full_i ? '0 : ppn_t'(inv_first_i);
      inv_q.hpa_last <= inv_full_i ? '1 : ppn_t'(inv_last_i);
    end
  end

  // Unit under proof
  logic      fill_valid     [NumCores];
  l1_fill_t  fill           [NumCores];
  logic      fill_ready     [NumCores];
  logic      walk_valid;
  walk_req_t walk;
  logic      result_valid_q;
  walk_rsp_t result_q;
  logic      result_ready;
  logic      hit;
  logic      miss;

  // Cross-core merges need shared IDs, held from reset
  ctrl_t     ctrl;

  always_comb begin
    ctrl = '0;
    ctrl.shared_ids = shared_ids_i;
  end

  // Fill links take an offered fill within FillStall cycles
  localparam int unsigned StallWidth = $clog2(FillStall + 2);

  logic [StallWidth-1:0] fill_stall[NumCores];

  for (genvar core = 0; core < NumCores; core++) begin : gen_fill_ready
    if (FillStall == 0) begin : gen_ready
      assign fill_ready[core] = 1'b1;
      assign fill_stall[core] = '0;
    end else begin : gen_stall
      logic [StallWidth-1:0] stall_q;

      always_ff @(posedge clk_i) begin
        if (!rst_ni || !fill_valid[core] || fill_ready[core]) stall_q <= '0;
        else stall_q <= stall_q + 1'b1;
      end

      assign fill_ready[core] = fill_ready_i[core];
      assign fill_stall[core] = stall_q;

      assume_fill_taken :
      assume property (@(posedge clk_i)
          !fill_valid[core] || 32'(stall_q) < FillStall || fill_ready_i[core]);

      // Count only while a fill waits
      helper_fill_stall :
      assert property (@(posedge clk_i)
          !rst_ni || (32'(stall_q) <= FillStall && (stall_q == '0 || fill_valid[core])));
    end
  end

  alp_l2_slice #(
      .Cfg    (FvCfg),
      .SliceId('0)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ctrl_i       (ctrl),
      .req_valid_i  (req_valid_q),
      .req_i        (req_q),
      .req_pop_o    (req_pop),
      .fill_valid_o (fill_valid),
      .fill_o       (fill),
      .fill_ready_i (fill_ready),
      .walk_valid_o (walk_valid),
      .walk_o       (walk),
      .walk_ready_i (walk_ready_i),
      .wfill_valid_i(result_valid_q),
      .wfill_i      (result_q),
      .wfill_ready_o(result_ready),
      .inv_valid_i  (inv_valid_q),
      .inv_i        (inv_q),
      .inv_ack_o    (inv_ack),
      .epoch_i      (epoch_q),
      .hit_o        (hit),
      .miss_o       (miss)
  );

  alp_l2_slice_props #(
      .Cfg      (FvCfg),
      .FillBound(FillBound)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (req_valid_q),
      .req_i        (req_q),
      .req_pop_i    (req_pop),
      .fill_valid_i (fill_valid),
      .fill_i       (fill),
      .fill_ready_i (fill_ready),
      .result_take_i(result_valid_q && result_ready),
      .result_i     (result_q),
      .shared_ids_i (shared_ids_i),
      .s4_req_i     (dut.s4_req_q),
      .join_i       (dut.u_miss.merge || dut.u_miss.alloc),
      .join_index_i (dut.u_miss.merge ? dut.u_miss.merge_index : dut.u_miss.free_index),
      .alloc_i      (dut.u_miss.alloc),
      .alloc_index_i(dut.u_miss.free_index),
      .free_i       (dut.free),
      .free_index_i (dut.free_index),
      .entry_valid_i(dut.u_miss.valid_q),
      .s4_retry_i   (dut.s4_retry_q),
      .park_valid_i (dut.park_valid),
      .park_pop_i   (dut.park_pop),
      .park_count_i (dut.park_count),
      .park_i       (dut.u_miss.park),
      .park_req_i   (dut.park_req),
      .retries_i    (dut.retries_in_flight),
      .inv_valid_i  (inv_valid_q),
      .load_s4_i     (dut.u_miss.load_s4),
      .load_pending_i(dut.u_miss.load_pending),
      .pending_index_i(dut.u_miss.pending_index),
      .rewalk_i      (dut.rewalk),
      .rewalk_index_i(dut.rewalk_index),
      .watch_core_i (watch_core_i),
      .watch_miss_i (watch_miss_i),
      .pair_core_i  (pair_core_i),
      .pair_miss_i  (pair_miss_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // The watched misses hold still and differ
  logic        watch_core_q;
  l1_miss_id_t watch_miss_q;
  logic        pair_core_q;
  l1_miss_id_t pair_miss_q;
  logic        shared_ids_q;

  always_ff @(posedge clk_i) begin
    watch_core_q <= watch_core_i;
    watch_miss_q <= watch_miss_i;
    pair_core_q  <= pair_core_i;
    pair_miss_q  <= pair_miss_i;
    shared_ids_q <= shared_ids_i;
  end

  assume_watch_stable :
  assume property (@(posedge clk_i)
      !started_q || (watch_core_i == watch_core_q && watch_miss_i == watch_miss_q &&
                     pair_core_i == pair_core_q && pair_miss_i == pair_miss_q &&
                     shared_ids_i == shared_ids_q));
  assume_pair_distinct :
  assume property (@(posedge clk_i) watch_core_i != pair_core_i || watch_miss_i != pair_miss_i);

  // Track the misses each core is owed a fill for
  always_ff @(posedge clk_i) begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (!rst_ni) begin
        owed_q[core] <= '0;
      end else begin
        owed_q[core] <= (owed_q[core] &
                         ~(fill_valid[core] && fill_ready[core] ? fill[core].waiters : '0)) |
            ((req_valid_q[core] && req_pop[core]) ? l1_miss_mask_t'(1) << req_q[core].miss_id : '0);
      end
    end
  end

  // Walk side: one result per walk, within the latency, for the page it walked
  logic      [    Walks-1:0] walk_owed_q;
  walk_req_t                 walk_held_q [Walks];
  logic      [WaitWidth-1:0] walk_age_q  [Walks];
  logic      [    Walks-1:0] walk_late;
  logic                      result_free;
  logic                      result_new;

  assign result_free = !result_valid_q || result_ready;
  assign result_new  = result_free && result_load_i;

  // Privilege, SUM and MXR of every miss, as built by the link
  localparam xlate_ctx_t fixed_ctx = miss_of(0, '0, '0, ACC_LOAD, 1'b0, 1'b0, 1'b0).ctx;

  // Set D in both stages unless D is left free, so that no store misses again
  logic   [1:0] result_dirty;
  fault_e       result_store_fault;
  fill_t        result_fill;
  logic         result_store;
  xlate_ctx_t   result_ctx;

  assign result_ctx = walk_held_q[result_miss_i].ctx;
  assign result_store = alp_l2_pkg::access_writes(walk_held_q[result_miss_i].access);

  assign result_dirty = DirtyFree ? result_dirty_i : 2'b11;
  assign result_store_fault = DirtyFree ? result_store_fault_i : FAULT_NONE;

  always_comb begin
    result_fill = '0;
    result_fill.entry.regime = alp_regime(result_ctx);
    result_fill.entry.vs_perm = {result_perms_i[7:4], result_dirty[1]};
    result_fill.entry.g_perm = {result_perms_i[3:1], result_dirty[0]};
    result_fill.fault.kind = result_fault_i;
    result_fill.store_fault.kind = result_store_fault;
  end

  always_comb begin
    for (int unsigned index = 0; index < Walks; index++) begin
      walk_late[index] = walk_owed_q[index] && walk_age_q[index] >= WalkLatency;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_owed_q <= '0;
      result_valid_q <= 1'b0;
      for (int unsigned index = 0; index < Walks; index++) walk_age_q[index] <= '0;
    end else begin
      for (int unsigned index = 0; index < Walks; index++) begin
        if (walk_owed_q[index] && walk_age_q[index] != WalkLatency) begin
          walk_age_q[index] <= walk_age_q[index] + 1'b1;
        end
      end
      if (result_new) walk_owed_q[result_miss_i] <= 1'b0;
      if (walk_valid && walk_ready_i) begin
        walk_owed_q[walk.miss_id] <= 1'b1;
        walk_age_q[walk.miss_id]  <= '0;
      end
      if (result_free) result_valid_q <= result_load_i;
    end
    if (walk_valid && walk_ready_i) walk_held_q[walk.miss_id] <= walk;
    if (result_new) begin
      result_q <= '0;
      result_q.slice <= '0;
      result_q.miss_id <= result_miss_i;
      result_q.core <= walk_held_q[result_miss_i].core;
      result_q.vpn <= walk_held_q[result_miss_i].vpn;
      result_q.fill.entry.regime <= alp_regime(walk_held_q[result_miss_i].ctx);
      result_q.fill.entry.asid <= alp_asid(walk_held_q[result_miss_i].ctx);
      result_q.fill.entry.vmid <= walk_held_q[result_miss_i].ctx.virt ?
          walk_held_q[result_miss_i].ctx.hgatp_vmid : '0;
      result_q.fill.entry.core <= walk_held_q[result_miss_i].core;
      result_q.fill.entry.vpn <= entry_vpn_t'(walk_held_q[result_miss_i].vpn);
      result_q.fill.entry.size <= result_size_i;
      result_q.fill.entry.leaf_size <= result_size_i;
      // A Bare page maps to itself
      result_q.fill.entry.ppn <= alp_regime(
          walk_held_q[result_miss_i].ctx
      ) == REGIME_BARE ? ppn_t'(walk_held_q[result_miss_i].vpn) : ppn_t'(result_ppn_i);
      result_q.fill.entry.vs_perm <= {result_perms_i[7:4], result_dirty[1]};
      result_q.fill.entry.g_perm <= {result_perms_i[3:1], result_dirty[0]};
      result_q.fill.fault.kind <= result_fault_i;
      result_q.fill.store_fault.kind <= result_store_fault;
      result_q.fill.gpa_vpn <= walk_held_q[result_miss_i].vpn;
      // The walker returns the epoch of the walk, the counter after a fence it passed, or
      // the operation in progress once it has applied it
      if (InvOn) begin
        result_q.fill.epoch <= (result_ahead_i && inv_valid_q) ? inv_q.epoch :
            (result_newer_i ? epoch_q : walk_held_q[result_miss_i].epoch);
      end
    end
  end

  // Refuse a walk request in a cycle only after at most WalkRefusal refused cycles, counted
  // as the walk scheduler's refusal bound counts them. Zero takes every request within two
  // cycles.
  localparam int unsigned RefusedWidth = $clog2(WalkRefusal + 2);

  logic [RefusedWidth-1:0] refused_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !walk_valid || walk_ready_i) refused_q <= '0;
    else refused_q <= refused_q + 1'b1;
  end

  assume_walk_ready :
  assume property (@(posedge clk_i) walk_ready_i || 32'(refused_q) <= WalkRefusal);

  // Count only while a request waits
  helper_walk_refused :
  assert property (@(posedge clk_i)
      !rst_ni || (32'(refused_q) <= WalkRefusal + 1 && (refused_q == '0 || walk_valid)));

  assume_result_owed :
  assume property (@(posedge clk_i)
      !result_new || (walk_owed_q[result_miss_i] && result_size_i <= SIZE_1G));
  // A store walk that the leaf allows sets D in every stage it uses, or faults
  assume_result_dirty :
  assume property (@(posedge clk_i)
      !result_new || !result_store ||
      u_props.store_ready(result_fill, RightsFree ? result_ctx : fixed_ctx));
  assume_result_late :
  assume property (@(posedge clk_i)
      !result_free || walk_late == '0 || (result_load_i && walk_late[result_miss_i]));

  // Helper invariants for induction

  localparam int unsigned ParkSlots = alp_l2_pkg::ParkEntries;
  localparam int unsigned QueueDepth = alp_l2_pkg::FillQueueDepth;
  localparam logic [2:0] HoldIdle = 3'd0;
  localparam logic [2:0] HoldCheck = 3'd1;
  localparam logic [2:0] HoldRead = 3'd2;
  localparam logic [2:0] HoldFlight = 3'd3;
  localparam logic [2:0] HoldClose = 3'd4;
  localparam logic [2:0] HoldSend = 3'd5;

  logic [2:0] hold_state;
  slice_miss_id_t hold_index;
  logic hold_busy;

  assign hold_state = 3'(dut.u_fill.state_q);
  assign hold_index = dut.u_fill.rsp_q.miss_id;
  assign hold_busy  = hold_state != HoldIdle;

  // Lookups of each core in S2 and S3
  logic s2_lookup;
  logic s3_lookup;

  assign s2_lookup = dut.s2_valid_q && dut.s2_op_q == alp_l2_pkg::OP_LOOKUP;
  assign s3_lookup = dut.s3_valid_q && dut.s3_op_q == alp_l2_pkg::OP_LOOKUP;

  // Fill queues hold at most their depth, counting the lookups that reserved a place
  for (genvar core = 0; core < NumCores; core++) begin : gen_queue_helpers
    int unsigned used;

    assign used = 32'(dut.gen_queue[core].u_queue.count_q) +
        32'(s2_lookup && dut.s2_req_q.core == core_id_t'(core)) +
        32'(s3_lookup && dut.s3_req_q.core == core_id_t'(core));

    helper_queue_space :
    assert property (@(posedge clk_i) !rst_ni || used <= QueueDepth);
  end

  // Misses carry the index of their own link
  logic [ParkSlots-1:0] park_core_ok;

  always_comb begin
    for (int unsigned slot = 0; slot < ParkSlots; slot++) begin
      logic [2:0] offset;
      offset = 3'(slot) - dut.u_miss.park_head_q;
      park_core_ok[slot] = 32'(offset) >= 32'(dut.u_miss.park_count_q) ||
          32'(dut.u_miss.park_q[slot].core) < NumCores;
    end
  end

  helper_core_index :
  assert property (@(posedge clk_i)
      !rst_ni || ((!req_valid_q[0] || req_q[0].core == 0) &&
                  (!req_valid_q[1] || req_q[1].core == 1) &&
                  (!s2_lookup || 32'(dut.s2_req_q.core) < NumCores) &&
                  (!s3_lookup || 32'(dut.s3_req_q.core) < NumCores) &&
                  (!dut.s4_valid_q || 32'(dut.s4_req_q.core) < NumCores) && park_core_ok == '1));

  // Lookup keys follow their requests
  helper_stage_keys :
  assert property (@(posedge clk_i) !rst_ni || ((!s2_lookup || dut.s2_key_q == alp_l2_pkg::key_of(
      dut.s2_req_q.core, dut.s2_req_q.vpn, dut.s2_req_q.ctx
  )) && (!s3_lookup || dut.s3_key_q == alp_l2_pkg::key_of(
      dut.s3_req_q.core, dut.s3_req_q.vpn, dut.s3_req_q.ctx
  )) && (!dut.s4_valid_q || dut.s4_key_q == alp_l2_pkg::key_of(
      dut.s4_req_q.core, dut.s4_req_q.vpn, dut.s4_req_q.ctx
  ))));

  // Parked misses between head and tail
  helper_park_count :
  assert property (@(posedge clk_i)
      !rst_ni || (dut.may_park <= ParkSlots &&
                  dut.u_miss.park_tail_q == 3'(dut.u_miss.park_head_q + dut.u_miss.park_count_q)));

  // Invalidation side idle, with no stale fill
  logic inv_quiet;

  always_comb begin
    inv_quiet = !dut.u_inv.busy_q && !dut.u_inv.reads_left_q && !dut.u_fill.stale_q &&
        dut.u_fill.rsp_q.fill.epoch == '0 && result_q.fill.epoch == '0;
    for (int unsigned slot = 0; slot <= Cfg.InvHistory; slot++) begin
      if (dut.u_inv.hist_valid_q[slot]) inv_quiet = 1'b0;
    end
  end

  if (!InvOn) begin : gen_inv_off
    helper_inv_quiet :
    assert property (@(posedge clk_i) !rst_ni || inv_quiet);
  end else begin : gen_inv_on
    logic inv_s2;
    logic inv_s3;

    assign inv_s2 = dut.s2_valid_q && dut.s2_op_q == alp_l2_pkg::OP_INV;
    assign inv_s3 = dut.s3_valid_q && dut.s3_op_q == alp_l2_pkg::OP_INV;

    // Channel, invalidation control and history agree
    helper_inv_channel :
    assert property (@(posedge clk_i)
        !rst_ni || ((!inv_valid_q || inv_q.epoch == epoch_q + 1'b1) &&
                    (inv_valid_q ? (dut.u_inv.acked_q == inv_acked_q &&
                                    !(dut.u_inv.busy_q && inv_acked_q)) :
                     (!inv_acked_q && !dut.u_inv.busy_q)) &&
                    (dut.u_inv.busy_q || (!inv_s2 && !inv_s3 && !dut.u_inv.reads_left_q)) &&
                    (!inv_acked_q || !inv_valid_q ||
                     (dut.u_inv.hist_valid_q[0] && dut.u_inv.hist_q[0] == inv_q))));
  end

  // Every valid miss entry is in one step of its walk, and a free entry in none
  alp_l2_pkg::lookup_key_t [MissEntries-1:0] entry_keys;

  for (genvar entry = 0; entry < MissEntries; entry++) begin : gen_entry_helpers
    logic valid;
    logic open;
    logic [4:0] steps;
    logic held;

    assign valid = dut.u_miss.valid_q[entry];
    assign open = dut.u_miss.open_q[entry];
    assign held = hold_busy && hold_index == slice_miss_id_t'(entry);
    assign steps = {
      dut.u_miss.pending_q[entry],
      dut.u_miss.walk_valid_q && dut.u_miss.walk_index_q == slice_miss_id_t'(entry),
      walk_owed_q[entry],
      result_valid_q && result_q.miss_id == slice_miss_id_t'(entry),
      held
    };

    // Walk and result keep the page of the entry
    miss_req_t request;
    walk_req_t walked;

    assign request = dut.u_miss.req_q[entry];
    assign walked = walk_held_q[entry];
    assign entry_keys[entry] = alp_l2_pkg::key_of(request.core, request.vpn, request.ctx);

    helper_entry_walk :
    assert property (@(posedge clk_i)
        !rst_ni || !valid || !walk_owed_q[entry] ||
        (walked.core == request.core && walked.vpn == request.vpn && walked.ctx == request.ctx));
    helper_entry_result :
    assert property (@(posedge clk_i)
        !rst_ni || !valid || !(result_valid_q && result_q.miss_id == slice_miss_id_t'(entry)) ||
        u_props.own_page(
        result_q.fill, entry_keys[entry], shared_ids_i
    ));
    helper_entry_held :
    assert property (@(posedge clk_i) !rst_ni || !valid || !held || u_props.own_page(
        dut.u_fill.rsp_q.fill, entry_keys[entry], shared_ids_i
    ));

    helper_entry_step :
    assert property (@(posedge clk_i) !rst_ni || (valid ? $countones(steps) == 1 : steps == '0));
    helper_entry_open :
    assert property (@(posedge clk_i)
        !rst_ni || !valid || open == !(held && hold_state >= HoldClose));
    // A result dropped by the receipt check stays recorded until the next one
    helper_entry_record :
    assert property (@(posedge clk_i)
        !rst_ni || !valid || ((u_props.record_valid_q[entry] == held ||
                               (InvOn && !held && u_props.record_valid_q[entry])) &&
                              (!held || u_props.record_q[entry] ==
                               u_props.translation_of(
        dut.u_fill.rsp_q.fill
    ))));
  end

  // A recorded result that was dropped still covers the page of its entry
  if (InvOn) begin : gen_record_page
    for (genvar entry = 0; entry < MissEntries; entry++) begin : gen_entry
      helper_entry_record_page :
      assert property (@(posedge clk_i)
          !rst_ni || !dut.u_miss.valid_q[entry] || !u_props.record_valid_q[entry] ||
          u_props.own_page(
          u_props.record_q[entry], entry_keys[entry], shared_ids_i
      ));
    end
  end

  for (genvar index = MissEntries; index < Walks; index++) begin : gen_no_entry
    helper_entry_none :
    assert property (@(posedge clk_i) !rst_ni || !walk_owed_q[index]);
  end

  helper_hold_index :
  assert property (@(posedge clk_i)
      !rst_ni || hold_state <= HoldSend && (!hold_busy || 32'(hold_index) < MissEntries) &&
      (hold_state inside {HoldIdle, HoldSend} || dut.u_fill.sent_q == '0));
  helper_walk_index :
  assert property (@(posedge clk_i)
      !rst_ni || !dut.u_miss.walk_valid_q || 32'(dut.u_miss.walk_index_q) < MissEntries);
  helper_result_index :
  assert property (@(posedge clk_i)
      !rst_ni || !result_valid_q || 32'(result_q.miss_id) < MissEntries);

  // Each watched miss is in one place while it is owed a fill, and in none otherwise
  localparam int unsigned Watched = 2;

  logic        watched_core[Watched];
  l1_miss_id_t watched_miss[Watched];

  assign watched_core[0] = watch_core_i;
  assign watched_miss[0] = watch_miss_i;
  assign watched_core[1] = pair_core_i;
  assign watched_miss[1] = pair_miss_i;

  for (genvar watch = 0; watch < Watched; watch++) begin : gen_watch_helpers
    logic core;
    l1_miss_id_t miss;
    logic pending;
    logic joined;
    slice_miss_id_t joined_index;
    logic at_s2;
    logic at_s3;
    logic at_s4;
    logic [ParkSlots-1:0] at_park;
    logic [MissEntries-1:0] at_entry;
    logic [MissEntries-1:0] sent_from;
    logic at_head;
    logic [QueueDepth-2:0] at_tail;
    int unsigned places;
    logic in_link;
    l1_fill_t head;
    logic [1:0] count;

    assign core = watched_core[watch];
    assign miss = watched_miss[watch];
    assign pending = u_props.watch_pending_q[watch];
    assign joined = u_props.joined_q[watch];
    assign joined_index = u_props.joined_index_q[watch];

    function automatic logic is_watched(miss_req_t request, logic watched_core,
                                        l1_miss_id_t watched_miss);
      return request.core == core_id_t'(watched_core) && request.miss_id == watched_miss;
    endfunction

    assign at_s2 = s2_lookup && is_watched(dut.s2_req_q, core, miss);
    assign at_s3 = s3_lookup && is_watched(dut.s3_req_q, core, miss);
    assign at_s4 = dut.s4_valid_q && is_watched(dut.s4_req_q, core, miss);

    always_comb begin
      for (int unsigned slot = 0; slot < ParkSlots; slot++) begin
        logic [2:0] offset;
        offset = 3'(slot) - dut.u_miss.park_head_q;
        at_park[slot] = 32'(offset) < 32'(dut.u_miss.park_count_q) &&
            is_watched(dut.u_miss.park_q[slot], core, miss);
      end
      for (int unsigned entry = 0; entry < MissEntries; entry++) begin
        sent_from[entry] = hold_state == HoldSend && hold_index == slice_miss_id_t'(entry) &&
            dut.u_fill.sent_q[core];
        at_entry[entry] = dut.u_miss.valid_q[entry] && dut.u_miss.waiters_q[entry][core][miss] &&
            !sent_from[entry];
      end
      if (core) begin
        count = dut.gen_queue[1].u_queue.count_q;
        head  = dut.gen_queue[1].u_queue.head_q;
        for (int unsigned slot = 0; slot < QueueDepth - 1; slot++) begin
          at_tail[slot] = 32'(count) >= slot + 2 &&
              dut.gen_queue[1].u_queue.tail_q[slot].waiters[miss];
        end
      end else begin
        count = dut.gen_queue[0].u_queue.count_q;
        head  = dut.gen_queue[0].u_queue.head_q;
        for (int unsigned slot = 0; slot < QueueDepth - 1; slot++) begin
          at_tail[slot] = 32'(count) >= slot + 2 &&
              dut.gen_queue[0].u_queue.tail_q[slot].waiters[miss];
        end
      end
      at_head = count != '0 && head.waiters[miss];
      places = 32'(at_s2) + 32'(at_s3) + 32'(at_s4) + 32'($countones(at_park)) +
          32'($countones(at_entry)) + 32'(at_head) + 32'($countones(at_tail));
      in_link = req_valid_q[core] && req_q[core].miss_id == miss;
    end

    helper_watch_place :
    assert property (@(posedge clk_i) !rst_ni || places == 32'(pending));
    helper_watch_owed :
    assert property (@(posedge clk_i)
        !rst_ni || (owed_q[core][miss] == pending && !(in_link && pending) &&
                    !(pending && u_props.received_valid_q[watch]) && (pending || !joined)));

    // A joined miss waits in its entry, or at the head of its queue with the walk result
    helper_watch_joined :
    assert property (@(posedge clk_i)
        !rst_ni || !joined ||
        (32'(joined_index) < MissEntries && (at_entry[joined_index] ||
         (at_head && u_props.expect_valid_q[watch] &&
          u_props.translation_of(
        head.fill
    ) == u_props.expect_q[watch]))));
    helper_watch_page :
    assert property (@(posedge clk_i)
        !rst_ni || !joined || !at_entry[joined_index] ||
        alp_l2_pkg::same_key(
        u_props.joined_key_q[watch], entry_keys[joined_index], shared_ids_i
    ));
    helper_watch_expect_page :
    assert property (@(posedge clk_i)
        !rst_ni || !joined || !u_props.expect_valid_q[watch] ||
        u_props.own_page(
        u_props.expect_q[watch], u_props.joined_key_q[watch], shared_ids_i
    ));
    helper_watch_not_joined :
    assert property (@(posedge clk_i) !rst_ni || joined || at_entry == '0);
    helper_watch_expect :
    assert property (@(posedge clk_i)
        !rst_ni || !joined || !at_entry[joined_index] ||
        (u_props.sealed_q[watch] == 1'b0 &&
         u_props.expect_valid_q[watch] == u_props.record_valid_q[joined_index] &&
         (!u_props.expect_valid_q[watch] ||
          u_props.expect_q[watch] == u_props.record_q[joined_index])));
    helper_watch_sent :
    assert property (@(posedge clk_i)
        !rst_ni || !joined || u_props.sealed_q[watch] || at_entry[joined_index] ||
        (sent_from[joined_index] && dut.u_miss.valid_q[joined_index]) ||
        !dut.u_miss.valid_q[joined_index]);
  end

  // Watched misses merged together wait for one result
  logic both_joined;
  assign both_joined = u_props.joined_q[0] && u_props.joined_q[1];

  helper_together_waits :
  assert property (@(posedge clk_i)
      !rst_ni || !u_props.together_q ||
      (u_props.joined_q[0] == u_props.watch_pending_q[0] &&
       u_props.joined_q[1] == u_props.watch_pending_q[1] &&
       (u_props.joined_q[0] || u_props.received_valid_q[0]) &&
       (u_props.joined_q[1] || u_props.received_valid_q[1])));
  helper_together :
  assert property (@(posedge clk_i)
      !rst_ni || !u_props.together_q ||
      (both_joined ? (u_props.joined_index_q[0] == u_props.joined_index_q[1] &&
                      u_props.sealed_q[0] == u_props.sealed_q[1] &&
                      u_props.expect_valid_q[0] == u_props.expect_valid_q[1] &&
                      (!u_props.expect_valid_q[0] ||
                       u_props.expect_q[0] == u_props.expect_q[1])) :
       u_props.joined_q[0] ? (u_props.received_valid_q[1] && u_props.expect_valid_q[0] &&
                              u_props.expect_q[0] == u_props.received_q[1]) :
       u_props.joined_q[1] ? (u_props.received_valid_q[0] && u_props.expect_valid_q[1] &&
                              u_props.expect_q[1] == u_props.received_q[0]) : 1'b1));

  // Of two merged misses, one is answered ahead of the other only while the walk fill sends
  if (InvOn) begin : gen_together_sent
    for (genvar watch = 0; watch < Watched; watch++) begin : gen_watch
      logic waiting;

      assign waiting = u_props.joined_q[watch] &&
          gen_watch_helpers[watch].at_entry[u_props.joined_index_q[watch]];

      helper_together_sent :
      assert property (@(posedge clk_i)
          !rst_ni || !u_props.together_q || both_joined || !waiting ||
          (hold_busy && hold_index == u_props.joined_index_q[watch] && hold_state == HoldSend));
    end
  end

  // Store misses wait only on store entries and store-ready fills
  if (DirtyFree) begin : gen_dirty_helpers
    logic watch_store;
    logic [QueueDepth-2:0] tail_ready;
    l1_fill_t head;
    l1_fill_t [QueueDepth-2:0] tail;

    assign watch_store = u_props.watch_pending_q[0] && u_props.watch_store_q[0];
    assign head = watch_core_i ? dut.gen_queue[1].u_queue.head_q : dut.gen_queue[0].u_queue.head_q;

    // With free rights, a fill must be ready for the store that waits on it, and a store
    // waits only on a walk of its regime whose leaf, for either U bit, allows the waiting
    // store only where it allows the walked one. The U check is written here, apart from the
    // design's store classes.
    function automatic xlate_ctx_t rights_of(xlate_ctx_t ctx);
      return RightsFree ? ctx : fixed_ctx;
    endfunction

    function automatic logic user_ok(xlate_ctx_t ctx, logic user_page);
      logic sum;
      sum = alp_regime(ctx) == REGIME_TWO ? ctx.vs_sum : ctx.sum;
      return ctx.priv == PRIV_U ? user_page : (!user_page || sum);
    endfunction

    function automatic logic serves(xlate_ctx_t walked, xlate_ctx_t other);
      logic checked;
      checked = alp_regime(walked) inside {REGIME_SINGLE, REGIME_TWO};
      return !RightsFree || (alp_regime(walked) == alp_regime(other) &&
                             (!checked || ((!user_ok(other, 1'b0) || user_ok(walked, 1'b0)) &&
                                           (!user_ok(other, 1'b1) || user_ok(walked, 1'b1)))));
    endfunction

    xlate_ctx_t watch_ctx;
    xlate_ctx_t [MissEntries-1:0] entry_ctx;

    assign watch_ctx = rights_of(u_props.watch_ctx_q[0]);

    for (genvar slot = 0; slot < QueueDepth - 1; slot++) begin : gen_tail
      assign tail[slot] = watch_core_i ? dut.gen_queue[1].u_queue.tail_q[slot] :
          dut.gen_queue[0].u_queue.tail_q[slot];
      assign tail_ready[slot] = !gen_watch_helpers[0].at_tail[slot] ||
          u_props.store_ready(tail[slot].fill, watch_ctx);
    end

    // Tie the recorded access of the watched miss to its copies in the pipeline
    logic [ParkSlots-1:0] park_store_ok;
    logic [ParkSlots-1:0] park_ctx_ok;

    always_comb begin
      for (int unsigned slot = 0; slot < ParkSlots; slot++) begin
        park_store_ok[slot] = !gen_watch_helpers[0].at_park[slot] ||
            alp_l2_pkg::access_writes(dut.u_miss.park_q[slot].access) == u_props.watch_store_q[0];
        park_ctx_ok[slot] = !gen_watch_helpers[0].at_park[slot] ||
            dut.u_miss.park_q[slot].ctx == u_props.watch_ctx_q[0];
      end
    end

    helper_store_stage :
    assert property (@(posedge clk_i)
        !rst_ni || !u_props.watch_pending_q[0] ||
        ((!gen_watch_helpers[0].at_s2 ||
          alp_l2_pkg::access_writes(dut.s2_req_q.access) == u_props.watch_store_q[0]) &&
         (!gen_watch_helpers[0].at_s3 ||
          alp_l2_pkg::access_writes(dut.s3_req_q.access) == u_props.watch_store_q[0]) &&
         (!gen_watch_helpers[0].at_s4 ||
          alp_l2_pkg::access_writes(dut.s4_req_q.access) == u_props.watch_store_q[0]) &&
         park_store_ok == '1));

    function automatic logic fixed_rights(xlate_ctx_t ctx);
      return ctx.priv == fixed_ctx.priv && ctx.sum == fixed_ctx.sum && ctx.vs_sum == fixed_ctx.vs_sum;
    endfunction

    if (RightsFree) begin : gen_free_rights
      helper_store_rights :
      assert property (@(posedge clk_i)
          !rst_ni || !u_props.watch_pending_q[0] ||
          ((!gen_watch_helpers[0].at_s2 || dut.s2_req_q.ctx == u_props.watch_ctx_q[0]) &&
           (!gen_watch_helpers[0].at_s3 || dut.s3_req_q.ctx == u_props.watch_ctx_q[0]) &&
           (!gen_watch_helpers[0].at_s4 || dut.s4_req_q.ctx == u_props.watch_ctx_q[0]) &&
           park_ctx_ok == '1));
    end else begin : gen_fixed_rights
      helper_store_rights :
      assert property (@(posedge clk_i)
          !rst_ni || ((!req_valid_q[0] || fixed_rights(req_q[0].ctx)) &&
                      (!req_valid_q[1] || fixed_rights(req_q[1].ctx)) &&
                      (!u_props.watch_pending_q[0] || fixed_rights(u_props.watch_ctx_q[0]))));
    end

    helper_store_queue :
    assert property (@(posedge clk_i)
        !rst_ni || !watch_store ||
        ((!gen_watch_helpers[0].at_head ||
          u_props.store_ready(head.fill, watch_ctx)) && tail_ready == '1));

    for (genvar entry = 0; entry < MissEntries; entry++) begin : gen_entry
      logic valid;
      logic store;
      logic held;
      access_e access;
      access_e walked;
      xlate_ctx_t rights;

      assign valid = dut.u_miss.valid_q[entry];
      assign entry_ctx[entry] = dut.u_miss.req_q[entry].ctx;
      assign rights = rights_of(entry_ctx[entry]);
      assign access = dut.u_miss.req_q[entry].access;
      assign walked = walk_held_q[entry].access;
      assign store = dut.u_miss.store_q[entry];
      assign held  = hold_busy && hold_index == slice_miss_id_t'(entry);

      helper_store_entry :
      assert property (@(posedge clk_i)
          !rst_ni || !valid ||
          (store == alp_l2_pkg::access_writes(access) && (!walk_owed_q[entry] || walked == access)));
      helper_store_result :
      assert property (@(posedge clk_i)
          !rst_ni || !valid || !store ||
          !(result_valid_q && result_q.miss_id == slice_miss_id_t'(entry)) ||
          u_props.store_ready(result_q.fill, rights));
      helper_store_held :
      assert property (@(posedge clk_i)
          !rst_ni || !valid || !store || !held ||
          u_props.store_ready(dut.u_fill.rsp_q.fill, rights));
      helper_store_waiter :
      assert property (@(posedge clk_i)
          !rst_ni || !watch_store || !gen_watch_helpers[0].at_entry[entry] ||
          (store && serves(entry_ctx[entry], u_props.watch_ctx_q[0])));

      // Reachability of a store that waits on the walk of a store with other rights
      if (RightsFree) begin : gen_other_rights
        cover_store_other_rights :
        cover property (@(posedge clk_i)
            rst_ni && watch_store && gen_watch_helpers[0].at_entry[entry] &&
            (entry_ctx[entry].priv != u_props.watch_ctx_q[0].priv ||
             entry_ctx[entry].sum != u_props.watch_ctx_q[0].sum));
      end

      helper_store_match :
      assert property (@(posedge clk_i)
          !rst_ni || !dut.s4_valid_q || !dut.s4_match_q[entry] ||
          !alp_l2_pkg::access_writes(dut.s4_req_q.access) ||
          (valid && store && serves(entry_ctx[entry], dut.s4_req_q.ctx)));
    end

    helper_store_last :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.s4_valid_q || !dut.s4_same_as_last_q || !dut.u_miss.last_alloc_q ||
        !alp_l2_pkg::access_writes(dut.s4_req_q.access) ||
        (dut.u_miss.store_q[dut.u_miss.last_index_q] &&
         serves(entry_ctx[dut.u_miss.last_index_q], dut.s4_req_q.ctx)));
  end

  // Time bounds of the miss entries and the walk fill, which grow by the walk latency, by
  // three fills drained through a stalled link and by two refused walk requests

  localparam int unsigned HoldBound = 12 + 3 * FillStall;
  localparam int unsigned EntryBound = 38 + WalkLatency + 6 * FillStall + 2 * WalkRefusal;
  localparam int unsigned CountWidth = EntryBound < 200 ? 8 : $clog2(EntryBound + 64);

  typedef logic [CountWidth-1:0] count_t;

  count_t hold_age_q;
  count_t [MissEntries-1:0] entry_age_q;

  // With invalidations on, the bounds count from the last cycle an operation was on the
  // channel and from the last re-walk of the entry
  logic [MissEntries-1:0] restart;

  for (genvar entry = 0; entry < MissEntries; entry++) begin : gen_restart
    assign restart[entry] = inv_valid_q ||
        (dut.rewalk && dut.rewalk_index == slice_miss_id_t'(entry));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_age_q  <= '0;
      entry_age_q <= '0;
    end else begin
      if (!hold_busy || inv_valid_q) hold_age_q <= '0;
      else if (hold_age_q != '1) hold_age_q <= hold_age_q + 1'b1;
      for (int unsigned entry = 0; entry < MissEntries; entry++) begin
        if ((dut.u_miss.alloc && dut.u_miss.free_index == slice_miss_id_t'(entry)) ||
            restart[entry]) begin
          entry_age_q[entry] <= '0;
        end else if (dut.u_miss.valid_q[entry] && entry_age_q[entry] != '1) begin
          entry_age_q[entry] <= entry_age_q[entry] + 1'b1;
        end
      end
    end
  end

  // Age in the walk-fill state and since each walk was taken
  count_t state_count_q;
  count_t state_age;
  logic [2:0] hold_state_q;
  count_t [MissEntries-1:0] owed_age_q;

  assign state_age = hold_state != hold_state_q ? '0 : state_count_q;

  always_ff @(posedge clk_i) begin
    hold_state_q <= hold_state;
    if (!rst_ni) state_count_q <= '0;
    else if (state_age != '1) state_count_q <= state_age + 1'b1;
    for (int unsigned entry = 0; entry < MissEntries; entry++) begin
      if (!rst_ni || (walk_valid && walk_ready_i && walk.miss_id == slice_miss_id_t'(entry))) begin
        owed_age_q[entry] <= '0;
      end else if (owed_age_q[entry] != '1) begin
        owed_age_q[entry] <= owed_age_q[entry] + 1'b1;
      end
    end
  end

  // Step through check, install and answer in fixed cycles, waiting only to send
  logic install_in_s2;
  logic install_in_s3;

  assign install_in_s2 = dut.s2_valid_q && dut.s2_op_q == alp_l2_pkg::OP_INSTALL;
  assign install_in_s3 = dut.s3_valid_q && dut.s3_op_q == alp_l2_pkg::OP_INSTALL;

  logic hold_steps;

  always_comb begin
    case (hold_state)
      HoldIdle:  hold_steps = !install_in_s2 && !install_in_s3;
      HoldCheck: hold_steps = hold_age_q == 8'd0 && !install_in_s2 && !install_in_s3;
      HoldRead: begin
        hold_steps = (InvOn ? hold_age_q <= 8'd1 : hold_age_q == 8'd1) && !install_in_s2 &&
            !install_in_s3;
      end
      HoldFlight: begin
        hold_steps = InvOn ?
            ((hold_age_q <= 8'd2 && install_in_s2 && !install_in_s3) ||
             (hold_age_q <= 8'd3 && !install_in_s2 && install_in_s3)) :
            ((hold_age_q == 8'd2 && install_in_s2 && !install_in_s3) ||
             (hold_age_q == 8'd3 && !install_in_s2 && install_in_s3));
      end
      HoldClose: begin
        hold_steps = (InvOn ? hold_age_q <= 8'd4 : (hold_age_q == 8'd4 || hold_age_q == 8'd1)) &&
            !install_in_s2 && !install_in_s3;
      end
      default: begin
        hold_steps = hold_age_q <= 8'd5 + state_age && 32'(state_age) <= 4 + 3 * FillStall &&
            !install_in_s2 && !install_in_s3;
      end
    endcase
  end

  hold_steps_in_time :
  assert property (@(posedge clk_i) !rst_ni || hold_steps);

  // A core waiting for its walk fill gets no new lookups, and its queue drains
  for (genvar core = 0; core < NumCores; core++) begin : gen_send_bounds
    logic wanted;
    logic [1:0] count;
    int unsigned drain;

    assign wanted = dut.send_want[core];
    assign count  = dut.gen_queue[core].u_queue.count_q;
    assign drain  = 32'(count) * (FillStall + 1) + 32'(state_age);

    send_drain_in_time :
    assert property (@(posedge clk_i)
        !rst_ni || !wanted ||
        ((state_age == '0 || !(s2_lookup && dut.s2_req_q.core == core_id_t'(core))) &&
         (state_age <= 8'd1 || (!(s3_lookup && dut.s3_req_q.core == core_id_t'(core)) &&
                                  drain <= 5 + 3 * FillStall + 32'(fill_stall[core])))));
  end

  // Each step of an entry ends in time, waiting at most for the other entry's fill
  for (genvar entry = 0; entry < MissEntries; entry++) begin : gen_entry_steps
    count_t age;
    logic held;
    logic [WaitWidth-1:0] walk_age;

    assign age = entry_age_q[entry];
    assign walk_age = walk_age_q[entry];
    assign held = hold_busy && hold_index == slice_miss_id_t'(entry);

    // A pending entry waits behind the other entry's refused request, and its own request
    // carries that wait
    logic pending_in_time;
    logic request_in_time;

    if (WalkRefusal == 0) begin : gen_taken
      assign pending_in_time = age <= 8'd5;
      assign request_in_time = age <= 8'd7;
    end else begin : gen_refused
      assign pending_in_time = 32'(age) + 1 <= 32'(refused_q);
      assign request_in_time = 32'(age) <= 6 + WalkRefusal + 32'(refused_q);
    end

    entry_steps_in_time :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.u_miss.valid_q[entry] ||
        ((!dut.u_miss.pending_q[entry] || pending_in_time) &&
         (!(dut.u_miss.walk_valid_q && dut.u_miss.walk_index_q == slice_miss_id_t'(entry)) ||
          request_in_time) &&
         (!walk_owed_q[entry] || (32'(owed_age_q[entry]) <= WalkLatency + 1 &&
                                  32'(age) <= 8 + 2 * WalkRefusal + 32'(owed_age_q[entry]) &&
                                  32'(walk_age) ==
                                  (32'(owed_age_q[entry]) < WalkLatency ?
                                   32'(owed_age_q[entry]) : WalkLatency))) &&
         (!(result_valid_q && result_q.miss_id == slice_miss_id_t'(entry)) ||
          32'(age) <= 10 + WalkLatency + 2 * WalkRefusal + 32'(hold_age_q)) &&
         (!held ||
          32'(age) <= 23 + WalkLatency + 3 * FillStall + 2 * WalkRefusal + 32'(hold_age_q))));
  end

  // A walk sent while no operation is on the channel carries the counter and is never sent
  // again, so after the last operation an entry re-walks at most once
  if (InvOn) begin : gen_fresh
    logic [MissEntries-1:0] fresh_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || inv_valid_q) begin
        fresh_q <= '0;
      end else begin
        if (dut.u_miss.alloc) fresh_q[dut.u_miss.free_index] <= dut.u_miss.load_s4;
        if (dut.u_miss.load_pending) fresh_q[dut.u_miss.pending_index] <= 1'b1;
      end
    end

    // Acknowledged operations sit in the history newest first, one epoch apart
    epoch_t history_base;

    assign history_base = (inv_valid_q && inv_acked_q) ? epoch_q + 1'b1 : epoch_q;

    for (genvar slot = 0; slot <= Cfg.InvHistory; slot++) begin : gen_history
      if (slot > 0) begin : gen_older
        helper_history_order :
        assert property (@(posedge clk_i)
            !rst_ni || !dut.u_inv.hist_valid_q[slot] || dut.u_inv.hist_valid_q[slot-1]);
      end
      helper_history_epoch :
      assert property (@(posedge clk_i)
          !rst_ni || !dut.u_inv.hist_valid_q[slot] ||
          dut.u_inv.hist_q[slot].epoch == history_base - epoch_t'(slot));
    end

    for (genvar entry = 0; entry < MissEntries; entry++) begin : gen_fresh_entry
      logic fresh;
      logic held;
      walk_req_t walked;

      assign walked = walk_held_q[entry];
      assign fresh = fresh_q[entry] && dut.u_miss.valid_q[entry];
      assign held  = hold_busy && hold_index == slice_miss_id_t'(entry);

      helper_fresh_epoch :
      assert property (@(posedge clk_i)
          !rst_ni || !fresh || ((!dut.u_miss.pending_q[entry]) &&
                                (!(dut.u_miss.walk_valid_q &&
                                   dut.u_miss.walk_index_q == slice_miss_id_t'(entry)) ||
                                 dut.u_miss.walk_epoch_q == epoch_q) &&
                                (!walk_owed_q[entry] || walked.epoch == epoch_q) &&
                                (!(result_valid_q && result_q.miss_id == slice_miss_id_t'(entry)) ||
                                 result_q.fill.epoch == epoch_q) &&
                                (!held || (dut.u_fill.rsp_q.fill.epoch == epoch_q &&
                                           !dut.u_fill.stale_q))));

      fresh_not_rewalked :
      assert property (@(posedge clk_i)
          !rst_ni || inv_valid_q || !fresh ||
          !(dut.rewalk && dut.rewalk_index == slice_miss_id_t'(entry)));
    end
  end

  // The walk fill finishes a result within its bound
  hold_in_time :
  assert property (@(posedge clk_i) !rst_ni || !hold_busy || hold_age_q < HoldBound);

  // Every miss entry is freed within its bound
  for (genvar entry = 0; entry < MissEntries; entry++) begin : gen_entry_bounds
    entry_in_time :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.u_miss.valid_q[entry] || entry_age_q[entry] < EntryBound);
  end

  // A miss waiting on its link is popped in time while no miss is parked and no operation
  // is on the channel. A stalled link adds the drain of a full fill queue.
  localparam int unsigned LinkBound = 16 + 3 * FillStall;

  logic parked;

  assign parked = dut.u_miss.park_count_q != '0 || dut.retries_in_flight != '0;

  for (genvar core = 0; core < NumCores; core++) begin : gen_link_bounds
    count_t wait_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni || !req_valid_q[core] || req_pop[core] || parked || inv_valid_q) wait_q <= '0;
      else if (wait_q != '1) wait_q <= wait_q + 1'b1;
    end

    link_pop_in_time :
    assert property (@(posedge clk_i) !rst_ni || 32'(wait_q) < LinkBound);
  end

  // Reachability of a watched miss answered by a walk
  logic watch_walked;

  assign watch_walked = u_props.watch_pending_q[0] && u_props.watched_filled[0] &&
      u_props.watch_age_q[0] >= 6;

  cover_walked_fill :
  cover property (@(posedge clk_i) rst_ni && watch_walked);

  // Reachability of a merge across cores and of a parked miss that joins later
  logic was_parked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || u_props.watched_taken[0]) was_parked_q <= 1'b0;
    else if (gen_watch_helpers[0].at_park != '0) was_parked_q <= 1'b1;
  end

  // A watched miss that never parks is filled within its bound
  localparam int unsigned UnparkedBound = 4 + EntryBound + FillStall;

  count_t watch_age_q;
  logic   unparked;
  logic   [StallWidth-1:0] watch_stall;

  assign unparked = !was_parked_q && gen_watch_helpers[0].at_park == '0;
  assign watch_stall = fill_stall[watch_core_i];

  // Give a queued hit S + 1 cycles for itself and each fill ahead, less the stall so far
  logic [QueueDepth-2:0] tail_in_time;
  logic head_in_time;

  assign head_in_time = 32'(watch_age_q) + FillStall + 1 <= 5 + 3 * FillStall + 32'(watch_stall);

  for (genvar slot = 0; slot < QueueDepth - 1; slot++) begin : gen_tail_time
    assign tail_in_time[slot] = !gen_watch_helpers[0].at_tail[slot] ||
        32'(watch_age_q) + (slot + 2) * (FillStall + 1) <= 5 + 3 * FillStall + 32'(watch_stall);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || u_props.watched_taken[0] || inv_valid_q ||
        (u_props.joined_q[0] && restart[u_props.joined_index_q[0]])) begin
      watch_age_q <= '0;
    end else if (watch_age_q != '1) begin
      watch_age_q <= watch_age_q + 1'b1;
    end
  end

  unparked_steps_in_time :
  assert property (@(posedge clk_i)
      !rst_ni || !u_props.watch_pending_q[0] || !unparked ||
      ((!gen_watch_helpers[0].at_s2 || watch_age_q == 8'd0) &&
       (!gen_watch_helpers[0].at_s3 || (InvOn ? watch_age_q <= 8'd1 : watch_age_q == 8'd1)) &&
       (!gen_watch_helpers[0].at_s4 || (InvOn ? watch_age_q <= 8'd2 : watch_age_q == 8'd2)) &&
       (!u_props.joined_q[0] || !gen_watch_helpers[0].at_entry[u_props.joined_index_q[0]] ||
        watch_age_q <= 8'd3 + entry_age_q[u_props.joined_index_q[0]]) &&
       (!u_props.joined_q[0] || !gen_watch_helpers[0].at_head ||
        32'(watch_age_q) + FillStall <= UnparkedBound - 1 + 32'(watch_stall)) &&
       (u_props.joined_q[0] || ((!gen_watch_helpers[0].at_head || head_in_time) &&
                                tail_in_time == '1))));

  // Reachability of a watched fill that its link held back for the whole stall
  if (FillStall > 0) begin : gen_stall_cover
    cover_stalled_fill :
    cover property (@(posedge clk_i)
        rst_ni && u_props.watched_filled[0] && 32'(watch_stall) == FillStall);
  end

  unparked_fill_in_time :
  assert property (@(posedge clk_i)
      !rst_ni || !u_props.watch_pending_q[0] || !unparked || 32'(watch_age_q) < UnparkedBound);

  // Parked queue: retry credit, reservation and retry wait. A stalled link holds a retry back
  // while the queue of its core drains.
  localparam int unsigned RetryBound = 8 + 3 * FillStall;

  logic [$clog2(MissEntries + 1)-1:0] free_entries;

  assign free_entries = 2'(MissEntries) - 2'($countones(dut.u_miss.valid_q));

  // Every retry in flight has a free entry held for it, so it never parks again
  retry_reserved :
  assert property (@(posedge clk_i) !rst_ni || 32'(free_entries) >= 32'(dut.retries_in_flight));

  // A new miss takes an entry only while no miss is parked or retried
  park_reserved :
  assert property (@(posedge clk_i)
      !rst_ni || !dut.u_miss.alloc || dut.s4_retry_q ||
      (dut.u_miss.park_count_q == '0 && dut.retries_in_flight == '0));

  // The head of the parked queue, once offered, is retried within its bound
  count_t retry_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !dut.park_valid || dut.park_pop) retry_wait_q <= '0;
    else if (retry_wait_q != '1) retry_wait_q <= retry_wait_q + 1'b1;
  end

  retry_pop_in_time :
  assert property (@(posedge clk_i) !rst_ni || 32'(retry_wait_q) < RetryBound);

  // Mark the misses popped after the watched one while it has not joined an entry, and
  // carry each mark with its miss through S2 to S4 and the ring
  logic s2_later_q;
  logic s3_later_q;
  logic s4_later_q;
  logic [ParkSlots-1:0] slot_later_q;
  logic passed_q;
  logic later_alloc;

  assign later_alloc = dut.u_miss.alloc && s4_later_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_later_q <= 1'b0;
      s3_later_q <= 1'b0;
      s4_later_q <= 1'b0;
      slot_later_q <= '0;
    end else begin
      if (dut.lookup_grant) begin
        s2_later_q <= u_props.watch_pending_q[0] && !u_props.joined_q[0] && !u_props.watched_taken[0];
      end else begin
        s2_later_q <= dut.retry_grant && slot_later_q[dut.u_miss.park_head_q];
      end
      s3_later_q <= s2_later_q && !u_props.watched_taken[0];
      s4_later_q <= s3_later_q && !u_props.watched_taken[0];
      if (u_props.watched_taken[0]) slot_later_q <= '0;
      else if (dut.u_miss.park) slot_later_q[dut.u_miss.park_tail_q] <= s4_later_q;
    end
  end

  // Order of the parked queue: the head is retried within its bound, a parked miss is never
  // passed by a later one, and every miss is filled within its bound of its pop
  localparam int unsigned EntryLead = 3;
  localparam int unsigned OfferLead = EntryBound + EntryLead;
  localparam int unsigned HeadBound = OfferLead + RetryBound + 1;
  localparam int unsigned ParkedFillBound = 3 + ParkSlots * HeadBound + UnparkedBound;
  localparam int unsigned WideWidth = ParkedFillBound < 1000 ? 10 : $clog2(ParkedFillBound + 2);

  typedef logic [WideWidth-1:0] wide_t;

  wide_t head_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || dut.u_miss.park_count_q == '0 || dut.park_pop) head_age_q <= '0;
    else if (head_age_q != '1) head_age_q <= head_age_q + 1'b1;
  end

  // Retries in each stage
  logic s2_retry;
  logic s3_retry;
  logic s4_retry;

  assign s2_retry = s2_lookup && dut.s2_retry_q;
  assign s3_retry = s3_lookup && dut.s3_retry_q;
  assign s4_retry = dut.s4_valid_q && dut.s4_retry_q;

  // A retry left the head at most three cycles ago, and every entry was taken by then
  logic [MissEntries-1:0] entry_lead_ok;

  always_comb begin
    for (int unsigned entry = 0; entry < MissEntries; entry++) begin
      entry_lead_ok[entry] = !dut.u_miss.valid_q[entry] ||
          32'(head_age_q) <= 32'(entry_age_q[entry]) + EntryLead;
    end
  end

  order_helper_head :
  assert property (@(posedge clk_i)
      !rst_ni || ((!s2_retry || head_age_q == '0) && (!s3_retry || head_age_q <= 10'd1) &&
                  (!s4_retry || head_age_q <= 10'd2) &&
                  (dut.u_miss.park_count_q == '0 || entry_lead_ok == '1) &&
                  (!dut.park_valid || 32'(head_age_q) <= OfferLead + 32'(retry_wait_q))));

  order_head_in_time :
  assert property (@(posedge clk_i) !rst_ni || 32'(head_age_q) < HeadBound);

  // Place of the watched miss in the ring, and the misses ahead of it
  logic [2:0] watch_offset;
  logic watch_in_ring;
  logic first_pass;
  logic watch_retried;
  logic [ParkSlots-1:0] ahead_ok;
  logic [ParkSlots-1:0] ring_older;

  always_comb begin
    watch_offset = '0;
    for (int unsigned slot = 0; slot < ParkSlots; slot++) begin
      if (gen_watch_helpers[0].at_park[slot]) watch_offset = 3'(slot) - dut.u_miss.park_head_q;
    end
    watch_in_ring = gen_watch_helpers[0].at_park != '0;
    first_pass = !was_parked_q && (gen_watch_helpers[0].at_s2 || gen_watch_helpers[0].at_s3 ||
                                   gen_watch_helpers[0].at_s4);
    watch_retried = was_parked_q && (gen_watch_helpers[0].at_s2 || gen_watch_helpers[0].at_s3 ||
                                     gen_watch_helpers[0].at_s4);
    for (int unsigned slot = 0; slot < ParkSlots; slot++) begin
      logic [2:0] offset;
      logic older;
      offset = 3'(slot) - dut.u_miss.park_head_q;
      older = !slot_later_q[slot];
      ahead_ok[slot] = !watch_in_ring || offset >= watch_offset || older;
      ring_older[slot] = 32'(offset) >= 32'(dut.u_miss.park_count_q) || older;
    end
  end

  // Misses ahead of the watched one in the ring and the stages were popped before it, and
  // so were all retries while it waits
  logic retries_older;
  logic s3_older;
  logic s4_older;

  assign retries_older = (!s2_retry || !s2_later_q) && (!s3_retry || !s3_later_q) &&
      (!s4_retry || !s4_later_q);
  assign s3_older = first_pass ? !s3_lookup || !s3_later_q : !s3_retry || !s3_later_q;
  assign s4_older = first_pass ? !dut.s4_valid_q || !s4_later_q : !s4_retry || !s4_later_q;

  order_helper_self :
  assert property (@(posedge clk_i)
      !rst_ni || ((!gen_watch_helpers[0].at_s2 || !s2_later_q) &&
                  (!gen_watch_helpers[0].at_s3 || !s3_later_q) &&
                  (!gen_watch_helpers[0].at_s4 || !s4_later_q) &&
                  (gen_watch_helpers[0].at_park & slot_later_q) == '0));

  order_helper_ahead :
  assert property (@(posedge clk_i) !rst_ni || ahead_ok == '1);
  order_helper_first :
  assert property (@(posedge clk_i) !rst_ni || !first_pass || ring_older == '1);
  order_helper_retries :
  assert property (@(posedge clk_i) !rst_ni || !(watch_in_ring || first_pass) || retries_older);
  order_helper_stages :
  assert property (@(posedge clk_i)
      !rst_ni || ((!gen_watch_helpers[0].at_s2 || (s3_older && s4_older)) &&
                  (!gen_watch_helpers[0].at_s3 || s4_older)));

  order_not_passed :
  assert property (@(posedge clk_i) !rst_ni || !((watch_in_ring || watch_retried) && later_alloc));

  // Ages of the watched miss since its pop and since it last entered S1
  wide_t total_age_q;
  count_t try_age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || u_props.watched_taken[0]) total_age_q <= '0;
    else if (total_age_q != '1) total_age_q <= total_age_q + 1'b1;
    if (!rst_ni || u_props.watched_taken[0] ||
        (dut.park_pop && gen_watch_helpers[0].at_park[dut.u_miss.park_head_q])) begin
      try_age_q <= '0;
    end else if (try_age_q != '1) begin
      try_age_q <= try_age_q + 1'b1;
    end
  end

  // Give a queued hit of a retry the same time as an unparked one
  logic [QueueDepth-2:0] retry_tail_in_time;
  logic retry_head_in_time;

  assign retry_head_in_time = 32'(try_age_q) + FillStall + 1 <=
      5 + 3 * FillStall + 32'(watch_stall);

  for (genvar slot = 0; slot < QueueDepth - 1; slot++) begin : gen_retry_tail_time
    assign retry_tail_in_time[slot] = !gen_watch_helpers[0].at_tail[slot] ||
        32'(try_age_q) + (slot + 2) * (FillStall + 1) <= 5 + 3 * FillStall + 32'(watch_stall);
  end

  // After each entry to S1 a miss moves as an unparked one does, and in the ring it gains at
  // most one head wait for each miss ahead of it
  order_helper_steps :
  assert property (@(posedge clk_i)
      !rst_ni || !u_props.watch_pending_q[0] || watch_in_ring ||
      ((!gen_watch_helpers[0].at_s2 || try_age_q == 8'd0) &&
       (!gen_watch_helpers[0].at_s3 || try_age_q == 8'd1) &&
       (!gen_watch_helpers[0].at_s4 || try_age_q == 8'd2) &&
       (!u_props.joined_q[0] || !gen_watch_helpers[0].at_entry[u_props.joined_index_q[0]] ||
        try_age_q <= 8'd3 + entry_age_q[u_props.joined_index_q[0]]) &&
       (!u_props.joined_q[0] || !gen_watch_helpers[0].at_head ||
        32'(try_age_q) + FillStall <= UnparkedBound - 1 + 32'(watch_stall)) &&
       (u_props.joined_q[0] || ((!gen_watch_helpers[0].at_head || retry_head_in_time) &&
                                retry_tail_in_time == '1))));

  order_helper_wait :
  assert property (@(posedge clk_i)
      !rst_ni || !u_props.watch_pending_q[0] ||
      (watch_in_ring ? (was_parked_q || total_age_q == 10'd3) &&
                       32'(total_age_q) <= 3 + (ParkSlots - 1 - 32'(watch_offset)) * HeadBound +
                       32'(head_age_q) :
       was_parked_q ? 32'(total_age_q) <= 3 + ParkSlots * HeadBound + 32'(try_age_q) :
       total_age_q == wide_t'(try_age_q)));

  order_fill_in_time :
  assert property (@(posedge clk_i)
      !rst_ni || !u_props.watch_pending_q[0] || 32'(total_age_q) < ParkedFillBound);

  // Reachability of a parked miss that loses a free entry to a later miss

  always_ff @(posedge clk_i) begin
    if (!rst_ni || u_props.watched_taken[0]) passed_q <= 1'b0;
    else if (was_parked_q && !u_props.joined_q[0] && later_alloc) passed_q <= 1'b1;
  end

  cover_overtaken :
  cover property (@(posedge clk_i)
      rst_ni && passed_q && gen_watch_helpers[0].at_s4 && dut.u_miss.park);

  cover_merged_fill :
  cover property (@(posedge clk_i)
      rst_ni && u_props.together_q && watch_core_i != pair_core_i &&
      u_props.received_valid_q[0] && u_props.received_valid_q[1]);
  cover_parked_join :
  cover property (@(posedge clk_i)
      rst_ni && was_parked_q && u_props.joined_q[0]);

  // Pop of a request link in every cycle, parked or not. The link at the pointer keeps it
  // until its pop, and only it can be popped while a miss is parked, so a link waits for at
  // most the pick of the other link and its own. Its own pick waits for a park place while none is free, which frees within a head
  // wait and the three stages of the retry, and then for its fill space and an S1 slot.
  localparam int unsigned PlaceLead = HeadBound + 3;
  // A stalled link adds up to FillStall + 1 cycles for every fill that its core is still owed,
  // and one run of cycles without an offered fill before each of them and after the last
  localparam int unsigned OwedBound = QueueDepth + ParkSlots + MissEntries;
  localparam int unsigned QuietBound = 12 + 3 * FillStall;
  localparam int unsigned LinkReadyBound = FillStall == 0 ? QuietBound :
      (QuietBound - 1) * (OwedBound + 1) + OwedBound * (FillStall + 1) + FillStall + 1;
  localparam int unsigned PickBound = PlaceLead + LinkReadyBound;
  localparam int unsigned LinkAnyBound = 2 * PickBound + 1;

  if (LinkAny) begin : gen_link_any
    logic  pointed  [NumCores];
    wide_t pick_wait[NumCores];

    for (genvar core = 0; core < NumCores; core++) begin : gen_core
      wide_t  wait_q;
      wide_t  pick_wait_q;
      wide_t  ready_wait_q;
      logic   in_pick;

      assign pointed[core] = req_valid_q[core] && dut.rr_q == 1'(core);
      assign pick_wait[core] = pick_wait_q;
      assign in_pick = pointed[core] && !req_pop[core];

      always_ff @(posedge clk_i) begin
        if (!rst_ni || !req_valid_q[core] || req_pop[core]) wait_q <= '0;
        else if (wait_q != '1) wait_q <= wait_q + 1'b1;
        if (!rst_ni || !in_pick) begin
          pick_wait_q  <= '0;
          ready_wait_q <= '0;
        end else begin
          if (pick_wait_q != '1) pick_wait_q <= pick_wait_q + 1'b1;
          if (dut.park_space && ready_wait_q != '1) ready_wait_q <= ready_wait_q + 1'b1;
        end
      end

      // Place a pick's wait without a park place against the head wait and the retry stages
      logic [WideWidth+1:0] place_limit;

      always_comb begin
        if (s4_retry) place_limit = (WideWidth + 2)'(HeadBound + 2);
        else if (s3_retry) place_limit = (WideWidth + 2)'(HeadBound + 1);
        else if (s2_retry) place_limit = (WideWidth + 2)'(HeadBound);
        else place_limit = (WideWidth + 2)'(head_age_q);
      end

      link_helper_place :
      assert property (@(posedge clk_i)
          !rst_ni || !pointed[core] ||
          (dut.park_space ? 32'(pick_wait_q) <= PlaceLead + 32'(ready_wait_q) :
           ready_wait_q == '0 && (WideWidth + 2)'(pick_wait_q) <= place_limit));

      link_ready_in_time :
      assert property (@(posedge clk_i)
          !rst_ni || !pointed[core] || 32'(ready_wait_q) < LinkReadyBound);

      if (FillStall > 0) begin : gen_owed
        logic [4:0] owed;
        wide_t      taken_q;
        wide_t      quiet_q;
        wide_t      run_q;
        wide_t      runs_q;

        // Count the fills this core is still owed by the slice
        always_comb begin
          logic [1:0] count;
          count = core ? dut.gen_queue[1].u_queue.count_q : dut.gen_queue[0].u_queue.count_q;
          owed  = 5'(count);
          if (s2_lookup && dut.s2_req_q.core == core_id_t'(core)) owed++;
          if (s3_lookup && dut.s3_req_q.core == core_id_t'(core)) owed++;
          if (dut.s4_valid_q && dut.s4_req_q.core == core_id_t'(core)) owed++;
          for (int unsigned slot = 0; slot < ParkSlots; slot++) begin
            logic [2:0] offset;
            offset = 3'(slot) - dut.u_miss.park_head_q;
            if (32'(offset) < 32'(dut.u_miss.park_count_q) &&
                dut.u_miss.park_q[slot].core == core_id_t'(core)) begin
              owed++;
            end
          end
          for (int unsigned entry = 0; entry < MissEntries; entry++) begin
            if (dut.u_miss.valid_q[entry] && dut.u_miss.waiters_q[entry][core] != '0 &&
                !(hold_state == HoldSend && hold_index == slice_miss_id_t'(entry) &&
                  dut.u_fill.sent_q[core])) begin
              owed++;
            end
          end
        end

        // Count the fills taken and the cycles without an offered fill in the ready wait
        always_ff @(posedge clk_i) begin
          if (!rst_ni || !in_pick) begin
            taken_q <= '0;
            quiet_q <= '0;
            run_q   <= '0;
            runs_q  <= '0;
          end else if (dut.park_space) begin
            if (fill_valid[core] && fill_ready[core] && taken_q != '1) taken_q <= taken_q + 1'b1;
            if (fill_valid[core]) begin
              run_q <= '0;
            end else begin
              if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
              if (run_q != '1) run_q <= run_q + 1'b1;
              if (run_q == '0 && runs_q != '1) runs_q <= runs_q + 1'b1;
            end
          end
        end

        // The link holds, so its core sends nothing new and every taken fill was owed
        link_helper_owed :
        assert property (@(posedge clk_i)
            !rst_ni || !pointed[core] || 32'(taken_q) + 32'(owed) <= OwedBound);

        // Every cycle of the ready wait either has no offered fill, stalls one or takes one
        link_helper_drain :
        assert property (@(posedge clk_i)
            !rst_ni || !pointed[core] ||
            (32'(quiet_q) + 32'(taken_q) <= 32'(ready_wait_q) &&
             32'(ready_wait_q) <= 32'(quiet_q) + (FillStall + 1) * 32'(taken_q) +
                                  32'(fill_stall[core])));

        // A new run starts only after a taken fill empties the queue
        link_helper_runs :
        assert property (@(posedge clk_i)
            !rst_ni || !pointed[core] ||
            (32'(runs_q) <= 32'(taken_q) + 1 && 32'(runs_q) <= 32'(quiet_q) &&
             (run_q == '0 || runs_q != '0) &&
             32'(run_q) <= 32'(quiet_q) &&
             32'(quiet_q) + (run_q != '0 ? QuietBound - 1 : 0) <=
                 32'(run_q) + (QuietBound - 1) * 32'(runs_q)));

        link_quiet_in_time :
        assert property (@(posedge clk_i)
            !rst_ni || !pointed[core] || 32'(run_q) < QuietBound);
      end

      link_pick_in_time :
      assert property (@(posedge clk_i) !rst_ni || !pointed[core] || 32'(pick_wait_q) < PickBound);

      // A waiting link behind the pointer started no earlier than the pick it waits for, and
      // one at the pointer waited at most one whole pick before it
      logic  other_valid;
      logic  other_pointed;
      wide_t other_pick_wait;

      assign other_valid = req_valid_q[1-core];
      assign other_pointed = req_valid_q[1-core] && dut.rr_q == 1'(1 - core);
      assign other_pick_wait = pick_wait[1-core];

      link_helper_order :
      assert property (@(posedge clk_i)
          !rst_ni || !req_valid_q[core] ||
          (pointed[core] ? 32'(wait_q) <= PickBound + 1 + 32'(pick_wait_q) :
           other_valid ? other_pointed && wait_q <= other_pick_wait : wait_q == '0));

      link_any_pop_in_time :
      assert property (@(posedge clk_i) !rst_ni || 32'(wait_q) < LinkAnyBound);

      // Count the pops of the other link while this one waits and a miss is parked
      logic [1:0] passed_q;

      always_ff @(posedge clk_i) begin
        if (!rst_ni || !req_valid_q[core] || req_pop[core]) passed_q <= '0;
        else if (parked && req_pop[1-core] && passed_q != 2'd2) passed_q <= passed_q + 1'b1;
      end

      // After the other link goes, this one holds the pointer until its own pop
      link_passed_once :
      assert property (@(posedge clk_i)
          !rst_ni || passed_q == '0 || (passed_q == 2'd1 && pointed[core]));

      cover_link_passed_twice :
      cover property (@(posedge clk_i) rst_ni && passed_q == 2'd2);
    end
  end

endmodule
