// L2 slice unit test
module tb;
  import alp_pkg::*;
  import slice_tb_pkg::*;

`ifdef SLICE_TB_CORES
  localparam int unsigned Cores = `SLICE_TB_CORES;
`else
  localparam int unsigned Cores = 8;
`endif

`ifdef SLICE_TB_SETS
  localparam int unsigned Sets = `SLICE_TB_SETS;
`else
  localparam int unsigned Sets = AlpDefaultCfg.L2Sets;
`endif

  function automatic alp_cfg_t make_cfg();
    alp_cfg_t cfg = AlpDefaultCfg;
    cfg.NumCores = Cores;
    cfg.L2Sets   = Sets;
`ifdef SLICE_TB_MISS_ENTRIES
    cfg.SliceMissEntries = `SLICE_TB_MISS_ENTRIES;
`endif
`ifdef SLICE_TB_SUPER_ENTRIES
    cfg.SuperEntries = `SLICE_TB_SUPER_ENTRIES;
`endif
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = make_cfg();
  localparam slice_id_t SliceId = 2'd1;
  localparam int LinkDepth = Cfg.LinkDepth;
  localparam int MissIds = L1MissMaskWidth;
  localparam int DtlbIds = L1MissPerTlb;
  localparam int HistoryKept = 8;
  localparam longint WatchdogCycles = 3_000_000;
  localparam int IdleLimit = 20_000;
  localparam int UnloadedLatency = 5;
  localparam int OutputQueueEntries = 3;

  logic clk;
  logic rst_n;
  ctrl_t ctrl;

  logic req_valid[Cores];
  miss_req_t req[Cores];
  logic req_pop[Cores];
  logic fill_valid[Cores];
  l1_fill_t fill[Cores];
  logic fill_ready[Cores];
  logic walk_valid;
  walk_req_t walk;
  logic walk_ready;
  logic wfill_valid;
  walk_rsp_t wfill;
  logic wfill_ready;
  logic inv_valid;
  inv_t inv;
  logic inv_ack;
  epoch_t epoch;
  logic hit_event;
  logic miss_event;

  alp_l2_slice #(
      .Cfg    (Cfg),
      .SliceId(SliceId)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ctrl_i       (ctrl),
      .req_valid_i  (req_valid),
      .req_i        (req),
      .req_pop_o    (req_pop),
      .fill_valid_o (fill_valid),
      .fill_o       (fill),
      .fill_ready_i (fill_ready),
      .walk_valid_o (walk_valid),
      .walk_o       (walk),
      .walk_ready_i (walk_ready),
      .wfill_valid_i(wfill_valid),
      .wfill_i      (wfill),
      .wfill_ready_o(wfill_ready),
      .inv_valid_i  (inv_valid),
      .inv_i        (inv),
      .inv_ack_o    (inv_ack),
      .epoch_i      (epoch),
      .hit_o        (hit_event),
      .miss_o       (miss_event)
  );

  // Values the environment drives from the next falling edge
  logic drive_req_valid[Cores];
  miss_req_t drive_req[Cores];
  logic drive_fill_ready[Cores];
  logic drive_walk_ready;
  logic drive_wfill_valid;
  walk_rsp_t drive_wfill;
  logic drive_inv_valid;
  inv_t drive_inv;
  epoch_t drive_epoch;

  // Test state
  longint cycle;
  int errors;
  tb_world world;
  longint last_answer;

  // Knobs
  int new_rate;
  int pop_rate;
  int walk_ready_rate;
  int walk_min;
  int walk_max;
  int store_rate;
  int walk_required_rate;
  int op_rate;
  int hot_leaves;
  bit adue;
  bit generate_misses;
  bit hold_walks;
  bit hold_pop[Cores];
  bit active_core[Cores];
  int ctx_choice;
  int refresh_mode;
  bit any_tlb;
  bit first_cycle_check;
  priv_e miss_priv;
  bit miss_sum;
  bit miss_vs_sum;

  // Statistics
  longint answered;
  longint dropped;
  longint walks_seen;
  longint hits_seen;
  longint ops_done;
  longint pops_seen;
  longint store_remisses;
  longint double_held;
  int fills_taken[Cores][MissIds];

  function automatic void fail(string message);
    errors++;
    $display("ERROR: cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("FAIL: too many errors");
      $fatal(1, "too many errors");
    end
  endfunction

  // L1 miss entries of every core
  typedef struct {
    bit busy;
    bit queued;
    miss_req_t req;
    int kind;
    longint sent_at;
    longint link_at;
    int resends;
  } l1_miss_t;

  l1_miss_t l1[Cores][MissIds];
  int send_queue[Cores][$];
  miss_req_t req_buffer[Cores][$];
  int req_credit[Cores];
  l1_fill_t fill_buffer[Cores][$];
  longint fill_arrival[Cores][$];
  int fill_credit[Cores];
  longint last_latency;
  longint latencies[$];

  // Walker model
  typedef struct {
    int serial;
    walk_req_t req;
    int kind;
    longint read_at;
    longint done_at;
    bit has_read;
    bit refresh;
    epoch_t epoch;
    int leaf_id;
    int version;
    fill_t fill;
  } walk_t;

  walk_t walks[$];
  walk_t presented;
  bit presenting;
  int next_serial;
  walk_t delivered[int];
  int walk_requests;
  walk_req_t walk_order[$];

  // Invalidation controller model
  typedef struct {
    inv_t op;
    int   leaf_id;
    int   version;
  } op_item_t;

  op_item_t op_queue[$];
  op_item_t current;
  bit op_active;
  int op_gap;
  epoch_t done_epoch;
  inv_t history[$];
  longint op_started;
  longint ack_latency;
  longint max_ack_latency;

  // Translations the slice may hold
  held_t held[$];

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    #(WatchdogCycles * 10);
    $display("FAIL: watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  function automatic int kind_of(xlate_ctx_t ctx);
    if (ctx.priv == PRIV_M) return CtxBare;
    if (!ctx.virt) return ctx.satp_asid == 16'd2 ? CtxSingleB : CtxSingleA;
    if (ctx.vsatp_mode == AtpBare) return CtxGOnly;
    return ctx.hgatp_vmid == VmidB ? CtxTwoB : CtxTwoA;
  endfunction

  // Reset every model
  function automatic void models_reset();
    for (int core = 0; core < Cores; core++) begin
      for (int id = 0; id < MissIds; id++) l1[core][id] = '{default: 0};
      send_queue[core].delete();
      req_buffer[core].delete();
      fill_buffer[core].delete();
      fill_arrival[core].delete();
      req_credit[core]  = LinkDepth;
      fill_credit[core] = LinkDepth;
    end
    walks.delete();
    presenting = 1'b0;
    delivered.delete();
    walk_order.delete();
    op_queue.delete();
    op_active = 1'b0;
    op_gap = 1;
    done_epoch = '0;
    history.delete();
    held.delete();
    last_answer = cycle;
  endfunction

  function automatic void drive_idle();
    for (int core = 0; core < Cores; core++) begin
      drive_req_valid[core] = 1'b0;
      drive_req[core] = '0;
      drive_fill_ready[core] = 1'b0;
      req_valid[core]  <= 1'b0;
      req[core]        <= '0;
      fill_ready[core] <= 1'b0;
    end
    walk_ready <= 1'b0;
    wfill_valid <= 1'b0;
    wfill <= '0;
    inv_valid <= 1'b0;
    inv <= '0;
    epoch <= '0;
    drive_walk_ready = 1'b0;
    drive_wfill_valid = 1'b0;
    drive_wfill = '0;
    drive_inv_valid = 1'b0;
    drive_inv = '0;
    drive_epoch = '0;
  endfunction

  // Check receipt as the L1 does, written from the epoch rules
  function automatic bit l1_accepts(l1_fill_t item, l1_miss_t miss);
    transit_t moving;
    bit has_leaf;
    has_leaf = item.fill.fault.kind == FAULT_NONE;
    moving   = transit_of(miss.req.ctx, miss.req.vpn, has_leaf, item.fill.entry);
    if (epoch_stale(done_epoch, item.fill.epoch)) return 1'b0;
    foreach (history[index]) begin
      bit newer;
      newer = epoch_after(history[index].epoch, item.fill.epoch);
      if (newer && overlaps(history[index], moving)) return 1'b0;
    end
    if (op_active && epoch_after(current.op.epoch, item.fill.epoch)) begin
      if (overlaps(current.op, moving)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A held translation that gives this answer
  function automatic bit held_answers(held_t record, tb_leaf leaf, l1_miss_t miss, entry_t entry,
                                      int core);
    vpn_t piece_end;
    if (leaf == null || record.leaf_id != leaf.id || record.piece != entry.size) return 1'b0;
    piece_end = record.piece_base + vpn_t'(pages_of(record.piece));
    if (miss.req.vpn < record.piece_base || miss.req.vpn >= piece_end) return 1'b0;
    if (entry.ppn != leaf.ppn_of(miss.req.vpn, record.version)) return 1'b0;
    if (entry.tag_attr != leaf.tag_of(record.version)) return 1'b0;
    return ctrl.shared_ids || miss.kind == CtxBare || record.core == core_id_t'(core);
  endfunction

  // Check the answer of one waiting miss against the reference. A store that its own check
  // allows but that is answered with D clear would miss again at the core, so it is sent again.
  function automatic bit check_answer(int core, int id, l1_fill_t item);
    l1_miss_t miss;
    entry_t entry;
    tb_leaf leaf;
    bit from_walk;
    bit fault;
    bit found;
    int serial;
    string who;
    who = $sformatf("core %0d miss %0d", core, id);
    miss = l1[core][id];
    entry = item.fill.entry;
    fault = item.fill.fault.kind != FAULT_NONE;
    serial = int'(item.fill.gpa_vpn[VpnWidth-1:EntryVpnWidth]);
    from_walk = serial != 0;
    leaf = world.find(miss.kind, miss.req.vpn);

    if (entry.vpn != miss.req.vpn[EntryVpnWidth-1:0]) begin
      fail($sformatf("%s answered for page %h", who, entry.vpn));
      return 1'b1;
    end
    if (entry.regime != alp_regime(miss.req.ctx)) begin
      fail($sformatf("%s answered in regime %s", who, entry.regime.name()));
    end

    // Walk answers are the walker's fill, hits come from held translations
    if (from_walk) begin
      walk_t source;
      fill_t expect_fill;
      fill_t got;
      if (!delivered.exists(serial)) begin
        fail($sformatf("%s answered by unknown walk %0d", who, serial));
        return 1'b1;
      end
      source = delivered[serial];
      expect_fill = source.fill;
      got = item.fill;
      expect_fill.epoch = '0;
      got.epoch = '0;
      if (got != expect_fill) fail({who, " fill differs from walk"});
      if (source.req.vpn != miss.req.vpn || kind_of(source.req.ctx) != miss.kind) begin
        fail({who, " merged into a walk of another page"});
      end
      if (writes(miss.req.access) && !writes(source.req.access)) begin
        fail({who, " store answered by a load walk"});
      end
      if (writes(
              miss.req.access
          ) && writes(
              source.req.access
          ) && !store_walk_serves(
              source.req.ctx, miss.req.ctx
          )) begin
        fail({who, " store merged into the walk of a store with another privilege or SUM"});
      end
      if (!ctrl.shared_ids && miss.kind != CtxBare && source.req.core != core_id_t'(core)) begin
        fail({who, " merged across cores with private IDs"});
      end
    end else begin
      if (miss.req.walk_required) fail({who, " walk-required hit"});
      if (fault) fail({who, " fault answered from the arrays"});
      found = 1'b0;
      foreach (held[index]) found |= held_answers(held[index], leaf, miss, entry, core);
      if (!found) begin
        fail($sformatf("%s hit ppn %h that the slice may not hold", who, entry.ppn));
      end
      hits_seen++;
    end

    // Translation against the page tables
    if (leaf == null) begin
      if (!fault) fail({who, " unmapped page answered"});
      return 1'b1;
    end
    if (leaf.fault) begin
      if (item.fill.fault.kind != FAULT_PAGE) begin
        fail({who, " expected a page fault"});
      end
      return 1'b1;
    end
    if (fault) begin
      fail({who, " unexpected fault"});
      return 1'b1;
    end
    found = 1'b0;
    for (int ver = 0; ver <= leaf.version; ver++) begin
      bit same;
      same = entry.ppn == leaf.ppn_of(miss.req.vpn, ver) && entry.tag_attr == leaf.tag_of(ver);
      same = same && entry.size == leaf.piece(ver) && entry.leaf_size == leaf.leaf_size;
      if (same && leaf.allowed(ver, cycle)) found = 1'b1;
    end
    if (!found) begin
      fail($sformatf("%s stale ppn %h, leaf %0d is at v%0d", who, entry.ppn, leaf.id, leaf.version
           ));
    end
    if (writes(
            miss.req.access
        ) && item.fill.store_fault.kind == FAULT_NONE && store_permitted(
            entry, miss.req.ctx
        )) begin
      bit dirty;
      case (entry.regime)
        REGIME_SINGLE: dirty = entry.vs_perm.d;
        REGIME_TWO: dirty = entry.vs_perm.d && entry.g_perm.d;
        REGIME_GONLY: dirty = entry.g_perm.d;
        default: dirty = 1'b1;
      endcase
      if (!dirty) begin
        fail({who, " store allowed by the leaf answered with D clear"});
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A fill popped from the L1's receive buffer
  function automatic void l1_receive(int core, l1_fill_t item);
    bit accept;
    l1_miss_t miss;
    if (item.waiters == '0) fail($sformatf("core %0d fill without waiters", core));
    for (int id = 0; id < MissIds; id++) begin
      if (item.waiters[id]) begin
        miss = l1[core][id];
        fills_taken[core][id]++;
        if (!miss.busy || miss.queued) begin
          fail($sformatf("core %0d fill for miss %0d that does not wait", core, id));
          continue;
        end
        accept = l1_accepts(item, miss);
        if (accept && !check_answer(core, id, item)) begin
          store_remisses++;
          l1[core][id].queued = 1'b1;
          send_queue[core].push_back(id);
        end else if (accept) begin
          latencies.push_back(last_latency - miss.link_at);
          l1[core][id].busy = 1'b0;
          answered++;
          last_answer = cycle;
        end else begin
          dropped++;
          l1[core][id].queued = 1'b1;
          l1[core][id].resends++;
          send_queue[core].push_back(id);
        end
      end
    end
  endfunction

  // Fill links: the L1 pops the buffer head, then the link delivers
  function automatic void step_fill_links();
    for (int core = 0; core < Cores; core++) begin
      if (fill_buffer[core].size() != 0 && !hold_pop[core] && $urandom_range(999) < pop_rate) begin
        l1_fill_t item;
        item = fill_buffer[core].pop_front();
        last_latency = fill_arrival[core].pop_front();
        fill_credit[core]++;
        l1_receive(core, item);
      end
      if (fill_valid[core] && fill_ready[core]) begin
        if (fill_credit[core] <= 0) fail($sformatf("fill link %0d transfer without credit", core));
        fill_credit[core]--;
        fill_buffer[core].push_back(fill[core]);
        fill_arrival[core].push_back(cycle + 1);
      end
      if (fill_credit[core] < 0 || fill_credit[core] > LinkDepth ||
          fill_buffer[core].size() > LinkDepth) begin
        fail($sformatf("fill link %0d credit %0d", core, fill_credit[core]));
      end
      drive_fill_ready[core] = fill_credit[core] > 0;
    end
  endfunction

  // Request links: transfer with the credit of this cycle, then return popped credit
  function automatic void step_request_links();
    for (int core = 0; core < Cores; core++) begin
      bit popped;
      popped = req_pop[core];
      if (first_cycle_check && core == 0) begin
        first_cycle_check = 1'b0;
        if (!popped) fail("lookup in the first cycle after reset not accepted");
      end
      if (popped) begin
        if (req_buffer[core].size() == 0) fail($sformatf("pop of empty link %0d", core));
        else void'(req_buffer[core].pop_front());
        pops_seen++;
      end
      if (req_credit[core] > 0 && send_queue[core].size() != 0) begin
        int id;
        miss_req_t item;
        id = send_queue[core].pop_front();
        item = l1[core][id].req;
        item.epoch = done_epoch;
        l1[core][id].req = item;
        l1[core][id].queued = 1'b0;
        l1[core][id].link_at = cycle;
        req_buffer[core].push_back(item);
        req_credit[core]--;
      end
      if (popped) req_credit[core]++;
      if (req_credit[core] < 0 || req_credit[core] > LinkDepth ||
          req_buffer[core].size() > LinkDepth) begin
        fail($sformatf("request link %0d credit %0d", core, req_credit[core]));
      end
      drive_req_valid[core] = req_buffer[core].size() != 0;
      drive_req[core] = req_buffer[core].size() != 0 ? req_buffer[core][0] : '0;
    end
  endfunction

  // Start new misses from the cores
  function automatic int pick_kind();
    if (ctx_choice >= 0) return ctx_choice;
    return $urandom_range(NumCtx - 1);
  endfunction

  function automatic bit start_miss(int core, int kind, vpn_t vpn, access_e access,
                                    bit walk_required);
    int first;
    int last;
    first = access == ACC_FETCH ? DtlbIds : 0;
    last  = access == ACC_FETCH ? MissIds - 1 : DtlbIds - 1;
    if (any_tlb) begin
      first = 0;
      last  = MissIds - 1;
    end
    for (int id = first; id <= last; id++) begin
      if (!l1[core][id].busy) begin
        miss_req_t item;
        item = '0;
        item.core = core_id_t'(core);
        item.miss_id = l1_miss_id_t'(id);
        item.vpn = vpn;
        item.access = (any_tlb && id >= DtlbIds) ? ACC_FETCH : access;
        item.walk_required = walk_required;
        item.ctx = make_ctx(kind, adue);
        if (kind != CtxBare) begin
          item.ctx.priv = miss_priv;
          item.ctx.sum = miss_sum;
          item.ctx.vs_sum = miss_vs_sum;
        end
        l1[core][id].busy = 1'b1;
        l1[core][id].queued = 1'b1;
        l1[core][id].req = item;
        l1[core][id].kind = kind;
        l1[core][id].sent_at = cycle;
        l1[core][id].resends = 0;
        send_queue[core].push_back(id);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void step_traffic();
    if (!generate_misses) return;
    for (int core = 0; core < Cores; core++) begin
      if (active_core[core] && $urandom_range(999) < new_rate) begin
        int kind;
        tb_leaf leaf;
        access_e access;
        bit walk_required;
        kind = pick_kind();
        leaf = world.pick_leaf(kind);
        if (hot_leaves > 0 && world.hot.size() != 0 && $urandom_range(99) < hot_leaves) begin
          tb_leaf candidate;
          candidate = world.leaves[world.hot[$urandom_range(world.hot.size()-1)]];
          if (pool_visible(candidate.pool, kind)) leaf = candidate;
        end
        access = ACC_LOAD;
        if ($urandom_range(99) < store_rate) access = $urandom_range(1) != 0 ? ACC_STORE : ACC_AMO;
        else if ($urandom_range(3) == 0) access = ACC_FETCH;
        walk_required = is_virtual(leaf.regime) && $urandom_range(99) < walk_required_rate;
        void'(start_miss(core, kind, world.pick_page(leaf), access, walk_required));
      end
    end
  endfunction

  // Walker: accept, read the page tables, answer in time order
  function automatic fill_t walk_fill(ref walk_t item);
    fill_t result;
    tb_leaf leaf;
    xlate_ctx_t ctx;
    vpn_t vpn;
    int version;
    bit store_ok;
    result = '0;
    ctx = item.req.ctx;
    vpn = item.req.vpn;
    leaf = world.find(item.kind, vpn);
    result.entry.regime = alp_regime(ctx);
    result.entry.asid = alp_asid(ctx);
    result.entry.vmid = ctx.virt ? ctx.hgatp_vmid : '0;
    result.entry.core = item.req.core;
    result.entry.vpn = vpn[EntryVpnWidth-1:0];
    result.gpa_vpn = vpn_t'(item.serial) << EntryVpnWidth;
    result.epoch = item.epoch;
    if (leaf == null) begin
      result.fault.kind = FAULT_PAGE;
      item.leaf_id = -1;
      return result;
    end
    version = leaf.version;
    item.leaf_id = leaf.id;
    item.version = version;
    result.entry.global_page = leaf.global_page;
    result.entry.size = leaf.piece(version);
    result.entry.leaf_size = leaf.leaf_size;
    result.entry.ppn = leaf.ppn_of(vpn, version);
    result.entry.vs_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: leaf.user, d: 1'b0};
    result.entry.g_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, d: 1'b0};

    // Set D only for a store that the leaf allows to the walking request
    store_ok = writes(item.req.access) && store_permitted(result.entry, ctx);
    if (store_ok && adue) begin
      if (leaf.regime != REGIME_GONLY) leaf.vs_d = 1'b1;
      if (is_virtual(leaf.regime)) leaf.g_d = 1'b1;
    end
    result.entry.vs_perm.d = leaf.vs_d;
    result.entry.g_perm.d  = leaf.g_d;
    result.entry.tag_attr  = leaf.tag_of(version);
    // Map a virtual leaf through a G-stage leaf of the same size
    if (is_virtual(leaf.regime)) begin
      result.gpa_vpn[EntryVpnWidth-1:0] = leaf.gpa_of(vpn) [EntryVpnWidth-1:0];
      result.g_leaf_512g = leaf.leaf_size == SIZE_512G;
    end
    if (leaf.fault) result.fault.kind = FAULT_PAGE;
    if (store_ok && !adue) begin
      bit dirty;
      case (leaf.regime)
        REGIME_SINGLE: dirty = leaf.vs_d;
        REGIME_TWO: dirty = leaf.vs_d && leaf.g_d;
        REGIME_GONLY: dirty = leaf.g_d;
        default: dirty = 1'b1;
      endcase
      if (!dirty) result.store_fault.kind = FAULT_PAGE;
    end
    return result;
  endfunction

  function automatic epoch_t walker_epoch();
    return op_active ? current.op.epoch : done_epoch;
  endfunction

  function automatic void walk_timing(ref walk_t item);
    item.read_at = cycle + longint'($urandom_range(walk_min, walk_max)) / 2;
    item.done_at = item.read_at + longint'($urandom_range(walk_min, walk_max)) / 2 + 1;
  endfunction

  function automatic void deliver(walk_t item);
    tb_leaf leaf;
    held_t record;
    bit keep;
    delivered[item.serial] = item;
    if (item.fill.fault.kind != FAULT_NONE || item.leaf_id < 0) return;
    leaf = world.leaves[item.leaf_id];
    record.leaf_id = item.leaf_id;
    record.version = item.version;
    record.piece = item.fill.entry.size;
    record.piece_base = align(item.req.vpn, record.piece);
    if (record.piece_base < leaf.base) record.piece_base = leaf.base;
    record.regime = item.fill.entry.regime;
    record.global_page = item.fill.entry.global_page;
    record.asid = item.fill.entry.asid;
    record.vmid = item.fill.entry.vmid;
    record.core = item.fill.entry.core;
    record.epoch = item.fill.epoch;

    // Drop what the slice must refuse on receipt
    keep = !epoch_stale(done_epoch, record.epoch);
    foreach (history[index]) begin
      bit newer;
      newer = epoch_after(history[index].epoch, record.epoch);
      if (newer && covers(history[index], record, leaf)) keep = 1'b0;
    end
    if (op_active && epoch_after(current.op.epoch, record.epoch)) begin
      if (covers(current.op, record, leaf)) keep = 1'b0;
    end
    if (keep) held.push_back(record);
  endfunction

  function automatic void step_walker();
    if (presenting && wfill_valid && wfill_ready) begin
      deliver(presented);
      presenting = 1'b0;
    end

    if (walk_valid && walk_ready) begin
      walk_t item;
      walk_requests++;
      walks_seen++;
      walk_order.push_back(walk);
      if (walk.slice != SliceId) fail("walk request names another slice");
      foreach (walks[index]) begin
        if (walks[index].req.miss_id == walk.miss_id) fail("second walk for one miss entry");
      end
      if (presenting && presented.req.miss_id == walk.miss_id) begin
        fail("walk for a miss entry whose fill is on the way");
      end
      item = '{default: 0};
      item.serial = next_serial;
      next_serial = next_serial == 16383 ? 1 : next_serial + 1;
      item.req = walk;
      item.kind = kind_of(walk.ctx);
      item.refresh = refresh_mode < 0 ? $urandom_range(1) != 0 : refresh_mode != 0;
      item.epoch = walker_epoch();
      walk_timing(item);
      walks.push_back(item);
    end

    foreach (walks[index]) begin
      if (!walks[index].has_read && walks[index].read_at <= cycle) begin
        walk_t item;
        item = walks[index];
        item.fill = walk_fill(item);
        item.has_read = 1'b1;
        walks[index] = item;
      end
    end

    if (!presenting && !hold_walks) begin
      int best;
      best = -1;
      foreach (walks[index]) begin
        if (walks[index].has_read && walks[index].done_at <= cycle &&
            (best < 0 || walks[index].done_at < walks[best].done_at)) begin
          best = index;
        end
      end
      if (best >= 0) begin
        presented = walks[best];
        presented.fill.epoch = presented.epoch;
        walks.delete(best);
        presenting = 1'b1;
      end
    end

    drive_wfill_valid = presenting;
    if (presenting) begin
      walk_rsp_t rsp;
      rsp.slice = SliceId;
      rsp.miss_id = presented.req.miss_id;
      rsp.core = presented.req.core;
      rsp.vpn = presented.req.vpn;
      rsp.fill = presented.fill;
      drive_wfill = rsp;
    end
    drive_walk_ready = $urandom_range(999) < walk_ready_rate;
  endfunction

  // Apply an operation to the walks in flight as it starts
  function automatic void walker_apply(inv_t op);
    foreach (walks[index]) begin
      walk_t item;
      transit_t moving;
      bit has_leaf;
      item = walks[index];
      if (item.has_read && item.done_at <= cycle) continue;
      has_leaf = item.has_read && item.fill.fault.kind == FAULT_NONE;
      moving   = transit_of(item.req.ctx, item.req.vpn, has_leaf, item.fill.entry);
      if (item.has_read && overlaps(op, moving)) begin
        item.has_read = 1'b0;
        walk_timing(item);
        if (item.refresh) item.epoch = op.epoch;
      end else if (item.refresh) begin
        item.epoch = op.epoch;
      end
      walks[index] = item;
    end
  endfunction

  // Invalidation controller
  function automatic void step_controller();
    if (inv_ack) begin
      if (!op_active) fail("acknowledgment without an operation");
      else begin
        tb_leaf leaf;
        held_t  kept [$];
        ack_latency = cycle - op_started + 1;
        if (ack_latency > max_ack_latency) max_ack_latency = ack_latency;
        op_active  = 1'b0;
        done_epoch = current.op.epoch;
        ops_done++;
        if (current.leaf_id >= 0) begin
          leaf = world.leaves[current.leaf_id];
          leaf.revoked_at[current.version] = cycle + 1;
        end
        foreach (held[index]) begin
          bit newer;
          leaf  = world.leaves[held[index].leaf_id];
          newer = epoch_after(current.op.epoch, held[index].epoch);
          if (!(newer && covers(current.op, held[index], leaf))) begin
            kept.push_back(held[index]);
          end
        end
        held = kept;
        history.push_back(current.op);
        if (history.size() > HistoryKept) void'(history.pop_front());
        op_gap = $urandom_range(1, 3);
        drive_inv_valid = 1'b0;
        drive_epoch = done_epoch;
      end
    end else if (!op_active) begin
      if (op_gap > 0) op_gap--;
      else if (op_queue.size() != 0) begin
        current = op_queue.pop_front();
        current.op.epoch = done_epoch + 1'b1;
        op_active = 1'b1;
        op_started = cycle + 1;
        walker_apply(current.op);
        drive_inv_valid = 1'b1;
        drive_inv = current.op;
      end
    end
  endfunction

  // Operations: a changed leaf and the operation that covers it, or any operation
  function automatic inv_t covering_op(tb_leaf leaf);
    inv_t op;
    int   form;
    op = '0;
    op.global_op = $urandom_range(1) != 0;
    op.core = core_id_t'($urandom_range(Cores - 1));
    op.vpn = leaf.base + vpn_t'($urandom_range((leaf.pages() > 64 ? 64 : leaf.pages()) - 1));
    op.hpa_first = leaf.ppn_of(leaf.base, leaf.version);
    op.hpa_last = op.hpa_first + ppn_t'(leaf.pages()) - 1'b1;
    form = $urandom_range(3);
    if (form == 3 || leaf.regime == REGIME_BARE) begin
      op.op = INV_TAG_POLICY;
      return op;
    end
    case (leaf.regime)
      REGIME_SINGLE: begin
        op.op = INV_SFENCE_VMA;
        op.addr_valid = form != 2;
        op.asid_valid = !leaf.global_page && form != 1 && $urandom_range(1) != 0;
        op.asid = leaf.asid;
      end
      REGIME_TWO: begin
        op.op = form == 2 ? INV_HFENCE_GVMA : INV_HFENCE_VVMA;
        op.vmid_valid = op.op == INV_HFENCE_VVMA || $urandom_range(1) != 0;
        op.vmid = leaf.vmid;
        op.addr_valid = form == 0 || (op.op == INV_HFENCE_GVMA && $urandom_range(1) != 0);
        op.asid_valid = op.op == INV_HFENCE_VVMA && $urandom_range(1) != 0;
        op.asid = leaf.asid;
        if (op.op == INV_HFENCE_GVMA) op.vpn = leaf.gpa_of(op.vpn);
      end
      default: begin
        op.op = INV_HFENCE_GVMA;
        op.vmid_valid = $urandom_range(1) != 0;
        op.vmid = leaf.vmid;
        op.addr_valid = form == 0;
      end
    endcase
    return op;
  endfunction

  function automatic inv_t random_op();
    inv_t op;
    tb_leaf leaf;
    int range_kind;
    op = '0;
    leaf = world.leaves[$urandom_range(world.leaves.size()-1)];
    op.op = inv_op_e'($urandom_range(3));
    op.global_op = $urandom_range(1) != 0;
    op.core = core_id_t'($urandom_range(Cores - 1));
    op.addr_valid = $urandom_range(1) != 0;
    op.vpn = world.pick_page(leaf);
    op.asid_valid = $urandom_range(1) != 0;
    op.asid = 16'($urandom_range(1, 2));
    op.vmid_valid = op.op == INV_HFENCE_VVMA || $urandom_range(1) != 0;
    op.vmid = $urandom_range(1) != 0 ? VmidA : VmidB;
    range_kind = $urandom_range(3);
    case (range_kind)
      0: begin
        op.hpa_first = '0;
        op.hpa_last  = '1;
      end
      1: begin
        op.hpa_first = ppn_t'(1) << 40;
        op.hpa_last  = op.hpa_first + (ppn_t'(1) << 30);
      end
      default: begin
        op.hpa_first = leaf.ppn_of(leaf.base, leaf.version);
        op.hpa_last  = op.hpa_first + ppn_t'(leaf.pages()) - 1'b1;
      end
    endcase
    return op;
  endfunction

  function automatic void queue_change(tb_leaf leaf);
    op_item_t item;
    item.op = covering_op(leaf);
    item.leaf_id = leaf.id;
    item.version = leaf.version;
    leaf.version++;
    leaf.vs_d = $urandom_range(1) != 0;
    leaf.g_d  = $urandom_range(3) != 0;
    op_queue.push_back(item);
  endfunction

  function automatic void queue_op(inv_t op);
    op_item_t item;
    item.op = op;
    item.leaf_id = -1;
    item.version = 0;
    op_queue.push_back(item);
  endfunction

  function automatic void step_ops();
    if (op_rate == 0 || op_queue.size() >= 2 || $urandom_range(9999) >= op_rate) return;
    if ($urandom_range(9) < 7) begin
      tb_leaf leaf;
      leaf = world.leaves[$urandom_range(world.leaves.size()-1)];
      if (!leaf.fault) queue_change(leaf);
    end else begin
      queue_op(random_op());
    end
  endfunction

  // Step the whole environment once per clock
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int core = 0; core < Cores; core++) begin
        if (req_pop[core] || fill_valid[core]) fail("link active in reset");
      end
      if (walk_valid || wfill_ready || inv_ack) fail("port active in reset");
    end else begin
      step_controller();
      step_fill_links();
      step_request_links();
      step_walker();
      step_traffic();
      step_ops();
      if (op_active && cycle - op_started > 4000) fail("operation not acknowledged");
    end
    cycle <= cycle + 1;
  end

  // Change inputs at the falling edge, clear of the sampling point
  always @(negedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < Cores; core++) begin
        req_valid[core]  = drive_req_valid[core];
        req[core]        = drive_req[core];
        fill_ready[core] = drive_fill_ready[core];
      end
      walk_ready = drive_walk_ready;
      wfill_valid = drive_wfill_valid;
      wfill = drive_wfill;
      inv_valid = drive_inv_valid;
      inv = drive_inv;
      epoch = drive_epoch;
    end
  end

  // Count events inside the slice to show what the tests reach
  typedef enum int {
    CovWayHit,
    CovSuperHit,
    CovForwardHit,
    CovForward,
    CovInstall,
    CovDuplicate,
    CovDropOnReceipt,
    CovTooOld,
    CovWriteAbort,
    CovPark,
    CovRetry,
    CovMergeBehind,
    CovMulticast,
    CovSweepThrottled,
    CovFillSpaceFull,
    CovFlash,
    CovSetRead,
    CovEvents
  } cov_e;

  longint coverage[CovEvents];

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.s3_usable && !dut.forward_hit && !dut.super_live) coverage[CovWayHit]++;
      if (dut.s3_usable && !dut.forward_hit && dut.super_live) coverage[CovSuperHit]++;
      if (dut.s3_usable && dut.forward_hit) coverage[CovForwardHit]++;
      if (dut.forward_capture) coverage[CovForward]++;
      if (dut.install_commit) coverage[CovInstall]++;
      if (dut.install_commit && dut.duplicate_super != '0) coverage[CovDuplicate]++;
      for (int way = 0; way < Cfg.L2Ways; way++) begin
        if (dut.install_commit && dut.duplicate_way[way]) coverage[CovDuplicate]++;
      end
      if (dut.rewalk && !dut.install_s3) coverage[CovDropOnReceipt]++;
      if (dut.rewalk && !dut.install_s3 && epoch_stale(epoch, dut.u_fill.rsp_q.fill.epoch)) begin
        coverage[CovTooOld]++;
      end
      if (dut.install_s3 && dut.install_abort) coverage[CovWriteAbort]++;
      if (dut.u_miss.park) coverage[CovPark]++;
      if (dut.retry_grant) coverage[CovRetry]++;
      if (dut.u_miss.merge && dut.s4_same_as_last_q) coverage[CovMergeBehind]++;
      if (dut.free) begin
        int cores_waiting;
        cores_waiting = 0;
        for (int core = 0; core < Cores; core++) begin
          cores_waiting += dut.waiters[dut.free_index][core] != '0;
        end
        if (cores_waiting > 1) coverage[CovMulticast]++;
      end
      if (dut.u_inv.want && dut.u_inv.sweep && !dut.u_inv.throttle_ok && dut.others_waiting) begin
        coverage[CovSweepThrottled]++;
      end
      for (int core = 0; core < Cores; core++) begin
        if (req_valid[core] && !dut.fill_space[core]) coverage[CovFillSpaceFull]++;
      end
      if (dut.inv_flash) coverage[CovFlash]++;
      if (dut.inv_read_grant) coverage[CovSetRead]++;
    end
  end

  // Cycles in which one L1 miss is named by two valid slice miss entries
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < Cores; core++) begin
        for (int id = 0; id < MissIds; id++) begin
          int holders;
          holders = 0;
          for (int entry = 0; entry < Cfg.SliceMissEntries; entry++) begin
            holders += dut.u_miss.valid_q[entry] && dut.u_miss.waiters_q[entry][core][id];
          end
          if (holders > 1) double_held++;
        end
      end
    end
  end

  function automatic void report_coverage();
    string line;
    line = "coverage:";
    for (int index = 0; index < CovEvents; index++) begin
      cov_e event_kind;
      event_kind = cov_e'(index);
      line = {line, $sformatf(" %s %0d", event_kind.name(), coverage[index])};
    end
    $display("%s", line);
  endfunction

  // Helpers for the tests
  task automatic clocks(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic int outstanding();
    int count;
    count = 0;
    for (int core = 0; core < Cores; core++) begin
      for (int id = 0; id < MissIds; id++) count += l1[core][id].busy;
    end
    return count;
  endfunction

  task automatic drain(string phase);
    longint start;
    generate_misses = 1'b0;
    op_rate = 0;
    hold_walks = 1'b0;
    for (int core = 0; core < Cores; core++) hold_pop[core] = 1'b0;
    start = cycle;
    while (outstanding() != 0 || op_active || op_queue.size() != 0 || walks.size() != 0 ||
           presenting) begin
      clocks(1);
      if (cycle - last_answer > longint'(IdleLimit)) begin
        $display("FAIL: %s did not drain, %0d misses waiting", phase, outstanding());
        $fatal(1, "drain");
      end
    end
    $display("%s: drained in %0d cycles", phase, cycle - start);
  endtask

  task automatic set_defaults();
    new_rate = 300;
    pop_rate = 900;
    walk_ready_rate = 800;
    walk_min = 6;
    walk_max = 60;
    store_rate = 20;
    walk_required_rate = 5;
    op_rate = 0;
    hot_leaves = 0;
    adue = 1'b1;
    generate_misses = 1'b0;
    hold_walks = 1'b0;
    ctx_choice = -1;
    miss_priv = PRIV_S;
    miss_sum = 1'b0;
    miss_vs_sum = 1'b0;
    ctrl = '0;
    ctrl.shared_ids = 1'b1;
    for (int core = 0; core < Cores; core++) begin
      hold_pop[core] = 1'b0;
      active_core[core] = 1'b1;
    end
  endtask

  task automatic apply_reset(int length);
    rst_n = 1'b0;
    drive_idle();
    clocks(length);
    models_reset();
    rst_n = 1'b1;
  endtask

  // A page and the walk that installs it, waiting for the answer
  task automatic install(int core, int kind, vpn_t vpn);
    longint start;
    void'(start_miss(core, kind, vpn, ACC_LOAD, 1'b0));
    start = cycle;
    while (outstanding() != 0) begin
      clocks(1);
      if (cycle - start > 5000) begin
        $display("FAIL: install of %h not answered", vpn);
        $fatal(1, "install");
      end
    end
  endtask

  `include "slice_tests.svh"

  // Reset rule of the outputs
  logic outputs_quiet;
  logic outputs_known;

  always_comb begin
    outputs_quiet = {walk_valid, inv_ack, hit_event, miss_event} === 4'b0000;
    outputs_known = !$isunknown({walk_valid, wfill_ready, inv_ack, hit_event, miss_event});
    for (int core = 0; core < Cores; core++) begin
      outputs_quiet &= {req_pop[core], fill_valid[core]} === 2'b00;
      outputs_known &= !$isunknown({req_pop[core], fill_valid[core]});
    end
  end

  alp_reset_check #(
      .Name("L2 slice")
  ) u_reset_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .quiet_i(outputs_quiet),
      .known_i(outputs_known)
  );

endmodule
