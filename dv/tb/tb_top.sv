// Top-level testbench
`ifndef ALP_CORES
`define ALP_CORES 8
`endif
`ifndef ALP_SLICES
`define ALP_SLICES 4
`endif
`ifndef ALP_WALKERS
`define ALP_WALKERS 16
`endif
`ifndef ALP_DTLB
`define ALP_DTLB 48
`endif
`ifndef ALP_AXI_IDS
`define ALP_AXI_IDS 32
`endif

module tb;
  import alp_pkg::*;
  import alp_tb_pkg::*;
  import alp_ref_pkg::*;
  import alp_toptb_pkg::*;

  // Configuration under test
  function automatic alp_cfg_t tb_cfg();
    alp_cfg_t cfg = AlpDefaultCfg;
    cfg.NumCores = `ALP_CORES;
    cfg.NumSlices = `ALP_SLICES;
    cfg.NumWalkers = `ALP_WALKERS;
    cfg.DtlbEntries = `ALP_DTLB;
    cfg.AxiIds = `ALP_AXI_IDS;
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = tb_cfg();
  localparam int NumCores = Cfg.NumCores;
  localparam longint DefaultWatchdog = 400000;
  localparam int RequestBound = 50000;

  logic clk;
  logic rst_n;
  longint cycle;

  alp_top_harness #(
      .Cfg(Cfg)
  ) harness (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  alp_axi_mem_model u_axi (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .aw_valid_i(harness.axi_aw_valid),
      .aw_i      (harness.axi_aw),
      .aw_ready_o(harness.axi_aw_ready),
      .w_valid_i (harness.axi_w_valid),
      .w_i       (harness.axi_w),
      .w_ready_o (harness.axi_w_ready),
      .b_valid_o (harness.axi_b_valid),
      .b_o       (harness.axi_b),
      .b_ready_i (harness.axi_b_ready),
      .ar_valid_i(harness.axi_ar_valid),
      .ar_i      (harness.axi_ar),
      .ar_ready_o(harness.axi_ar_ready),
      .r_valid_o (harness.axi_r_valid),
      .r_o       (harness.axi_r),
      .r_ready_i (harness.axi_r_ready)
  );

  alp_chk_model u_chk (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(harness.chk_req_valid),
      .req_i      (harness.chk_req),
      .req_ready_o(harness.chk_req_ready),
      .rsp_valid_o(harness.chk_rsp_valid),
      .rsp_o      (harness.chk_rsp)
  );

  // Environment
  alp_mem_image mem;
  alp_ref_model model;
  alp_scoreboard sb;
  alp_image_store store;
  alp_axi_knobs axi_knobs;
  alp_chk_knobs chk_knobs;
  alp_race_observer race_observer;
  alp_page_pool pool;
  alp_lookup port_queue[NumCores][PortsPerCore][$];
  alp_lookup presented[NumCores][PortsPerCore];
  int bubble_percent;
  bit present_in_reset;
  bit dry_run;
  int test_errors;
  string test_name;
  longint watchdog_cycles;

  // Event counts
  longint l1d_hits;
  longint l1d_misses;
  longint l1i_hits;
  longint l1i_misses;
  longint l2_hits;
  longint l2_misses;
  longint walk_busy_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a hung test
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = DefaultWatchdog;
    wait (cycle >= watchdog_cycles);
    $display("FAIL %s: watchdog after %0d cycles, %0d requests pending", test_name,
             watchdog_cycles, sb.pending());
    $fatal(1, "watchdog");
  end

  // Count cycles from time zero
  always @(posedge clk) cycle <= cycle + 1;

  // Random tag of a new lookup, unique among the core's outstanding and presented ones
  function automatic int take_tag(int core);
    int start = $urandom_range(NumTags - 1, 0);
    for (int step = 0; step < NumTags; step++) begin
      int tag = (start + step) % NumTags;
      bit busy = !sb.tag_free(core, tag);
      for (int port = 0; port < PortsPerCore; port++) begin
        if (presented[core][port] != null && int'(presented[core][port].req.tag) == tag) busy = 1;
      end
      if (!busy) return tag;
    end
    return -1;
  endfunction

  // Queue a lookup on a core port
  function automatic alp_lookup push(int core, int port, vaddr_t vaddr, access_e access,
                                     xlate_ctx_t ctx, bit hlvx = 1'b0);
    alp_lookup lookup = new();
    lookup.core = core;
    lookup.port = port;
    lookup.req = '0;
    lookup.req.vaddr = vaddr;
    lookup.req.access = (port == ItlbPort) ? ACC_FETCH : access;
    lookup.req.hlvx = hlvx;
    lookup.req.ctx = ctx;
    port_queue[core][port].push_back(lookup);
    return lookup;
  endfunction

  // Lookups queued and not yet accepted
  function automatic int queued();
    int count = 0;
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) begin
        count += port_queue[core][port].size();
      end
    end
    return count;
  endfunction

  // Present the head of a queue
  function automatic void present(int core, int port);
    int tag;
    presented[core][port] = null;
    if (port_queue[core][port].size() == 0) return;
    if (bubble_percent > 0 && $urandom_range(99, 0) < bubble_percent) return;
    tag = take_tag(core);
    if (tag < 0) return;
    presented[core][port] = port_queue[core][port].pop_front();
    presented[core][port].req.tag = req_tag_t'(tag);
  endfunction

  // Drive the lookup ports
  always @(posedge clk) begin
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) begin
        bit handshake;
        if (port == ItlbPort) handshake = rst_n && harness.itlb_req_valid[core] && harness.itlb_req_ready[core];
        else handshake = rst_n && harness.dtlb_req_valid[core][port] && harness.dtlb_req_ready[core][port];
        if (!rst_n && !present_in_reset) begin
          presented[core][port] = null;
        end else begin
          if (handshake) begin
            sb.accept(presented[core][port], cycle);
            presented[core][port] = null;
          end
          if (presented[core][port] == null) present(core, port);
        end
        if (port == ItlbPort) begin
          harness.itlb_req_valid[core] <= presented[core][port] != null;
          if (presented[core][port] != null) harness.itlb_req[core] <= presented[core][port].req;
        end else begin
          harness.dtlb_req_valid[core][port] <= presented[core][port] != null;
          if (presented[core][port] != null) harness.dtlb_req[core][port] <= presented[core][port].req;
        end
      end
    end
  end

  // Count cycles a presented lookup waits for ready
  longint stall_cycles;
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        for (int port = 0; port < DtlbLookupPorts; port++) begin
          if (harness.dtlb_req_valid[core][port] && !harness.dtlb_req_ready[core][port]) stall_cycles++;
        end
        if (harness.itlb_req_valid[core] && !harness.itlb_req_ready[core]) stall_cycles++;
      end
    end
  end

  // Check every response
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        for (int port = 0; port < DtlbLookupPorts; port++) begin
          if (harness.dtlb_rsp_valid[core][port]) sb.respond(core, port, harness.dtlb_rsp[core][port], cycle);
        end
        if (harness.itlb_rsp_valid[core]) sb.respond(core, ItlbPort, harness.itlb_rsp[core], cycle);
      end
      if (cycle % 1024 == 0) void'(sb.overdue(cycle, RequestBound));
    end
  end

  // Trace walk memory traffic with +trace_mem
  bit trace_mem;
  always @(posedge clk) begin
    if (rst_n && trace_mem) begin
      if (harness.chk_req_valid && harness.chk_req_ready) begin
        $display("[%0d] check core %0d kind %0d addr %h", cycle, harness.chk_req.core, harness.chk_req.kind,
                 harness.chk_req.paddr);
      end
      if (harness.axi_ar_valid && harness.axi_ar_ready) begin
        $display("[%0d] AR id %0d addr %h", cycle, harness.axi_ar.id, harness.axi_ar.addr);
      end
      if (harness.axi_aw_valid && harness.axi_aw_ready) begin
        $display("[%0d] AW id %0d addr %h", cycle, harness.axi_aw.id, harness.axi_aw.addr);
      end
    end
  end

  // Count events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        l1d_hits += harness.events.l1d_hits[core][0] + harness.events.l1d_hits[core][1];
        l1d_misses += harness.events.l1d_misses[core][0] + harness.events.l1d_misses[core][1];
        l1i_hits += harness.events.l1i_hits[core];
        l1i_misses += harness.events.l1i_misses[core];
      end
      for (int slice = 0; slice < Cfg.NumSlices; slice++) begin
        l2_hits += harness.events.l2_hits[slice];
        l2_misses += harness.events.l2_misses[slice];
      end
      walk_busy_cycles += harness.events.walks_busy;
    end
  end

  // No fence acknowledgment without a fence
  for (genvar core = 0; core < NumCores; core++) begin : g_core_checks
    fence_quiet : assert property (@(posedge clk) disable iff (!rst_n)
      !harness.fence_ack_valid[core])
    else $error("core %0d fence acknowledgment with no fence", core);
  end

  // Tie off the fence and APB ports
  initial begin
    for (int core = 0; core < NumCores; core++) begin
      harness.fence_req_valid[core] = 1'b0;
      harness.fence_req[core] = '0;
      harness.itlb_req_valid[core] = 1'b0;
      harness.itlb_req[core] = '0;
      for (int port = 0; port < DtlbLookupPorts; port++) begin
        harness.dtlb_req_valid[core][port] = 1'b0;
        harness.dtlb_req[core][port] = '0;
      end
    end
    harness.apb_req = '0;
  end

  // Reset the block and its models for some cycles
  task automatic reset_dut(int cycles = 4);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    sb.clear();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Wait until every queued lookup has its response
  // With +dry_run the queues are dropped, which checks the cases against the
  // reference model alone.
  task automatic drain(int bound = 100000);
    longint start = cycle;
    if (dry_run) begin
      for (int core = 0; core < NumCores; core++) begin
        for (int port = 0; port < PortsPerCore; port++) port_queue[core][port].delete();
      end
      return;
    end
    while ((queued() > 0 || sb.pending() > 0 || busy_ports()) && cycle - start < bound) begin
      @(posedge clk);
    end
    if (queued() > 0 || sb.pending() > 0) begin
      test_errors++;
      $error("%s: %0d queued and %0d pending lookups after %0d cycles", test_name, queued(),
             sb.pending(), bound);
    end
  endtask

  function automatic bit busy_ports();
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) if (presented[core][port] != null) return 1;
    end
    return 0;
  endfunction

  // Fail the test with a message
  function automatic void check(bit condition, string text);
    if (!condition) begin
      test_errors++;
      $error("%s: %s", test_name, text);
    end
  endfunction

  // Print a figure against its target, fail the test where it misses
  function automatic void check_target(string name, string figure, real seen, real target,
                                       target_bound_e bound, bit known_miss = 1'b0);
    string miss = target_miss(test_name, name, figure, seen, target, bound, known_miss);
    check(miss == "", miss);
  endfunction

  // Print the verdict
  task automatic finish_test();
    int total = test_errors + sb.errors + sb.watch.errors + harness.errors;
    $display("%s: %0d lookups accepted, %0d answered, %0d faults, latency mean %0d max %0d cycles",
             test_name, sb.accepted, sb.answered, sb.faults, sb.answered > 0 ? sb.latency_sum / sb.answered : 0,
             sb.max_latency);
    $display("%s: %0d hardware A/D updates, %0d of them speculative A updates", test_name,
             sb.watch.updates, sb.watch.speculative);
    $display("%s: events L1D %0d hits %0d misses, L1I %0d hits %0d misses, L2 %0d hits %0d misses",
             test_name, l1d_hits, l1d_misses, l1i_hits, l1i_misses, l2_hits, l2_misses);
    $display("%s: %0d walk-context cycles, %0d PTE reads, %0d AtomicCompares, %0d checks",
             test_name, walk_busy_cycles, u_axi.read_count, u_axi.atomic_count,
             u_chk.check_count);
    if (total == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors", test_name, total);
    $finish;
  endtask

  `include "tb_tests.svh"

  // Build the environment and run the chosen test
  initial begin
    cycle = 0;
    l1d_hits = 0;
    l1d_misses = 0;
    l1i_hits = 0;
    l1i_misses = 0;
    l2_hits = 0;
    l2_misses = 0;
    walk_busy_cycles = 0;
    stall_cycles = 0;
    test_errors = 0;
    bubble_percent = 0;
    present_in_reset = 0;
    mem = new();
    model = new(mem);
    sb = new(model, mem, NumCores);
    sb.clear_counts();
    store = new(mem);
    axi_knobs = new();
    chk_knobs = new();
    u_axi.store = store;
    u_axi.knobs = axi_knobs;
    race_observer = new(sb);
    u_axi.observer = race_observer;
    u_chk.knobs = chk_knobs;
    pool = new(ppn_t'(44'h80000), 64'h40000);
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if ($test$plusargs("verbose")) sb.verbose = 1;
    dry_run = $test$plusargs("dry_run");
    trace_mem = $test$plusargs("trace_mem");
    $display("%s: %0d cores, %0d slices, %0d walkers, %0d DTLB entries, %0d AXI IDs", test_name,
             NumCores, Cfg.NumSlices, Cfg.NumWalkers, Cfg.DtlbEntries, Cfg.AxiIds);
    rst_n = 1'b0;
    run_test(test_name);
    finish_test();
  end

endmodule
