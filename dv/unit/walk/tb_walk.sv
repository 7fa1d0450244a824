// Walk subsystem unit test
module tb;
  import alp_pkg::*;
  import alp_ref_pkg::*;
  import alp_mem_tb_pkg::*;
  import alp_walk_tb_pkg::*;

`ifdef WALK_TB_WALKERS
  localparam int unsigned Walkers = `WALK_TB_WALKERS;
`else
  localparam int unsigned Walkers = 16;
`endif
`ifdef WALK_TB_AXI_IDS
  localparam int unsigned AxiIds = `WALK_TB_AXI_IDS;
`else
  localparam int unsigned AxiIds = 32;
`endif
`ifdef WALK_TB_SLICES
  localparam int unsigned Slices = `WALK_TB_SLICES;
`else
  localparam int unsigned Slices = 4;
`endif

  function automatic alp_cfg_t make_cfg();
    alp_cfg_t cfg = AlpDefaultCfg;
    cfg.NumWalkers = Walkers;
    cfg.AxiIds = AxiIds;
    cfg.NumSlices = Slices;
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = make_cfg();
  localparam int unsigned MissIds = 1 << SliceMissIdWidth;
  localparam int unsigned WalkBound = 4000;
  localparam int unsigned AckBound = 500;
  localparam int unsigned IdleTimeout = 40000;
  localparam int unsigned WatchdogCycles = 3000000;
  localparam ppn_t TablePoolBase = 44'h80000;
  localparam longint unsigned TablePoolPages = 64'h100000;

  logic clk;
  logic rst_n;
  ctrl_t ctrl;

  // Slice side
  logic walk_valid[Slices];
  walk_req_t walk_req[Slices];
  logic walk_ready[Slices];
  logic result_valid;
  walk_rsp_t result;
  logic result_ready;

  // Walk scheduler to memory port
  logic mem_req_valid;
  mem_req_t mem_req;
  logic mem_req_ready;
  logic mem_rsp_valid;
  mem_rsp_t mem_rsp;
  logic tag_req_ready;
  logic tag_rsp_valid;
  mem_rsp_t tag_rsp;

  // Invalidation channel
  logic inv_valid;
  inv_t inv;
  logic inv_ack;
  epoch_t epoch;
  logic [BusyCountWidth-1:0] busy;
  logic walk_starving;

  alp_walk_sched #(
      .Cfg(Cfg)
  ) dut_walk (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .walk_valid_i   (walk_valid),
      .walk_i         (walk_req),
      .walk_ready_o   (walk_ready),
      .result_valid_o (result_valid),
      .result_o       (result),
      .result_ready_i (result_ready),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready),
      .mem_rsp_valid_i(mem_rsp_valid),
      .mem_rsp_i      (mem_rsp),
      .inv_valid_i    (inv_valid),
      .inv_i          (inv),
      .inv_ack_o      (inv_ack),
      .epoch_i        (epoch),
      .busy_o         (busy),
      .walk_starving_o(walk_starving)
  );

  alp_mem_harness #(
      .Cfg(Cfg)
  ) memory (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .walk_req_valid_i(mem_req_valid),
      .walk_req_i      (mem_req),
      .walk_req_ready_o(mem_req_ready),
      .walk_rsp_valid_o(mem_rsp_valid),
      .walk_rsp_o      (mem_rsp),
      .tag_req_valid_i (1'b0),
      .tag_req_i       ('0),
      .tag_req_ready_o (tag_req_ready),
      .tag_rsp_valid_o (tag_rsp_valid),
      .tag_rsp_o       (tag_rsp)
  );

  // Environment
  alp_mem_image mem;
  alp_ref_model model;
  alp_image_store store;
  alp_range_rules rules;
  alp_axi_knobs axi_knobs;
  alp_chk_knobs chk_knobs;
  alp_page_pool table_pool;

  // Scoreboard state
  alp_walk_board board;
  bit mem_open[1<<MemSrcIdWidth];
  int unsigned walk_valid_percent;
  int unsigned result_ready_percent;
  longint unsigned cycle;
  bit release_pending;
  bit check_traffic;
  int unsigned held_before;

  // Invalidation controller model
  bit op_request;
  inv_t op_next;
  longint unsigned op_start_cycle;
  int unsigned ops_done;
  int unsigned max_ack_cycles;

  // Memory change window, for walks accepted between a change and its fence
  bit window_open;
  paddr_t window_addr[$];
  word_t window_old[$];
  epoch_t window_settle;

  // Statistics
  int unsigned errors;
  int unsigned walks_done;
  int unsigned walks_dropped;
  int unsigned fault_kinds[4];
  int unsigned store_faults;
  int unsigned max_latency;
  int unsigned max_busy;
  int unsigned stale_results;
  int unsigned extra_reads;
  int unsigned mem_requests;
  fault_e last_store_fault;
  walk_rsp_t last_result;

  // Memory requests and check-port requests, in order, while tracing
  bit trace_on;
  mem_req_t trace_mem[$];
  chk_req_t trace_chk[$];

  function automatic void fail(string message);
    $error("%0t: %s", $time, message);
    errors++;
  endfunction

  // Context of a single-stage or Bare translation
  function automatic xlate_ctx_t ctx_single(atp_mode_t mode, ppn_t root, asid_t asid,
                                            priv_e priv = PRIV_S, bit adue = 1'b1, bit pbmte = 1'b1,
                                            bit sum = 1'b0, bit mxr = 1'b0);
    xlate_ctx_t ctx = '0;
    ctx.priv = priv;
    ctx.virt = 1'b0;
    ctx.satp_mode = mode;
    ctx.satp_asid = asid;
    ctx.satp_ppn = root;
    ctx.sum = sum;
    ctx.mxr = mxr;
    ctx.adue = adue;
    ctx.pbmte = pbmte;
    return ctx;
  endfunction

  // Context of a two-stage or G-stage-only translation
  function automatic xlate_ctx_t ctx_two(atp_mode_t vs_mode, ppn_t vs_root, asid_t asid,
                                         atp_mode_t g_mode, ppn_t g_root, vmid_t vmid,
                                         priv_e priv = PRIV_S, bit adue = 1'b1, bit vs_adue = 1'b1);
    xlate_ctx_t ctx = '0;
    ctx.priv = priv;
    ctx.virt = 1'b1;
    ctx.vsatp_mode = vs_mode;
    ctx.vsatp_asid = asid;
    ctx.vsatp_ppn = vs_root;
    ctx.hgatp_mode = g_mode;
    ctx.hgatp_vmid = vmid;
    ctx.hgatp_ppn = g_root;
    ctx.adue = adue;
    ctx.vs_adue = vs_adue;
    ctx.pbmte = 1'b1;
    ctx.vs_pbmte = 1'b1;
    return ctx;
  endfunction

  // Refuse a range in the model and in the memory-side models alike
  function automatic void refuse(paddr_t first, paddr_t last, bit access, bit atomic, refuse_e how);
    model.deny(first, last, access, atomic);
    rules.add(first, last, access, atomic, how);
  endfunction

  function automatic void clear_refusals();
    model.clear_denials();
    rules.clear();
  endfunction



  // Queue one walk on the slice that owns its page
  function automatic bit queue_walk(string name, xlate_ctx_t ctx, vaddr_t va, access_e access,
                                    int expect_kind = -1, bit hlvx = 1'b0, core_id_t core = '0);
    return board.queue(name, ctx, va, access, expect_kind, hlvx, core);
  endfunction

  // Accept a walk: predict it against memory as it is now
  function automatic void accept_walk(int unsigned slice, alp_walk_item item);
    epoch_t newest = inv_valid ? inv.epoch : epoch;
    item.accept_cycle = cycle;
    item.expected = model.walk(item.req);
    item.min_epoch = item.req.epoch;
    item.stale_request = alp_epoch_after(newest, item.req.epoch);
    if (window_open) begin
      foreach (window_addr[i]) model.overlay[window_addr[i]] = window_old[i];
      item.changed  = item.expected;
      item.expected = model.walk(item.req);
      model.overlay.delete();
      item.has_changed  = 1'b1;
      item.settle_epoch = window_settle;
    end
    if (board.busy[slice][item.req.miss_id])
      fail($sformatf("slice %0d miss %0d accepted twice", slice, item.req.miss_id));
    board.items[slice][item.req.miss_id] = item;
    board.busy[slice][item.req.miss_id]  = 1'b1;
  endfunction

  // Change a word under walks in flight; the fence started next settles it
  function automatic void change_word(paddr_t addr, word_t value);
    paddr_t word = {addr[PaWidth-1:3], 3'b000};
    window_addr.push_back(word);
    window_old.push_back(mem.read64(word));
    mem.write64(word, value);
    window_open   = 1'b1;
    window_settle = epoch_t'((inv_valid ? inv.epoch : epoch) + 1);
    board.predict_changed(window_settle);
  endfunction

  function automatic bit fill_is(alp_walk_result expected, fill_t seen, output string diff);
    return model.fill_match(expected.fill, seen, diff);
  endfunction

  // Check one walk result
  function automatic void check_result(walk_rsp_t rsp);
    alp_walk_item item;
    epoch_t newest = inv_valid ? inv.epoch : epoch;
    string diff;
    string diff_changed;
    bit settled;
    int unsigned latency;
    if (int'(rsp.slice) >= Slices || !board.busy[rsp.slice][rsp.miss_id]) begin
      fail($sformatf("result for slice %0d miss %0d that no walk waits for", rsp.slice, rsp.miss_id
           ));
      return;
    end
    item = board.items[rsp.slice][rsp.miss_id];
    board.busy[rsp.slice][rsp.miss_id] = 1'b0;
    walks_done++;
    latency = int'(cycle - item.accept_cycle);
    if (latency > max_latency) max_latency = latency;
    if (rsp.core != item.req.core || rsp.vpn != item.req.vpn)
      fail($sformatf(
           "%s: result core %0d vpn %h, request core %0d vpn %h",
           item.name,
           rsp.core,
           rsp.vpn,
           item.req.core,
           item.req.vpn
           ));

    // Epoch: never older than the request or a fence it was held across
    if (alp_epoch_after(rsp.fill.epoch, newest))
      fail($sformatf(
           "%s: fill epoch %0d is ahead of the invalidations (%0d)",
           item.name,
           rsp.fill.epoch,
           newest
           ));
    if (alp_epoch_after(item.min_epoch, rsp.fill.epoch))
      fail($sformatf(
           "%s: fill epoch %0d, but the marked walk was held across operation %0d",
           item.name,
           rsp.fill.epoch,
           item.min_epoch
           ));

    // A stale request may come back with its old epoch for the slice to drop
    if (item.stale_request && !alp_epoch_after(
            rsp.fill.epoch, item.req.epoch
        ) && rsp.fill.epoch != newest) begin
      stale_results++;
      return;
    end
    last_store_fault = rsp.fill.store_fault.kind;
    last_result = rsp;
    if (rsp.fill.fault.kind != FAULT_NONE) fault_kinds[rsp.fill.fault.kind]++;
    if (rsp.fill.store_fault.kind != FAULT_NONE) store_faults++;
    if (!item.check_content) return;
    if (item.force_changed) begin
      if (!fill_is(item.changed, rsp.fill, diff))
        fail($sformatf("%s: slice %0d miss %0d %s", item.name, rsp.slice, rsp.miss_id, diff));
      return;
    end
    if (!item.has_changed) begin
      if (!fill_is(item.expected, rsp.fill, diff))
        fail($sformatf("%s: slice %0d miss %0d %s", item.name, rsp.slice, rsp.miss_id, diff));
      return;
    end
    settled = !alp_epoch_after(item.settle_epoch, rsp.fill.epoch);
    if (fill_is(item.changed, rsp.fill, diff_changed)) return;
    if (settled) begin
      fail($sformatf(
           "%s: fill epoch %0d is past the fence %0d, yet not the new translation: %s",
           item.name,
           rsp.fill.epoch,
           item.settle_epoch,
           diff_changed
           ));
    end else if (!fill_is(item.expected, rsp.fill, diff)) begin
      fail($sformatf("%s: neither the old nor the new translation: %s", item.name, diff));
    end else begin
      stale_results++;
    end
  endfunction




  function automatic int unsigned open_walks();
    return board.open_count();
  endfunction

  function automatic int unsigned held_walks();
    return board.held_count();
  endfunction

  // Forget walks lost to a reset
  function automatic void drop_in_flight();
    walks_dropped += board.drop_all();
    foreach (mem_open[src]) mem_open[src] = 1'b0;
    op_request  = 1'b0;
    window_open = 1'b0;
    window_addr.delete();
    window_old.delete();
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL: watchdog expired after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // Slices, result sink, invalidation controller and monitors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        if (release_pending && board.send_q[slice].size() > 0) begin
          board.presented[slice] = board.send_q[slice].pop_front();
          if (!board.presented[slice].keep_epoch) board.presented[slice].req.epoch = '0;
          walk_valid[slice] <= 1'b1;
          walk_req[slice]   <= board.presented[slice].req;
        end else begin
          board.presented[slice] = null;
          walk_valid[slice] <= 1'b0;
          walk_req[slice]   <= '0;
        end
      end
      result_ready <= 1'b0;
      inv_valid <= 1'b0;
      inv <= '0;
      epoch <= '0;
    end else begin
      cycle++;

      // Invalidation: one operation at a time, dropped for a cycle after the ack
      if (inv_ack && !inv_valid) fail("invalidation ack with no operation");
      if (inv_valid && inv_ack) begin
        inv_valid <= 1'b0;
        epoch <= inv.epoch;
        ops_done++;
        if (int'(cycle - op_start_cycle) > max_ack_cycles)
          max_ack_cycles = int'(cycle - op_start_cycle);
        board.acked(inv.epoch, cycle);
        if (window_open && inv.epoch == window_settle) begin
          window_open = 1'b0;
          window_addr.delete();
          window_old.delete();
        end
      end else if (inv_valid && cycle - op_start_cycle > AckBound) begin
        fail($sformatf("invalidation %0d not acknowledged in %0d cycles", inv.epoch, AckBound));
        op_start_cycle = cycle;
      end else if (!inv_valid && op_request) begin
        inv_valid <= 1'b1;
        inv <= op_next;
        op_request = 1'b0;
        op_start_cycle = cycle + 1;
      end

      // Walk requests
      for (int unsigned slice = 0; slice < Slices; slice++) begin
        automatic bit busy_slice = walk_valid[slice];
        if (walk_valid[slice] && walk_ready[slice]) begin
          accept_walk(slice, board.presented[slice]);
          board.presented[slice] = null;
          busy_slice = 1'b0;
        end
        if (!busy_slice && board.send_q[slice].size() > 0 && chance(walk_valid_percent)) begin
          board.presented[slice] = board.send_q[slice].pop_front();
          if (!board.presented[slice].keep_epoch) board.presented[slice].req.epoch = epoch;
          walk_valid[slice] <= 1'b1;
          walk_req[slice]   <= board.presented[slice].req;
        end else if (!busy_slice) begin
          walk_valid[slice] <= 1'b0;
        end
      end

      // Results
      if (result_valid && result_ready) check_result(result);
      result_ready <= chance(result_ready_percent);

      // Memory accesses of the walker
      if (mem_req_valid && mem_req_ready) begin
        mem_requests++;
        if (trace_on) trace_mem.push_back(mem_req);
        if (mem_req.src[MemSrcIdWidth-1] != 1'b0 || int'(mem_req.src) >= Walkers)
          fail($sformatf("memory request from source %0d", mem_req.src));
        else if (mem_open[mem_req.src])
          fail($sformatf("context %0d has two memory accesses", mem_req.src));
        mem_open[mem_req.src] = 1'b1;
        if (mem_req.kind == MEM_TAG_READ) fail("walker sent a tag read");
        if (mem_req.paddr[2:0] != 3'b000) fail($sformatf("PTE address %h", mem_req.paddr));
        if (check_traffic && !board.access_expected(mem_req, rules)) begin
          if (mem_req.kind == MEM_PTE_READ && board.guest_open()) begin
            extra_reads++;
            if (extra_reads <= 4)
              $display(
                  "note: read of %h beyond the model's read list, guest walks in flight",
                  mem_req.paddr
              );
          end else begin
            fail($sformatf(
                 "memory %s of %h (compare %h swap %h) that no walk in flight needs",
                 mem_req.kind == MEM_PTE_AMO ? "update" : "read",
                 mem_req.paddr,
                 mem_req.compare,
                 mem_req.swap
                 ));
            board.show();
          end
        end
      end
      if (mem_rsp_valid) begin
        if (!mem_open[mem_rsp.src]) fail($sformatf("memory response for source %0d", mem_rsp.src));
        mem_open[mem_rsp.src] = 1'b0;
      end
      if (tag_rsp_valid) fail("tag response with no tag request");
      if (trace_on && memory.chk_req_valid && memory.chk_req_ready)
        trace_chk.push_back(memory.chk_req);

      // Busy contexts never exceed the walks held
      if (int'(busy) > Walkers) fail($sformatf("%0d busy contexts", busy));
      if (int'(busy) > max_busy) max_busy = int'(busy);
      // The count is an event output and may trail the walks by a cycle
      if (int'(busy) > held_walks() && int'(busy) > held_before)
        fail($sformatf("%0d busy contexts for %0d walks", busy, held_walks()));
      held_before = held_walks();

      // Every walk ends within the bound
      if (cycle % 256 == 0) errors += board.overdue(cycle, WalkBound);
    end
  end

  // Step grant waits. A ready context loses at most 2 x (Walkers - 1) grants. Every cycle of its
  // wait is a lost grant, a cycle without step credits, or an operation cycle, and an operation
  // applies for at most four cycles, so the wait is at most five cycles per lost or blocked cycle
  // plus four.
  localparam int unsigned LostGrantBound = 2 * (Walkers - 1);

  int unsigned grant_wait[Walkers];
  int unsigned grant_lost[Walkers];
  int unsigned grant_blocked[Walkers];
  int unsigned max_grant_wait;
  int unsigned max_grant_lost;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        grant_wait[walker] = 0;
        grant_lost[walker] = 0;
        grant_blocked[walker] = 0;
      end
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (dut_walk.step_ready[walker] && !dut_walk.grant[walker]) begin
          grant_wait[walker]++;
          if (dut_walk.grant != '0) grant_lost[walker]++;
          else if (!dut_walk.inv_busy && !dut_walk.credits_ok) grant_blocked[walker]++;
        end else begin
          if (grant_lost[walker] > LostGrantBound)
            fail($sformatf("context %0d lost %0d step grants in one wait", walker,
                           grant_lost[walker]));
          if (grant_wait[walker] > 5 * (grant_lost[walker] + grant_blocked[walker]) + 4)
            fail($sformatf("context %0d waited %0d cycles for %0d lost and %0d blocked grants",
                           walker, grant_wait[walker], grant_lost[walker], grant_blocked[walker]));
          if (grant_wait[walker] > max_grant_wait) max_grant_wait = grant_wait[walker];
          if (grant_lost[walker] > max_grant_lost) max_grant_lost = grant_lost[walker];
          grant_wait[walker] = 0;
          grant_lost[walker] = 0;
          grant_blocked[walker] = 0;
        end
      end
    end
  end

  // Start an invalidation and wait for its completion
  task automatic run_op(inv_t op);
    @(negedge clk);
    op_next = op;
    op_next.epoch = epoch_t'((inv_valid ? inv.epoch : epoch) + 1);
    op_request = 1'b1;
    while (op_request || inv_valid) @(negedge clk);
  endtask

  // Start an invalidation, return once it is on the channel
  task automatic start_op(inv_t op);
    @(negedge clk);
    op_next = op;
    op_next.epoch = epoch_t'(epoch + 1);
    op_request = 1'b1;
    while (op_request) @(negedge clk);
  endtask

  task automatic wait_idle(string phase);
    int unsigned waited = 0;
    while (open_walks() != 0 || inv_valid || op_request) begin
      @(posedge clk);
      waited++;
      if (waited > IdleTimeout) begin
        fail($sformatf("%s: %0d walks still open after %0d cycles", phase, open_walks(), IdleTimeout
             ));
        $display("FAIL: %s did not drain", phase);
        $fatal(1, "drain");
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // Queue a walk, waiting for a free miss entry
  task automatic send_walk(string name, xlate_ctx_t ctx, vaddr_t va, access_e access,
                           int expect_kind = -1, bit hlvx = 1'b0);
    int unsigned waited = 0;
    @(negedge clk);
    while (!queue_walk(
        name, ctx, va, access, expect_kind, hlvx
    )) begin
      @(negedge clk);
      waited++;
      if (waited > IdleTimeout) begin
        fail($sformatf("%s could not be queued", name));
        return;
      end
    end
  endtask

  // Run one walk alone
  task automatic solo_walk(string name, xlate_ctx_t ctx, vaddr_t va, access_e access,
                           int expect_kind = -1, bit hlvx = 1'b0);
    send_walk(name, ctx, va, access, expect_kind, hlvx);
    wait_idle(name);
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    drop_in_flight();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    release_pending = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    release_pending = 1'b0;
  endtask

  function automatic void default_knobs();
    axi_knobs.latency_min = 2;
    axi_knobs.latency_max = 40;
    axi_knobs.ar_ready_percent = 80;
    axi_knobs.aw_ready_percent = 80;
    axi_knobs.w_ready_percent = 80;
    axi_knobs.rsp_percent = 80;
    axi_knobs.b_delay_min = 0;
    axi_knobs.b_delay_max = 3;
    axi_knobs.hold_responses = 1'b0;
    chk_knobs.latency_min = 1;
    chk_knobs.latency_max = 5;
    chk_knobs.ready_percent = 80;
    walk_valid_percent = 80;
    result_ready_percent = 80;
  endfunction

  `include "walk_cases.svh"
  `include "walk_directed.svh"

  initial begin
    string test;
    mem = new();
    model = new(mem);
    store = new(mem);
    rules = new();
    axi_knobs = new();
    chk_knobs = new();
    table_pool = new(TablePoolBase, TablePoolPages);
    board = new(model, Slices);
    memory.u_axi.store = store;
    memory.u_axi.rules = rules;
    memory.u_axi.knobs = axi_knobs;
    memory.u_chk.rules = rules;
    memory.u_chk.knobs = chk_knobs;
    default_knobs();
    check_traffic = 1'b1;
    trace_on = 1'b0;
    release_pending = 1'b0;
    op_request = 1'b0;
    window_open = 1'b0;
    ctrl = '0;
    ctrl.shared_ids = 1'b1;
    if (!$value$plusargs("test=%s", test)) test = "walk_sv39";

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    $display("test %s: %0d walkers, %0d slices, %0d AXI IDs", test, Walkers, Slices, AxiIds);
    run_test(test);
    wait_idle("end");

    $display("summary: %0d walks sent, %0d results, %0d lost to resets, %0d stale results",
             board.sent, walks_done, walks_dropped, stale_results);
    $display("summary: faults page %0d guest %0d access %0d, store-only faults %0d",
             fault_kinds[FAULT_PAGE], fault_kinds[FAULT_GUEST], fault_kinds[FAULT_ACCESS],
             store_faults);
    $display("summary: AXI reads %0d, atomics %0d (%0d swapped), errors %0d, races %0d",
             memory.u_axi.reads, memory.u_axi.atomics, memory.u_axi.swaps, memory.u_axi.errors, store.races_fired);
    $display("summary: longest walk %0d cycles, most busy contexts %0d, longest ack %0d cycles",
             max_latency, max_busy, max_ack_cycles);
    $display("summary: %0d guest-walk reads beyond the model's list", extra_reads);
    $display("summary: longest step grant wait %0d cycles, most grants lost in one wait %0d",
             max_grant_wait, max_grant_lost);
    if (board.sent != walks_done + walks_dropped)
      fail($sformatf("%0d walks never answered", board.sent - walks_done - walks_dropped));
    if (board.model_errors != 0)
      fail($sformatf("%0d reference model disagreements", board.model_errors));
    if (errors == 0) begin
      $display("PASS: %s, %0d walks checked", test, walks_done);
    end else begin
      $display("FAIL: %s, %0d errors", test, errors);
      $fatal(1, "walk test failed");
    end
    $finish;
  end

  // Reset rule of the outputs
  logic outputs_quiet;
  logic outputs_known;

  always_comb begin
    outputs_quiet = {result_valid, mem_req_valid, inv_ack} === 3'b000;
    outputs_known = !$isunknown({result_valid, mem_req_valid, inv_ack, busy, walk_starving});
    for (int slice = 0; slice < Slices; slice++) outputs_known &= !$isunknown(walk_ready[slice]);
  end

  alp_reset_check #(
      .Name("walk scheduler")
  ) u_reset_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .quiet_i(outputs_quiet),
      .known_i(outputs_known)
  );

endmodule
