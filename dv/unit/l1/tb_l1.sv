// L1 front-end unit testbench
`ifndef L1_TB_SLICES
`define L1_TB_SLICES 4
`endif
`ifndef L1_TB_DTLB
`define L1_TB_DTLB 48
`endif
`ifndef L1_TB_WAITS
`define L1_TB_WAITS 16
`endif
`ifndef L1_TB_JOBS
`define L1_TB_JOBS 2500
`endif

module tb_l1;
  import alp_pkg::*;
  import l1_tb_pkg::*;

  localparam alp_cfg_t Cfg = '{
      NumCores: 8,
      NumSlices: `L1_TB_SLICES,
      NumWalkers: 16,
      DtlbEntries: `L1_TB_DTLB,
      ItlbEntries: 32,
      L1MissEntries: L1MissPerTlb,
      RespWaitEntries: `L1_TB_WAITS,
      L2Sets: 128,
      L2Ways: 4,
      SuperEntries: 32,
      SliceMissEntries: 8,
      VsNonLeafEntries: 32,
      GNonLeafEntries: 32,
      GLeafEntries: 128,
      TagContexts: 8,
      TagCacheEntries: 64,
      AxiIds: 32,
      LinkDepth: 2,
      InvHistory: 4,
      FenceQueueDepth: 4,
      CmdQueueDepth: 4
  };
  localparam core_id_t CoreId = 3'd2;
  localparam int Ports = DtlbLookupPorts + ItlbLookupPorts;
  localparam int ItlbPort = DtlbLookupPorts;
  localparam int Slices = Cfg.NumSlices;
  localparam int LinkSlots = Cfg.LinkDepth;
  localparam longint Watchdog = 400000;

  // Clock, reset and cycle count
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Device under test
  ctrl_t ctrl;
  logic dtlb_req_valid[DtlbLookupPorts];
  lookup_req_t dtlb_req[DtlbLookupPorts];
  logic dtlb_req_ready[DtlbLookupPorts];
  logic dtlb_rsp_valid[DtlbLookupPorts];
  lookup_rsp_t dtlb_rsp[DtlbLookupPorts];
  logic itlb_req_valid[ItlbLookupPorts];
  lookup_req_t itlb_req[ItlbLookupPorts];
  logic itlb_req_ready[ItlbLookupPorts];
  logic itlb_rsp_valid[ItlbLookupPorts];
  lookup_rsp_t itlb_rsp[ItlbLookupPorts];
  logic miss_valid[Slices];
  miss_req_t miss[Slices];
  logic miss_ready[Slices];
  logic fill_valid[Slices];
  l1_fill_t fill[Slices];
  logic fill_pop[Slices];
  logic inv_valid;
  inv_t inv;
  logic inv_ack;
  epoch_t epoch;
  logic [1:0] dtlb_hits;
  logic [1:0] dtlb_misses;
  logic itlb_hit;
  logic itlb_miss;
  logic starving;
  logic starve_hold = 1'b0;

  alp_core_front #(
      .Cfg(Cfg),
      .CoreId(CoreId)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .ctrl_i(ctrl),
      .dtlb_req_valid_i(dtlb_req_valid),
      .dtlb_req_i(dtlb_req),
      .dtlb_req_ready_o(dtlb_req_ready),
      .dtlb_rsp_valid_o(dtlb_rsp_valid),
      .dtlb_rsp_o(dtlb_rsp),
      .itlb_req_valid_i(itlb_req_valid),
      .itlb_req_i(itlb_req),
      .itlb_req_ready_o(itlb_req_ready),
      .itlb_rsp_valid_o(itlb_rsp_valid),
      .itlb_rsp_o(itlb_rsp),
      .miss_valid_o(miss_valid),
      .miss_o(miss),
      .miss_ready_i(miss_ready),
      .fill_valid_i(fill_valid),
      .fill_i(fill),
      .fill_pop_o(fill_pop),
      .inv_valid_i(inv_valid),
      .inv_i(inv),
      .inv_ack_o(inv_ack),
      .epoch_i(epoch),
      .dtlb_hits_o(dtlb_hits),
      .dtlb_misses_o(dtlb_misses),
      .itlb_hit_o(itlb_hit),
      .itlb_miss_o(itlb_miss),
      .starving_o(starving),
      .starve_hold_i(starve_hold)
  );

  // World snapshots: the page tables as software left them at each change
  l1_world snaps[$];
  longint  born [$];
  longint  dead [$];

  function automatic l1_world world();
    return snaps[snaps.size()-1];
  endfunction

  // Start a new snapshot; the old one dies when the covering operation completes
  function automatic l1_world change_world();
    l1_world next;
    next = world().copy();
    snaps.push_back(next);
    born.push_back(cycle);
    dead.push_back(64'h7fff_ffff_ffff_ffff);
    return next;
  endfunction

  int pending_dead[$];

  // Lookup jobs and outstanding requests
  typedef struct {
    lookup_req_t req;
    int ctx;
    perm_mode_t mode;
    int gap;
  } job_t;

  typedef struct {
    job_t job;
    int port;
    longint accepted;
  } outstanding_t;

  job_t port_queue[Ports][$];
  outstanding_t outstanding[int];
  int tag_next;
  int accepted_count;
  int answered_count;
  int error_count;
  longint last_accept[Ports];
  longint last_latency[Ports];
  int gap_left[Ports];

  // Slice model state
  typedef struct {
    int slice;
    vpn_t vpn;
    xlate_ctx_t walk_ctx;
    int ctx;
    perm_mode_t mode;
    miss_req_t first;
    bit store;
    bit walk_required;
    bit array_hit;
    l1_miss_mask_t waiters;
    longint ready_at;
  } walk_t;

  miss_req_t req_queue[Slices][$];
  l1_fill_t fill_queue[Slices][$];
  walk_t walks[$];
  bit id_out[L1MissMaskWidth];
  int slice_min_delay;
  int slice_max_delay;
  int array_hit_percent;
  int take_percent;
  int miss_count;
  int max_dtlb_out;
  int max_itlb_out;
  int misses_of_page[longint];
  longint first_store_miss[longint];
  longint first_fill_pop[longint];
  longint unsigned id_page[L1MissMaskWidth];
  longint id_freed[L1MissMaskWidth];
  int reuse_gap[$];
  int fill_pops;
  int store_misses_of_page[longint];
  int walk_required_misses;

  // Misses, fills and answers as the store tests read them
  typedef struct {
    longint at;
    miss_req_t miss;
  } sent_miss_t;

  typedef struct {
    longint at;
    longint unsigned page;
    bit dirty;
  } popped_fill_t;

  sent_miss_t sent_log[$];
  popped_fill_t fill_log[$];
  longint answer_cycle[int];

  // Stale fill injection
  bit poison_armed;
  vpn_t poison_vpn;
  epoch_t poison_epoch;
  int poison_delay;
  int poison_sent;

  // Invalidation channel state
  epoch_t epoch_count;
  int ack_count;

  // Event counts
  int hit_events;
  int miss_events;

  function automatic xlate_ctx_t walk_ctx_of(xlate_ctx_t ctx);
    xlate_ctx_t masked;
    masked = ctx;
    masked.priv = (ctx.priv == PRIV_M) ? PRIV_M : PRIV_S;
    masked.sum = 0;
    masked.mxr = 0;
    masked.vs_sum = 0;
    masked.vs_mxr = 0;
    return masked;
  endfunction

  function automatic int ctx_id_of(xlate_ctx_t ctx);
    l1_world current;
    current = world();
    for (int id = 0; id < NumCtx; id++) begin
      xlate_ctx_t base;
      base = current.base_ctx[id];
      if (alp_regime(
              ctx
          ) == alp_regime(
              base
          ) && ctx.satp_mode == base.satp_mode && ctx.satp_asid == base.satp_asid &&
              ctx.vsatp_mode == base.vsatp_mode && ctx.hgatp_vmid == base.hgatp_vmid &&
              ctx.virt == base.virt) begin
        return id;
      end
    end
    return -1;
  endfunction

  function automatic perm_mode_t mode_of(xlate_ctx_t ctx);
    perm_mode_t mode;
    mode.priv = ctx.priv;
    mode.sum = ctx.sum;
    mode.mxr = ctx.mxr;
    mode.vs_sum = ctx.vs_sum;
    mode.vs_mxr = ctx.vs_mxr;
    return mode;
  endfunction

  // A store walk sets D only where the leaf allows the store that started it, so it serves
  // a joining store only if no value of the leaf's U bit allows the joining store alone
  function automatic bit user_bit_allows(perm_mode_t mode, regime_e regime, bit user_page);
    bit sum;
    sum = (regime == REGIME_TWO) ? mode.vs_sum : mode.sum;
    return (mode.priv == PRIV_U) ? user_page : (!user_page || sum);
  endfunction

  function automatic bit walk_serves_store(perm_mode_t walked, perm_mode_t joining,
                                           regime_e regime);
    if (regime != REGIME_SINGLE && regime != REGIME_TWO) return 1;
    for (int user_page = 0; user_page < 2; user_page++) begin
      if (user_bit_allows(joining, regime, user_page) && !user_bit_allows(walked, regime, user_page)) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic longint unsigned page_key(int ctx, vpn_t vpn);
    return 64'({8'(ctx), vpn});
  endfunction

  // Check a response against the snapshots alive when it is given: an old
  // translation is accepted only while the operation covering it is in flight
  function automatic void check_response(int port, lookup_rsp_t rsp);
    outstanding_t entry;
    bit matched;
    lookup_rsp_t expected;
    lookup_rsp_t first_expected;
    if (!outstanding.exists(int'(rsp.tag))) begin
      $error("[%0d] port %0d: response for tag %0d that is not outstanding", cycle, port, rsp.tag);
      error_count++;
      return;
    end
    entry = outstanding[int'(rsp.tag)];
    if (entry.port != port) begin
      $error("[%0d] tag %0d answered on port %0d, asked on %0d", cycle, rsp.tag, port, entry.port);
      error_count++;
    end
    last_latency[port] = cycle - entry.accepted;
    matched = 0;
    first_expected = world().expected_response(entry.job.ctx, entry.job.req, entry.job.mode);
    for (int index = snaps.size() - 1; index >= 0; index--) begin
      if (born[index] <= cycle && dead[index] > cycle) begin
        expected = snaps[index].expected_response(entry.job.ctx, entry.job.req, entry.job.mode);
        if (same_response(expected, rsp)) matched = 1;
      end
    end
    if (!matched) begin
      $error(
          "[%0d] port %0d tag %0d ctx %0d va %h access %0d priv %0d: got fault %0b cause %0d pa %h gpa %h, expected fault %0b cause %0d pa %h gpa %h",
          cycle, port, rsp.tag, entry.job.ctx, entry.job.req.vaddr, entry.job.req.access,
          entry.job.mode.priv, rsp.fault, rsp.cause, rsp.paddr, rsp.gpa, first_expected.fault,
          first_expected.cause, first_expected.paddr, first_expected.gpa);
      error_count++;
    end
    outstanding.delete(int'(rsp.tag));
    answer_cycle[int'(rsp.tag)] = cycle;
    answered_count++;
  endfunction

  function automatic bit same_response(lookup_rsp_t expected, lookup_rsp_t got);
    if (expected.fault != got.fault) return 0;
    if (expected.fault) begin
      if (expected.cause != got.cause || expected.tval != got.tval) return 0;
      if (expected.cause inside {CAUSE_FETCH_GUEST, CAUSE_LOAD_GUEST, CAUSE_STORE_GUEST}) begin
        return expected.gpa == got.gpa && expected.implicit == got.implicit &&
            expected.implicit_write == got.implicit_write;
      end
      return 1;
    end
    return expected.paddr == got.paddr && expected.pbmt == got.pbmt &&
        expected.tag_attr == got.tag_attr;
  endfunction

  // Build the fill of a finished walk
  function automatic l1_fill_t make_fill(walk_t walk);
    l1_fill_t result;
    result.waiters = walk.waiters;
    result.fill = world().walk(walk.ctx, walk.first, walk.mode, CoreId, epoch_count);
    if (walk.array_hit) result.fill.gpa_vpn = vpn_t'({$urandom(), $urandom()});
    return result;
  endfunction

  // A fill the L1 must refuse, with a translation that no snapshot has
  function automatic l1_fill_t make_poison(walk_t walk);
    l1_fill_t result;
    result = make_fill(walk);
    result.fill.epoch = poison_epoch;
    result.fill.fault.kind = FAULT_NONE;
    result.fill.entry.ppn = ppn_t'(44'h0ba_dba_d00_000 | 44'($urandom_range(0, 4095)));
    result.fill.entry.size = SIZE_4K;
    result.fill.entry.vs_perm = '1;
    result.fill.entry.g_perm = '1;
    return result;
  endfunction

  // Take a miss into the slice model, merging as a slice would
  // Record a miss as it crosses the request link
  function automatic void link_receive(miss_req_t request);
    longint unsigned key;
    if (id_out[request.miss_id]) begin
      $error("[%0d] miss id %0d sent while outstanding", cycle, request.miss_id);
      error_count++;
    end
    id_out[request.miss_id] = 1;
    miss_count++;
    if (request.walk_required) walk_required_misses++;
    key = page_key(ctx_id_of(request.ctx), request.vpn);
    if (misses_of_page.exists(key)) misses_of_page[key]++;
    else misses_of_page[key] = 1;
    if (is_store(request.access)) begin
      if (store_misses_of_page.exists(key)) store_misses_of_page[key]++;
      else store_misses_of_page[key] = 1;
      if (!first_store_miss.exists(key)) first_store_miss[key] = cycle;
    end
    id_page[request.miss_id] = key;
    sent_log.push_back('{at: cycle, miss: request});
    if (id_freed[request.miss_id] > 0) reuse_gap.push_back(int'(cycle - id_freed[request.miss_id]));
    id_freed[request.miss_id] = 0;
  endfunction

  function automatic void slice_receive(int slice, miss_req_t request);
    bit merged;
    walk_t walk;
    merged = 0;
    foreach (walks[index]) begin
      if (!merged && walks[index].slice == slice && walks[index].vpn == request.vpn &&
          walks[index].walk_ctx == walk_ctx_of(
              request.ctx
          ) && (!is_store(
              request.access
          ) || (walks[index].store && walk_serves_store(
              walks[index].mode, mode_of(request.ctx), alp_regime(request.ctx)
          ))) && (!request.walk_required || !walks[index].array_hit)) begin
        walks[index].waiters[request.miss_id] = 1'b1;
        merged = 1;
      end
    end
    if (merged) return;
    walk.slice = slice;
    walk.vpn = request.vpn;
    walk.walk_ctx = walk_ctx_of(request.ctx);
    walk.ctx = ctx_id_of(request.ctx);
    walk.mode = mode_of(request.ctx);
    walk.first = request;
    walk.store = is_store(request.access);
    walk.walk_required = request.walk_required;
    walk.array_hit = !request.walk_required && alp_regime(request.ctx) == REGIME_TWO &&
        $urandom_range(0, 99) < array_hit_percent;
    walk.waiters = '0;
    walk.waiters[request.miss_id] = 1'b1;
    walk.ready_at = cycle + longint'($urandom_range(slice_min_delay, slice_max_delay));
    if (walk.ctx < 0) begin
      $error("[%0d] miss with an unknown context", cycle);
      error_count++;
      walk.ctx = 0;
    end
    walks.push_back(walk);
  endfunction

  // Random choice of a bit
  function automatic bit coin();
    return $urandom_range(0, 1) == 1;
  endfunction

  // Next lookup of a port, after its gap
  function automatic void drive_port(int port);
    job_t job;
    if (port_queue[port].size() == 0) begin
      set_port_valid(port, 0, '0);
      return;
    end
    job = port_queue[port][0];
    if (gap_left[port] > 0) begin
      gap_left[port]--;
      set_port_valid(port, 0, '0);
      return;
    end
    set_port_valid(port, 1, job.req);
  endfunction

  function automatic void set_port_valid(int port, bit valid, lookup_req_t req);
    if (port < ItlbPort) begin
      dtlb_req_valid[port] <= valid;
      if (valid) dtlb_req[port] <= req;
    end else begin
      itlb_req_valid[port-ItlbPort] <= valid;
      if (valid) itlb_req[port-ItlbPort] <= req;
    end
  endfunction

  function automatic bit port_valid(int port);
    return (port < ItlbPort) ? dtlb_req_valid[port] : itlb_req_valid[port-ItlbPort];
  endfunction

  function automatic bit port_ready(int port);
    return (port < ItlbPort) ? dtlb_req_ready[port] : itlb_req_ready[port-ItlbPort];
  endfunction

  // Everything the environment does at a clock edge
  always @(posedge clk) begin
    // Lookups accepted and answered
    for (int port = 0; port < Ports; port++) begin
      if (rst_n && port_valid(port) && port_ready(port)) begin
        outstanding_t entry;
        entry.job = port_queue[port].pop_front();
        entry.port = port;
        entry.accepted = cycle;
        outstanding[int'(entry.job.req.tag)] = entry;
        last_accept[port] = cycle;
        accepted_count++;
        if (port_queue[port].size() > 0) gap_left[port] = port_queue[port][0].gap;
      end
    end
    if (rst_n) begin
      for (int port = 0; port < DtlbLookupPorts; port++) begin
        if (dtlb_rsp_valid[port]) check_response(port, dtlb_rsp[port]);
      end
      if (itlb_rsp_valid[0]) check_response(ItlbPort, itlb_rsp[0]);
      hit_events += int'(dtlb_hits[0]) + int'(dtlb_hits[1]) + int'(itlb_hit);
      miss_events += int'(dtlb_misses[0]) + int'(dtlb_misses[1]) + int'(itlb_miss);
    end

    // Request links: pop into the slice model, then take the transfer
    for (int slice = 0; slice < Slices; slice++) begin
      if (req_queue[slice].size() > 0 && $urandom_range(0, 99) < take_percent) begin
        slice_receive(slice, req_queue[slice].pop_front());
      end
      if (rst_n && miss_valid[slice] && miss_ready[slice]) begin
        req_queue[slice].push_back(miss[slice]);
        link_receive(miss[slice]);
        if (alp_slice_of(miss[slice].vpn, Slices) != slice_id_t'(slice)) begin
          $error("[%0d] miss on link %0d belongs to slice %0d", cycle, slice, alp_slice_of(
                 miss[slice].vpn, Slices));
          error_count++;
        end
      end
      miss_ready[slice] <= rst_n && req_queue[slice].size() < LinkSlots;
    end

    // Count entries in flight per TLB
    begin
      int dtlb_out;
      int itlb_out;
      dtlb_out = 0;
      itlb_out = 0;
      for (int id = 0; id < L1MissMaskWidth; id++) begin
        if (id_out[id]) begin
          if (id < L1MissPerTlb) dtlb_out++;
          else itlb_out++;
        end
      end
      if (dtlb_out > max_dtlb_out) max_dtlb_out = dtlb_out;
      if (itlb_out > max_itlb_out) max_itlb_out = itlb_out;
    end

    // Fill buffers: pop, then finish walks into free space
    for (int slice = 0; slice < Slices; slice++) begin
      if (rst_n && fill_pop[slice]) begin
        l1_fill_t popped;
        if (fill_queue[slice].size() == 0) begin
          $error("[%0d] pop of an empty fill buffer %0d", cycle, slice);
          error_count++;
        end else begin
          popped = fill_queue[slice].pop_front();
          fill_pops++;
          for (int id = L1MissMaskWidth - 1; id >= 0; id--) begin
            if (popped.waiters[id]) begin
              fill_log.push_back('{at: cycle, page: id_page[id], dirty: popped.fill.entry.vs_perm.d});
              break;
            end
          end
          for (int id = 0; id < L1MissMaskWidth; id++) begin
            if (popped.waiters[id]) begin
              if (!id_out[id]) begin
                $error("[%0d] fill for miss id %0d that is not outstanding", cycle, id);
                error_count++;
              end
              id_out[id]   = 0;
              id_freed[id] = cycle;
              if (!first_fill_pop.exists(id_page[id])) first_fill_pop[id_page[id]] = cycle;
            end
          end
        end
      end
    end
    // Finish at most one walk a cycle into a free fill buffer
    for (int index = 0; index < walks.size(); index++) begin
      if (walks[index].ready_at <= cycle && fill_queue[walks[index].slice].size() < LinkSlots) begin
        if (poison_armed && walks[index].vpn == poison_vpn) begin
          if (poison_delay > 0) begin
            poison_delay--;
            continue;
          end
          fill_queue[walks[index].slice].push_back(make_poison(walks[index]));
          poison_armed = 0;
          poison_sent++;
        end else begin
          fill_queue[walks[index].slice].push_back(make_fill(walks[index]));
        end
        walks.delete(index);
        break;
      end
    end
    for (int slice = 0; slice < Slices; slice++) begin
      fill_valid[slice] <= rst_n && fill_queue[slice].size() > 0;
      if (fill_queue[slice].size() > 0) fill[slice] <= fill_queue[slice][0];
    end

    // Invalidation acknowledgments
    if (rst_n && inv_ack) begin
      ack_count++;
      if (!inv_valid) begin
        $error("[%0d] acknowledgment without an operation", cycle);
        error_count++;
      end
    end

    // Drive the lookup ports for the next cycle
    for (int port = 0; port < Ports; port++) begin
      drive_port(port);
    end
  end

  // Cycle watchdog
  initial begin
    @(posedge clk);
    wait (cycle > Watchdog);
    $display("FAIL tb_l1: watchdog after %0d cycles", cycle);
    $fatal(1, "watchdog");
  end

  // Populate the page tables
  function automatic longint unsigned slot_va(int ctx, int slot, bit high);
    xlate_ctx_t c;
    l1_world current;
    current = world();
    c = current.base_ctx[ctx];
    if (!high) return longint'(slot) * GigaBytes;
    if ((ctx == CtxTwo ? c.vsatp_mode : c.satp_mode) == AtpSv48) begin
      return 64'hffff_8000_0000_0000 | (longint'(slot) * GigaBytes);
    end
    return 64'hffff_ffc0_0000_0000 | (longint'(slot) * GigaBytes);
  endfunction

  longint unsigned host_next;

  function automatic longint unsigned host_alloc(page_size_e size);
    longint unsigned bytes;
    bytes = size_bytes(size);
    host_next = (host_next + bytes - 1) & ~(bytes - 1);
    host_alloc = host_next;
    host_next += bytes;
  endfunction

  function automatic page_size_e random_size();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 55) return SIZE_4K;
    if (pick < 70) return SIZE_64K;
    if (pick < 90) return SIZE_2M;
    return SIZE_1G;
  endfunction

  function automatic vs_leaf_t random_leaf(longint unsigned va_base, page_size_e size,
                                           longint unsigned out_base, bit allow_fault);
    vs_leaf_t leaf;
    leaf.va_base = va_base;
    leaf.size = size;
    leaf.out_base = out_base;
    leaf.r = $urandom_range(0, 9) != 0;
    leaf.w = leaf.r && $urandom_range(0, 2) != 0;
    leaf.x = $urandom_range(0, 2) == 0 || !leaf.r;
    leaf.u = coin();
    leaf.g = $urandom_range(0, 5) == 0;
    leaf.d = $urandom_range(0, 2) != 0;
    leaf.pbmt = pbmt_e'($urandom_range(0, 5) == 0 ? $urandom_range(1, 2) : 0);
    leaf.walk_fault = FAULT_NONE;
    leaf.implicit = 0;
    leaf.implicit_write = 0;
    leaf.fault_gpa = 0;
    if (allow_fault && $urandom_range(0, 19) == 0) leaf.walk_fault = FAULT_PAGE;
    if (allow_fault && $urandom_range(0, 29) == 0) leaf.walk_fault = FAULT_ACCESS;
    leaf.leaf_fault = FAULT_NONE;
    if (allow_fault && leaf.walk_fault == FAULT_NONE && $urandom_range(0, 19) == 0) begin
      leaf.leaf_fault = coin() ? FAULT_ACCESS : FAULT_PAGE;
    end
    return leaf;
  endfunction

  function automatic g_run_t random_run(longint unsigned gpa_base, longint unsigned span,
                                        page_size_e size, longint unsigned host_base);
    g_run_t run;
    run.gpa_base = gpa_base;
    run.span = span;
    run.size = size;
    run.host_base = host_base;
    run.r = $urandom_range(0, 9) != 0;
    run.w = run.r && $urandom_range(0, 3) != 0;
    run.x = coin();
    run.u = $urandom_range(0, 24) != 0;
    run.d = $urandom_range(0, 3) != 0;
    run.pbmt = pbmt_e'($urandom_range(0, 7) == 0 ? 1 : 0);
    return run;
  endfunction

  function automatic void build_world();
    l1_world w;
    xlate_ctx_t c;
    w = new();
    snaps.delete();
    born.delete();
    dead.delete();
    snaps.push_back(w);
    born.push_back(0);
    dead.push_back(64'h7fff_ffff_ffff_ffff);
    host_next = 64'h80_0000_0000;

    // Contexts
    for (int ctx = 0; ctx < NumCtx; ctx++) begin
      c = '0;
      c.pbmte = 1;
      c.vs_pbmte = 1;
      case (ctx)
        CtxBare: c.priv = PRIV_M;
        CtxSv39: begin
          c.priv = PRIV_S;
          c.satp_mode = AtpSv39;
          c.satp_asid = 16'h0005;
          c.satp_ppn = 44'h1000;
          c.adue = 1;
        end
        CtxSv48: begin
          c.priv = PRIV_S;
          c.satp_mode = AtpSv48;
          c.satp_asid = 16'h0009;
          c.satp_ppn = 44'h2000;
          c.adue = 0;
        end
        CtxTwo: begin
          c.priv = PRIV_S;
          c.virt = 1;
          c.vsatp_mode = AtpSv39;
          c.vsatp_asid = 16'h0003;
          c.vsatp_ppn = 44'h3000;
          c.hgatp_mode = AtpSv39;
          c.hgatp_vmid = 14'd7;
          c.hgatp_ppn = 44'h4000;
          c.adue = 1;
          c.vs_adue = 1;
        end
        CtxGuestOnly: begin
          c.priv = PRIV_S;
          c.virt = 1;
          c.vsatp_mode = AtpBare;
          c.hgatp_mode = AtpSv48;
          c.hgatp_vmid = 14'd2;
          c.hgatp_ppn = 44'h5000;
          c.adue = 0;
        end
        default: begin
          c.priv = PRIV_S;
          c.virt = 1;
          c.vsatp_mode = AtpSv48;
          c.vsatp_asid = 16'h0003;
          c.vsatp_ppn = 44'h6000;
          c.hgatp_mode = AtpSv48;
          c.hgatp_vmid = 14'd8;
          c.hgatp_ppn = 44'h7000;
          c.adue = 1;
          c.vs_adue = 0;
        end
      endcase
      w.base_ctx[ctx] = c;
    end

    // Single-stage leaves, one per 1 GiB slot, slot 1 holding 4 KiB pages
    for (int slot = 2; slot < 40; slot++) begin
      page_size_e size;
      longint unsigned va;
      size = random_size();
      va = slot_va(CtxSv39, slot, slot % 7 == 0) +
          (longint'($urandom_range(0, 15)) * size_bytes(size)) % GigaBytes;
      w.vs[CtxSv39].push_back(random_leaf(va, size, host_alloc(size), 1));
    end
    for (int page = 0; page < 96; page++) begin
      vs_leaf_t leaf;
      leaf = random_leaf(slot_va(CtxSv39, 1, 0) + longint'(page) * PageBytes, SIZE_4K,
                         host_alloc(SIZE_4K), 0);
      leaf.r = 1;
      leaf.x = 1;
      leaf.u = 0;
      leaf.g = 0;
      w.vs[CtxSv39].push_back(leaf);
    end
    for (int slot = 2; slot < 24; slot++) begin
      page_size_e size;
      longint unsigned va;
      size = random_size();
      va = slot_va(CtxSv48, slot * 37, slot % 5 == 0) +
          (longint'($urandom_range(0, 15)) * size_bytes(size)) % GigaBytes;
      w.vs[CtxSv48].push_back(random_leaf(va, size, host_alloc(size), 1));
    end

    // Two-stage leaves, each on its own guest-physical slot
    for (int ctx = CtxTwo; ctx < NumCtx; ctx++) begin
      if (ctx == CtxGuestOnly) continue;
      for (int slot = 2; slot < 26; slot++) begin
        page_size_e vs_size;
        page_size_e g_size;
        longint unsigned va;
        longint unsigned gpa;
        vs_leaf_t leaf;
        vs_size = random_size();
        g_size = random_size();
        va = slot_va(ctx, slot + 3 * ctx, slot % 6 == 0) +
            (longint'($urandom_range(0, 15)) * size_bytes(vs_size)) % GigaBytes;
        gpa = (longint'(slot) + 100) * GigaBytes +
            (longint'($urandom_range(0, 15)) * size_bytes(vs_size)) % GigaBytes;
        leaf = random_leaf(va, vs_size, gpa, 1);
        if (leaf.walk_fault == FAULT_NONE && $urandom_range(0, 24) == 0) begin
          leaf.walk_fault = FAULT_GUEST;
          leaf.implicit = 1;
          leaf.implicit_write = coin();
          leaf.fault_gpa = (longint'(slot) + 300) * GigaBytes +
              longint'($urandom_range(0, 511)) * 8;
        end
        w.vs[ctx].push_back(leaf);
        if (g_size >= vs_size) begin
          longint unsigned run_base;
          run_base = gpa & ~(size_bytes(g_size) - 1);
          w.g[ctx].push_back(random_run(run_base, size_bytes(g_size), g_size, host_alloc(g_size)));
        end else begin
          w.g[ctx].push_back(random_run(gpa, size_bytes(vs_size), g_size, host_alloc(vs_size)));
        end
      end
    end

    // Guest-physical runs of the G-stage-only context
    for (int slot = 1; slot < 16; slot++) begin
      page_size_e g_size;
      longint unsigned gpa;
      g_size = random_size();
      gpa = longint'(slot * 5) * GigaBytes +
          (longint'($urandom_range(0, 15)) * size_bytes(g_size)) % GigaBytes;
      w.g[CtxGuestOnly].push_back(random_run(gpa, size_bytes(g_size), g_size, host_alloc(g_size)));
    end

    // Tag ranges, some covering part of a large page
    for (int index = 0; index < 6; index++) begin
      tag_range_t range;
      range.first = 64'h80_0000_0000 + longint'($urandom_range(0, 1023)) * 64'h10_0000;
      range.last = range.first + longint'($urandom_range(1, 64)) * 64'h1000 - 1;
      range.attr.mode = tag_mode_e'($urandom_range(1, 3));
      range.attr.granule = tag_granule_e'($urandom_range(0, 2));
      range.attr.storage = coin();
      range.fault = index == 5;
      w.tags.push_back(range);
    end
  endfunction

  // Random lookup of a context
  function automatic job_t random_job(int port, int ctx, int working_set);
    job_t job;
    l1_world w;
    xlate_ctx_t c;
    longint unsigned va;
    int pick;
    w = world();
    c = w.base_ctx[ctx];
    pick = $urandom_range(0, 99);
    case (ctx)
      CtxBare: begin
        va = longint'($urandom_range(0, working_set)) * 64'h20_0000 + 64'h80_0000_0000 +
            longint'($urandom_range(0, 4095));
        if (pick < 3) va = va | 64'h0100_0000_0000_0000;
      end
      CtxGuestOnly: begin
        g_run_t run;
        run = w.g[ctx][$urandom_range(0, w.g[ctx].size()-1)];
        va = run.gpa_base + (longint'($urandom()) % (run.span / PageBytes)) * PageBytes +
            longint'($urandom_range(0, 4095));
        if (pick < 3) va = va | (64'h1 << (51 + $urandom_range(0, 10)));
        else if (pick < 6) va = longint'($urandom_range(100, 200)) * GigaBytes;
      end
      default: begin
        vs_leaf_t leaf;
        int limit;
        limit = w.vs[ctx].size() - 1;
        if (working_set < limit) limit = working_set;
        leaf = w.vs[ctx][$urandom_range(0, limit)];
        va = leaf.va_base + (longint'($urandom()) % (size_bytes(leaf.size) / PageBytes)) *
            PageBytes + longint'($urandom_range(0, 4095));
        if (pick < 3) va = va ^ 64'h0040_0000_0000_0000;
        else if (pick < 6) va = longint'($urandom_range(200, 250)) * GigaBytes;
      end
    endcase
    job.ctx = ctx;
    job.mode.priv = (ctx == CtxBare) ? PRIV_M : priv_e'(coin());
    job.mode.sum = $urandom_range(0, 3) == 0;
    job.mode.mxr = $urandom_range(0, 3) == 0;
    job.mode.vs_sum = $urandom_range(0, 3) == 0;
    job.mode.vs_mxr = $urandom_range(0, 3) == 0;
    c.priv = job.mode.priv;
    c.sum = job.mode.sum;
    c.mxr = job.mode.mxr;
    c.vs_sum = job.mode.vs_sum;
    c.vs_mxr = job.mode.vs_mxr;
    job.req = '0;
    job.req.vaddr = va;
    job.req.ctx = c;
    if (port == ItlbPort) begin
      job.req.access = ACC_FETCH;
    end else begin
      pick = $urandom_range(0, 99);
      job.req.access = (pick < 60) ? ACC_LOAD : (pick < 88) ? ACC_STORE : ACC_AMO;
      job.req.hlvx = job.req.access == ACC_LOAD && c.virt && $urandom_range(0, 9) == 0;
    end
    job.gap = $urandom_range(0, 3) == 0 ? $urandom_range(1, 4) : 0;
    return job;
  endfunction

  // Hand a job to a port with a tag unique among outstanding ones
  task automatic issue(int port, job_t job);
    int tag;
    int tries;
    tries = 0;
    tag   = tag_next;
    while (outstanding.exists(
        tag
    ) || tag_queued(
        tag
    )) begin
      tag = (tag + 1) % 256;
      tries++;
      if (tries > 256) begin
        tick();
        tries = 0;
      end
    end
    tag_next = (tag + 1) % 256;
    job.req.tag = req_tag_t'(tag);
    if (port_queue[port].size() == 0) gap_left[port] = job.gap;
    port_queue[port].push_back(job);
  endtask

  function automatic bit tag_queued(int tag);
    for (int port = 0; port < Ports; port++) begin
      for (int index = 0; index < port_queue[port].size(); index++) begin
        if (int'(port_queue[port][index].req.tag) == tag) return 1;
      end
    end
    return 0;
  endfunction

  function automatic int in_flight();
    int count;
    count = outstanding.size();
    for (int port = 0; port < Ports; port++) count += port_queue[port].size();
    return count;
  endfunction

  task automatic drain(string what);
    longint start;
    start = cycle;
    while (in_flight() != 0) begin
      tick();
      if (cycle - start > 20000) begin
        $error("[%0d] %s: %0d lookups still unanswered", cycle, what, in_flight());
        error_count++;
        $display("FAIL tb_l1: %s hangs", what);
        $fatal(1, "hang");
      end
    end
    repeat (2) tick();
  endtask

  // Run one operation on the invalidation channel like the controller
  task automatic run_op(inv_t op, int extra_hold);
    int acks_before;
    longint start;
    acks_before = ack_count;
    op.epoch = epoch_count + 1'b1;
    inv = op;
    inv_valid = 1'b1;
    start = cycle;
    do begin
      @(posedge clk);
      @(negedge clk);
      if (cycle - start > 8) begin
        $error("[%0d] no acknowledgment within 8 cycles", cycle);
        error_count++;
        break;
      end
    end while (ack_count == acks_before);
    repeat (extra_hold) begin
      @(posedge clk);
      @(negedge clk);
    end
    if (ack_count != acks_before + 1) begin
      $error("[%0d] %0d acknowledgments for one operation", cycle, ack_count - acks_before);
      error_count++;
    end
    inv_valid = 1'b0;
    epoch = op.epoch;
    epoch_count = op.epoch;
    foreach (pending_dead[index]) dead[pending_dead[index]] = cycle;
    pending_dead.delete();
    @(posedge clk);
    @(negedge clk);
  endtask

  function automatic inv_t make_op(inv_op_e kind, bit global_op);
    inv_t op;
    op = '0;
    op.op = kind;
    op.global_op = global_op;
    op.core = CoreId;
    return op;
  endfunction

  // Replace the current snapshot; the previous one dies with the next operation
  function automatic l1_world remap();
    pending_dead.push_back(snaps.size() - 1);
    return change_world();
  endfunction

  // Reset the device and the environment
  task automatic assert_reset();
    rst_n = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      port_queue[port].delete();
      gap_left[port] = 0;
    end
    outstanding.delete();
    for (int slice = 0; slice < Slices; slice++) begin
      req_queue[slice].delete();
      fill_queue[slice].delete();
    end
    walks.delete();
    for (int id = 0; id < L1MissMaskWidth; id++) id_out[id] = 0;
    inv_valid = 1'b0;
    inv = '0;
    epoch = '0;
    epoch_count = '0;
    poison_armed = 0;
  endtask

  task automatic release_reset();
    rst_n = 1'b1;
  endtask

  task automatic do_reset(int cycles);
    assert_reset();
    repeat (cycles) begin
      @(posedge clk);
      @(negedge clk);
    end
    release_reset();
  endtask

  function automatic void slice_normal();
    slice_min_delay = 1;
    slice_max_delay = 12;
    array_hit_percent = 40;
    take_percent = 80;
  endfunction

  function automatic job_t plain_job(int ctx, longint unsigned va, access_e access, priv_e priv);
    job_t job;
    job.ctx = ctx;
    job.mode = '{priv: priv, sum: 0, mxr: 0, vs_sum: 0, vs_mxr: 0};
    job.req = '0;
    job.req.vaddr = va;
    job.req.access = access;
    job.req.ctx = snaps[snaps.size()-1].base_ctx[ctx];
    job.req.ctx.priv = priv;
    job.gap = 0;
    return job;
  endfunction

  function automatic void report(string name, int errors_before);
    if (error_count == errors_before) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, error_count - errors_before);
  endfunction

  // Wait of a miss entry that raises the starving flag
  localparam longint StarveMark = 8192;

  `include "tb_l1_tests.svh"

  // Reset rule of the outputs
  logic outputs_quiet;
  logic outputs_known;

  always_comb begin
    outputs_quiet = inv_ack === 1'b0;
    outputs_known = !$isunknown(inv_ack);
    for (int port = 0; port < DtlbLookupPorts; port++) begin
      outputs_quiet &= dtlb_rsp_valid[port] === 1'b0;
      outputs_known &= !$isunknown({dtlb_req_ready[port], dtlb_rsp_valid[port]});
    end
    for (int port = 0; port < ItlbLookupPorts; port++) begin
      outputs_quiet &= itlb_rsp_valid[port] === 1'b0;
      outputs_known &= !$isunknown({itlb_req_ready[port], itlb_rsp_valid[port]});
    end
    for (int slice = 0; slice < Slices; slice++) begin
      outputs_quiet &= {miss_valid[slice], fill_pop[slice]} === 2'b00;
      outputs_known &= !$isunknown({miss_valid[slice], fill_pop[slice]});
    end
  end

  alp_reset_check #(
      .Name("core front end")
  ) u_reset_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .quiet_i(outputs_quiet),
      .known_i(outputs_known)
  );

endmodule
