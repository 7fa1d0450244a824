// System-level testbench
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

module tb_sys;
  import alp_pkg::*;
  import alp_tb_pkg::*;
  import alp_ref_pkg::*;
  import alp_toptb_pkg::*;
  import alp_sys_pkg::*;

  // Configuration under test
  function automatic alp_cfg_t sys_cfg();
    alp_cfg_t cfg = AlpDefaultCfg;
    cfg.NumCores = `ALP_CORES;
    cfg.NumSlices = `ALP_SLICES;
    cfg.NumWalkers = `ALP_WALKERS;
    cfg.DtlbEntries = `ALP_DTLB;
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = sys_cfg();
  localparam int NumCores = Cfg.NumCores;
  localparam int NumSlices = Cfg.NumSlices;
  localparam longint DefaultWatchdog = 300000;
  localparam int RequestBound = 40000;
  localparam int FenceBound = 4000;
  localparam int ApbWaitBound = 16;

  // Memory layout of the tests
  localparam ppn_t TablePoolFirst = ppn_t'(44'h40000);
  localparam longint unsigned TablePoolPages = 64'h40000;
  localparam ppn_t DescPoolFirst = ppn_t'(44'h1000);
  localparam longint unsigned DescPoolPages = 64'h1000;
  localparam paddr_t SummaryBase = paddr_t'(56'h10_0000);
  localparam int unsigned TagRegions = 32768;
  localparam ppn_t DataFirst = ppn_t'(44'h100000);
  localparam ppn_t DataLast = ppn_t'(44'hFFFFFF);
  localparam ppn_t GuestTableFirst = ppn_t'(44'h10000);
  localparam paddr_t GuestTableRange = paddr_t'(56'h1_0000_0000);
  localparam paddr_t GuestTableRangeBytes = paddr_t'(56'h400_0000);
  localparam longint unsigned GuestTablePages = 64'h10000;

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
  sys_checker scoreboard;
  alp_image_store store;
  alp_axi_knobs axi_knobs;
  alp_chk_knobs chk_knobs;
  alp_page_pool pool;
  alp_page_pool desc_pool;
  alp_tag_builder tags;
  sys_space spaces[$];
  string test_name;
  int test_errors;
  longint watchdog_cycles;

  // Lookup driver state
  sys_lookup port_queue[NumCores][PortsPerCore][$];
  sys_lookup presented[NumCores][PortsPerCore];
  bit present_in_reset;

  // Fence driver state
  sys_fence fence_queue[NumCores][$];
  sys_fence fence_presented[NumCores];
  sys_fence fence_waiting[NumCores][$];
  int fence_next_id[NumCores];
  int fences_acked;

  // Tag-policy commands pushed and not yet seen complete
  sys_command commands[$];
  int commands_pushed;
  int commands_seen_done;

  // Background traffic
  bit traffic_on;
  int traffic_depth;
  int traffic_store_percent;
  int traffic_fetch_percent;
  sys_page traffic_pages[NumCores][$];

  // Cyclic traffic of the benchmarks
  bit cyclic_on;
  vaddr_t cyclic_vas[NumCores][$];
  xlate_ctx_t cyclic_ctx[NumCores];
  int cyclic_pos[NumCores];
  int cyclic_sweep[NumCores];

  // Monitors
  int ar_count[paddr_t];
  longint read_classes[4];
  int aw_count[paddr_t];
  longint l2_lookups;
  longint l2_hit_count;
  longint shootdown_starts;
  longint shootdown_dones;
  longint last_shootdown_done;
  longint walk_busy_cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a hung test
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = DefaultWatchdog;
    wait (cycle >= watchdog_cycles);
    $display("FAIL %s: watchdog after %0d cycles, %0d lookups pending", test_name,
             watchdog_cycles, scoreboard.pending());
    $fatal(1, "watchdog");
  end

  // Count cycles from time zero
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (scoreboard != null) scoreboard.tracker.now = cycle;
  end

  // Random tag unique among the core's outstanding and presented lookups
  function automatic int take_tag(int core);
    int start = $urandom_range(NumTags - 1, 0);
    for (int step = 0; step < NumTags; step++) begin
      int tag = (start + step) % NumTags;
      bit busy = !scoreboard.tag_free(core, tag);
      for (int port = 0; port < PortsPerCore; port++) begin
        if (presented[core][port] != null && int'(presented[core][port].req.tag) == tag) busy = 1;
      end
      if (!busy) return tag;
    end
    return -1;
  endfunction

  // Queue a lookup on a core port
  function automatic sys_lookup push(int core, int port, vaddr_t vaddr, access_e access,
                                     xlate_ctx_t ctx, bit strict = 1'b0, string label = "");
    sys_lookup lookup = new();
    lookup.core = core;
    lookup.port = port;
    lookup.req = '0;
    lookup.req.vaddr = vaddr;
    lookup.req.access = (port == ItlbPort) ? ACC_FETCH : access;
    lookup.req.ctx = ctx;
    lookup.strict = strict;
    lookup.label = label;
    port_queue[core][port].push_back(lookup);
    return lookup;
  endfunction

  // Lookups queued and not yet accepted
  function automatic int queued();
    int count = 0;
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) count += port_queue[core][port].size();
    end
    return count;
  endfunction

  function automatic bit busy_ports();
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) if (presented[core][port] != null) return 1;
    end
    return 0;
  endfunction

  // Present the head of a port queue
  function automatic void present(int core, int port);
    int tag;
    presented[core][port] = null;
    if (port_queue[core][port].size() == 0) return;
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
            scoreboard.accept(presented[core][port], cycle);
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

  // Check every response
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        for (int port = 0; port < DtlbLookupPorts; port++) begin
          if (harness.dtlb_rsp_valid[core][port]) scoreboard.respond(core, port, harness.dtlb_rsp[core][port], cycle);
        end
        if (harness.itlb_rsp_valid[core]) scoreboard.respond(core, ItlbPort, harness.itlb_rsp[core], cycle);
      end
      if (cycle % 1024 == 0) void'(scoreboard.overdue(cycle, RequestBound));
    end
  end

  // Queue a fence on a core's fence port
  function automatic sys_fence send_fence(int core, fence_req_t req);
    sys_fence fence = new();
    fence.core = core;
    fence.req = req;
    fence.op_index = -1;
    fence_queue[core].push_back(fence);
    return fence;
  endfunction

  // Drive the fence ports and take the acknowledgments
  always @(posedge clk) begin
    for (int core = 0; core < NumCores; core++) begin
      if (!rst_n && !present_in_reset) begin
        fence_presented[core] = null;
      end else begin
        if (rst_n && harness.fence_req_valid[core] && harness.fence_req_ready[core] && fence_presented[core] != null) begin
          automatic sys_fence fence = fence_presented[core];
          fence.accepted = 1;
          fence.accept_cycle = cycle;
          if (fence.req.op != FENCE_INVAL_IR) begin
            fence.op_index = scoreboard.op_start(inv_of_fence(core, fence.req), cycle);
          end
          fence_waiting[core].push_back(fence);
          fence_presented[core] = null;
        end
        if (rst_n && harness.fence_ack_valid[core]) take_ack(core);
        if (fence_presented[core] == null && fence_queue[core].size() > 0 &&
            fence_waiting[core].size() < FenceIds - 1) begin
          fence_presented[core] = fence_queue[core].pop_front();
          fence_presented[core].req.id = fence_id_t'(fence_next_id[core]);
          fence_next_id[core] = (fence_next_id[core] + 1) % FenceIds;
          fence_presented[core].present_cycle = cycle;
        end
      end
      harness.fence_req_valid[core] <= fence_presented[core] != null;
      if (fence_presented[core] != null) harness.fence_req[core] <= fence_presented[core].req;
    end
  end

  // One acknowledgment, which must name the oldest fence of the core
  function automatic void take_ack(int core);
    sys_fence fence;
    if (fence_waiting[core].size() == 0) begin
      test_errors++;
      $error("%s: core %0d fence acknowledgment %0d with no fence outstanding", test_name, core,
             harness.fence_ack[core].id);
      return;
    end
    fence = fence_waiting[core].pop_front();
    if (harness.fence_ack[core].id != fence.req.id) begin
      test_errors++;
      $error("%s: core %0d acknowledged fence %0d, the oldest outstanding is %0d (%s)", test_name,
             core, harness.fence_ack[core].id, fence.req.id, fence_string(fence.req));
    end
    if (cycle <= fence.accept_cycle) begin
      test_errors++;
      $error("%s: core %0d fence %0d acknowledged in the cycle it was accepted", test_name, core,
             fence.req.id);
    end
    fence.acked = 1;
    fence.ack_cycle = cycle;
    fences_acked++;
    scoreboard.op_done(fence.op_index, cycle);
  endfunction

  // Wait for a fence's acknowledgment
  task automatic wait_fence(sys_fence fence, int bound = FenceBound);
    longint start = cycle;
    while (!fence.acked && cycle - start < longint'(bound)) @(posedge clk);
    if (!fence.acked) begin
      test_errors++;
      $error("%s: core %0d fence %s not acknowledged after %0d cycles", test_name, fence.core,
             fence_string(fence.req), bound);
    end
  endtask

  // Send a fence and wait for it
  task automatic fence_and_wait(int core, fence_req_t req, output sys_fence fence);
    fence = send_fence(core, req);
    wait_fence(fence);
  endtask

  // Fences queued or waiting for an acknowledgment
  function automatic int fences_pending();
    int count = 0;
    for (int core = 0; core < NumCores; core++) begin
      count += fence_queue[core].size() + fence_waiting[core].size();
      if (fence_presented[core] != null) count++;
    end
    return count;
  endfunction

  // Drive APB idle between accesses
  initial harness.apb_req = '0;

  // One APB transfer, setup phase from the next falling edge
  task automatic apb_access(input bit write, input logic [ApbAddrWidth-1:0] addr,
                            input logic [ApbDataWidth-1:0] data,
                            input logic [ApbDataWidth/8-1:0] strb,
                            output logic [ApbDataWidth-1:0] rdata, output bit slverr,
                            input logic [2:0] prot = 3'b000);
    apb_req_t req = '0;
    int waits = 0;
    req.psel = 1'b1;
    req.pwrite = write;
    req.paddr = addr;
    req.pwdata = write ? data : '0;
    req.pstrb = write ? strb : '0;
    req.pprot = prot;
    @(negedge clk);
    harness.apb_req = req;
    @(negedge clk);
    harness.apb_req.penable = 1'b1;
    forever begin
      @(posedge clk);
      if (harness.apb_rsp.pready) break;
      waits++;
      if (waits > ApbWaitBound) break;
    end
    rdata = harness.apb_rsp.prdata;
    slverr = harness.apb_rsp.pslverr;
    if (waits != 0) begin
      test_errors++;
      $error("%s: APB %s of %h took %0d wait states", test_name, write ? "write" : "read", addr,
             waits);
    end
    @(negedge clk);
    harness.apb_req = '0;
  endtask

  // Register write, with the error response returned
  task automatic reg_write(input logic [ApbAddrWidth-1:0] addr, input logic [ApbDataWidth-1:0] data,
                           output bit slverr, input logic [ApbDataWidth/8-1:0] strb = '1);
    logic [ApbDataWidth-1:0] unused;
    apb_access(1'b1, addr, data, strb, unused, slverr);
  endtask

  // Register read, with the error response returned
  task automatic reg_read(input logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data,
                          output bit slverr);
    apb_access(1'b0, addr, '0, '0, data, slverr);
  endtask

  // Register write that must succeed
  task automatic reg_set(input logic [ApbAddrWidth-1:0] addr, input logic [ApbDataWidth-1:0] data);
    bit slverr;
    reg_write(addr, data, slverr);
    check(!slverr, $sformatf("write of %h to register %h refused", data, addr));
  endtask

  // Register read that must succeed
  task automatic reg_get(input logic [ApbAddrWidth-1:0] addr, output logic [ApbDataWidth-1:0] data);
    bit slverr;
    reg_read(addr, data, slverr);
    check(!slverr, $sformatf("read of register %h refused", addr));
  endtask

  // Write CTRL and tell the scoreboard
  task automatic set_ctrl_reg(bit tag_enable, bit shared_ids);
    ctrl_t value = scoreboard.ctrl;
    reg_set(RegCtrl, {30'b0, shared_ids, tag_enable});
    value.tag_enable = tag_enable;
    value.shared_ids = shared_ids;
    scoreboard.set_ctrl(value, cycle);
  endtask

  // Point the block at a summary table, tagging off while the halves change
  task automatic program_tag_table(paddr_t base, longint unsigned regions, bit enable);
    ctrl_t value;
    set_ctrl_reg(1'b0, scoreboard.ctrl.shared_ids);
    reg_set(RegTagBaseLo, base[31:0]);
    reg_set(RegTagBaseHi, 32'(base[PaWidth-1:32]));
    reg_set(RegTagRegionsLo, regions[31:0]);
    reg_set(RegTagRegionsHi, 32'(regions[34:32]));
    value = scoreboard.ctrl;
    value.tag_base = base;
    value.tag_regions = (PaWidth - 21)'(regions);
    scoreboard.set_ctrl(value, cycle);
    if (enable) set_ctrl_reg(1'b1, scoreboard.ctrl.shared_ids);
  endtask

  // Push a tag-policy command for pages first .. first + count - 1
  task automatic push_command(input ppn_t first, input longint unsigned count, output bit slverr,
                              output sys_command command);
    paddr_t base = paddr_t'(first) << PageOffsetWidth;
    longint unsigned last_page;
    reg_set(RegCmdBaseLo, base[31:0]);
    reg_set(RegCmdBaseHi, 32'(base[PaWidth-1:32]));
    reg_set(RegCmdPagesLo, count[31:0]);
    reg_set(RegCmdPagesHi, 32'(count[43:32]));
    reg_write(RegCmdPush, 32'h1, slverr);
    command = null;
    if (slverr) return;
    command = new();
    command.first = first;
    last_page = longint'(first) + count - 1;
    if (last_page > longint'({PpnWidth{1'b1}}) || last_page < longint'(first)) begin
      last_page = longint'({PpnWidth{1'b1}});
    end
    command.last = ppn_t'(last_page);
    command.push_cycle = cycle;
    command.order = commands_pushed++;
    command.op_index = scoreboard.op_start(inv_of_command(command.first, command.last), cycle);
    commands.push_back(command);
  endtask

  // Read CMD_STATUS and mark the commands it counts as complete
  task automatic read_status(output logic [ApbDataWidth-1:0] status);
    int done_count;
    reg_get(RegCmdStatus, status);
    done_count = int'(status[StatusDoneLsb+:StatusDoneWidth]);
    while (commands_seen_done < done_count && commands.size() > 0) begin
      sys_command command = commands.pop_front();
      command.done = 1;
      command.seen_done_cycle = cycle;
      scoreboard.op_done(command.op_index, cycle + 1);
      commands_seen_done++;
    end
  endtask

  // Poll CMD_STATUS until every pushed command is counted
  task automatic wait_commands(int bound = 20000);
    longint start = cycle;
    logic [ApbDataWidth-1:0] status;
    do begin
      read_status(status);
    end while (commands.size() > 0 && cycle - start < longint'(bound));
    if (commands.size() > 0) begin
      test_errors++;
      $error("%s: %0d tag-policy commands not complete after %0d cycles (status %h)", test_name,
             commands.size(), bound, status);
    end
  endtask

  // Monitor memory traffic and events
  always @(posedge clk) begin
    if (rst_n) begin
      if (harness.axi_ar_valid && harness.axi_ar_ready) begin
        automatic paddr_t addr = {harness.axi_ar.addr[PaWidth-1:3], 3'b000};
        ar_count[addr] = ar_count.exists(addr) ? ar_count[addr] + 1 : 1;
        read_classes[read_class(addr)]++;
      end
      if (harness.axi_aw_valid && harness.axi_aw_ready) begin
        automatic paddr_t addr = {harness.axi_aw.addr[PaWidth-1:3], 3'b000};
        aw_count[addr] = aw_count.exists(addr) ? aw_count[addr] + 1 : 1;
      end
      for (int slice = 0; slice < NumSlices; slice++) begin
        l2_lookups += longint'(events.l2_hits[slice]) + longint'(events.l2_misses[slice]);
        l2_hit_count += longint'(events.l2_hits[slice]);
      end
      walk_busy_cycles += longint'(events.walks_busy);
      if (events.shootdown_start) shootdown_starts++;
      if (events.shootdown_done) begin
        shootdown_dones++;
        last_shootdown_done = cycle;
      end
      if (scoreboard != null) scoreboard.channel(events.shootdown_start, events.shootdown_done, cycle);
    end
  end

  // Trace memory traffic and invalidations with +trace_mem
  bit trace_mem;
  always @(posedge clk) begin
    if (rst_n && trace_mem) begin
      if (harness.axi_ar_valid && harness.axi_ar_ready) $display("[%0d] AR id %0d addr %h", cycle, harness.axi_ar.id, harness.axi_ar.addr);
      if (harness.axi_aw_valid && harness.axi_aw_ready) $display("[%0d] AW id %0d addr %h", cycle, harness.axi_aw.id, harness.axi_aw.addr);
      if (harness.axi_r_valid && harness.axi_r_ready) $display("[%0d] R id %0d", cycle, harness.axi_r.id);
      if (events.shootdown_start) $display("[%0d] shootdown start", cycle);
      if (events.shootdown_done) $display("[%0d] shootdown done", cycle);
      for (int core = 0; core < NumCores; core++) begin
        if (harness.fence_req_valid[core] && harness.fence_req_ready[core]) begin
          $display("[%0d] core %0d fence %0d accepted: %s", cycle, core, harness.fence_req[core].id,
                   fence_string(harness.fence_req[core]));
        end
        if (harness.fence_ack_valid[core]) $display("[%0d] core %0d fence %0d acknowledged", cycle, core,
                                            harness.fence_ack[core].id);
      end
    end
  end

  // Class of a memory read: table pool, 64 MiB guest table range, tag summary, other
  function automatic int read_class(paddr_t addr);
    paddr_t pool_first = paddr_t'(TablePoolFirst) << PageOffsetWidth;
    paddr_t pool_last = pool_first + (paddr_t'(TablePoolPages) << PageOffsetWidth);
    if (addr >= pool_first && addr < pool_last) return 0;
    if (addr >= GuestTableRange && addr < GuestTableRange + GuestTableRangeBytes) return 1;
    if (addr >= SummaryBase && addr < SummaryBase + paddr_t'(8 * TagRegions)) return 2;
    return 3;
  endfunction

  // Reads of a word seen on AR
  function automatic int reads_of(paddr_t addr);
    paddr_t word = {addr[PaWidth-1:3], 3'b000};
    return ar_count.exists(word) ? ar_count[word] : 0;
  endfunction

  // AtomicCompares of a word seen on AW
  function automatic int updates_of(paddr_t addr);
    paddr_t word = {addr[PaWidth-1:3], 3'b000};
    return aw_count.exists(word) ? aw_count[word] : 0;
  endfunction

  // Keep every core's queues topped up with random lookups while traffic is on
  always @(posedge clk) begin
    if (rst_n && traffic_on) begin
      for (int core = 0; core < NumCores; core++) begin
        if (traffic_pages[core].size() == 0) continue;
        for (int port = 0; port < PortsPerCore; port++) begin
          while (port_queue[core][port].size() < traffic_depth) begin
            automatic sys_page page = traffic_pages[core][$urandom_range(traffic_pages[core].size() - 1, 0)];
            void'(push(core, port, spaces[page.space].piece_va(page), random_access(),
                       spaces[page.space].ctx));
          end
        end
      end
    end
  end

  // Keep the DTLB ports busy with cyclic sweeps over each core's pages
  always @(posedge clk) begin
    if (rst_n && cyclic_on) begin
      for (int core = 0; core < NumCores; core++) begin
        if (cyclic_vas[core].size() == 0) continue;
        for (int port = 0; port < DtlbLookupPorts; port++) begin
          while (port_queue[core][port].size() < 2) begin
            automatic vaddr_t va = cyclic_vas[core][cyclic_pos[core]];
            automatic int offset = (cyclic_sweep[core] % 64) * 8;
            void'(push(core, port, va + vaddr_t'(offset), ACC_LOAD,
                       cyclic_ctx[core]));
            cyclic_pos[core]++;
            if (cyclic_pos[core] == cyclic_vas[core].size()) begin
              cyclic_pos[core] = 0;
              cyclic_sweep[core]++;
            end
          end
        end
      end
    end
  end

  // Random access kind of background traffic
  function automatic access_e random_access();
    int draw = $urandom_range(99, 0);
    if (draw < traffic_store_percent) return (draw % 3 == 0) ? ACC_AMO : ACC_STORE;
    return ACC_LOAD;
  endfunction

  // Reset checks and events of the harness, under the names the tests use
  int reset_checks;
  events_t events;
  assign reset_checks = harness.reset_checks;
  assign events = harness.events;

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

  // Print progress of a phase
  function automatic void phase(string text);
    $display("[%0d] %s: %s", cycle, test_name, text);
  endfunction

  // Wait a number of cycles
  task automatic wait_cycles(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Wait until every queued lookup has its response
  task automatic drain(int bound = 60000);
    longint start = cycle;
    while ((queued() > 0 || scoreboard.pending() > 0 || busy_ports()) && cycle - start < longint'(bound)) begin
      @(posedge clk);
    end
    if (queued() > 0 || scoreboard.pending() > 0 || busy_ports()) begin
      test_errors++;
      $error("%s: %0d queued and %0d pending lookups after %0d cycles", test_name, queued(),
             scoreboard.pending(), bound);
    end
  endtask

  // Wait until every fence is acknowledged
  task automatic drain_fences(int bound = 20000);
    longint start = cycle;
    while (fences_pending() > 0 && cycle - start < longint'(bound)) @(posedge clk);
    if (fences_pending() > 0) begin
      test_errors++;
      $error("%s: %0d fences not acknowledged after %0d cycles", test_name, fences_pending(),
             bound);
    end
  endtask

  // Forget requests, fences and commands lost in a reset
  function automatic void forget_in_flight();
    scoreboard.clear();
    scoreboard.forget_history();
    scoreboard.ctrl = '0;
    commands.delete();
    commands_pushed = 0;
    commands_seen_done = 0;
    for (int core = 0; core < NumCores; core++) begin
      fence_waiting[core].delete();
      fence_next_id[core] = 0;
    end
  endfunction

  // Reset the block and its models
  task automatic reset_dut(int cycles = 4);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    forget_in_flight();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Random host page of a size inside the data range
  function automatic ppn_t host_page(page_size_e size);
    longint unsigned pages = alp_size_pages(size);
    longint unsigned span = (longint'(DataLast) - longint'(DataFirst) + 1) / pages;
    longint unsigned pick = {$urandom, $urandom} % span;
    return DataFirst + ppn_t'(pick * pages);
  endfunction

  // New address spaces
  function automatic sys_space new_single(atp_mode_t mode, asid_t asid, bit adue = 1'b1);
    sys_space space = new();
    space.single(mem, pool, mode, asid, adue);
    space.index = spaces.size();
    spaces.push_back(space);
    return space;
  endfunction

  function automatic sys_space new_guest(atp_mode_t vs_mode, asid_t asid, atp_mode_t g_mode,
                                         vmid_t vmid, alp_page_pool guest_pool = null,
                                         pte_t table_flags = alp_pte_flags("VRWUAD"),
                                         bit adue = 1'b1);
    sys_space space = new();
    if (guest_pool == null) guest_pool = new(GuestTableFirst, GuestTablePages);
    space.guest(mem, pool, guest_pool, vs_mode, asid, g_mode, vmid, ppn_t'(44'h100000),
                table_flags, adue);
    space.index = spaces.size();
    spaces.push_back(space);
    return space;
  endfunction

  function automatic sys_space new_machine();
    sys_space space = new();
    space.machine();
    space.index = spaces.size();
    spaces.push_back(space);
    return space;
  endfunction

  // Page of a machine-mode space: the host page itself, looked up Bare
  function automatic sys_page bare_page(sys_space space, ppn_t host, page_size_e size);
    sys_page page = new();
    page.space = space.index;
    page.va = vaddr_t'(host) << PageOffsetWidth;
    page.size = size;
    page.ppn = host;
    page.host = host;
    space.pages.push_back(page);
    return page;
  endfunction

  // Look up a page from a core and require the current translation
  function automatic sys_lookup probe(int core, sys_page page, access_e access = ACC_LOAD,
                                      int piece = -1, string label = "probe", int port = -1);
    int use_port = (port >= 0) ? port : ((access == ACC_FETCH) ? ItlbPort : 0);
    return push(core, use_port, spaces[page.space].piece_va(page, piece), access,
                spaces[page.space].ctx, 1'b1, label);
  endfunction

  // Give every core the same list of traffic pages
  function automatic void traffic_all(sys_page pages[$]);
    for (int core = 0; core < NumCores; core++) traffic_pages[core] = pages;
  endfunction

  // Start a test from reset with default knobs
  task automatic start_test();
    axi_knobs.read_latency_min = 1;
    axi_knobs.read_latency_max = 20;
    axi_knobs.write_latency_min = 1;
    axi_knobs.write_latency_max = 20;
    reset_dut();
    scoreboard.clear_counts();
  endtask

  // Print the verdict
  task automatic finish_test();
    int total = test_errors + scoreboard.errors + harness.errors;
    $display("%s: %0d lookups accepted, %0d answered, %0d faults, %0d answered from before a change, %0d strict",
             test_name, scoreboard.accepted, scoreboard.answered, scoreboard.faults, scoreboard.old_answers,
             scoreboard.strict_answers);
    $display("%s: %0d fences acknowledged, %0d tag-policy commands, %0d shootdowns, %0d reset checks",
             test_name, fences_acked, commands_seen_done, shootdown_dones, reset_checks);
    $display("%s: %0d PTE and tag reads, %0d AtomicCompares, %0d checks, max latency %0d cycles, %0d answers after more than %0d",
             test_name, u_axi.read_count, u_axi.atomic_count, u_chk.check_count,
             scoreboard.max_latency, scoreboard.slow_answers, scoreboard.slow_bound);
    if (total == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d errors", test_name, total);
      $fatal(1, "%s failed", test_name);
    end
  endtask

  `include "sys_tests_fence.svh"
  `include "sys_tests_review.svh"
  `include "sys_tests_tag.svh"
  `include "sys_tests_bench.svh"
  `include "sys_tests_reset.svh"
  `include "sys_tests_closure.svh"
  `include "sys_tests_short.svh"
  `include "sys_tests_stream.svh"
  `include "sys_tests_enables.svh"
  `include "sys_tests_overlap.svh"
  `include "sys_tests_chain.svh"
  `include "sys_tests_faultorder.svh"
  `include "sys_tests_walk.svh"
  `include "sys_tests_vsdirty.svh"

  // Dispatch a test by name
  // Each test runs in a process of its own, so a simulator that inlines tasks
  // compiles it as a separate function instead of one function for all tests.
  task automatic run_test(string name);
    case (name)
      "fence_random": fork test_fence_random(); join_none
      "r1_gstage_fracture": fork test_r1_gstage_fracture(); join_none
      "r1_tag_fracture": fork test_r1_tag_fracture(); join_none
      "r1_1g_pieces": fork test_r1_1g_pieces(); join_none
      "r2_stale_fill": fork test_r2_stale_fill(); join_none
      "r7_table_end": fork test_r7_table_end(); join_none
      "s2_gstage_dirty": fork test_s2_gstage_dirty(); join_none
      "s3_remap_d0": fork test_s3_remap_d0(); join_none
      "s3_superpage_over_pieces": fork test_s3_superpage_over_pieces(); join_none
      "s4_private_ids": fork test_s4_private_ids(); join_none
      "s6_cow_store": fork test_s6_cow_store(); join_none
      "tag_policy": fork test_tag_policy(); join_none
      "regs": fork test_regs(); join_none
      "bench_shootdown": fork test_bench_shootdown(); join_none
      "bench_tag_policy": fork test_bench_tag_policy(); join_none
      "bench_walks": fork test_bench_walks(); join_none
      "reset": fork test_reset(); join_none
      "axi_error_walks": fork test_axi_error_walks(); join_none
      "leaf_tag_window": fork test_leaf_tag_window(); join_none
      "s5_gvma_stream": fork test_s5_gvma_stream(); join_none
      "terapage_vs": fork test_terapage_vs(); join_none
      "terapage_g": fork test_terapage_g(); join_none
      "global_asid_fence": fork test_global_asid_fence(); join_none
      "short_paths": fork test_short_paths(); join_none
      "store_priv_l1": fork test_store_priv_l1(); join_none
      "store_priv_stream": fork test_store_priv_stream(); join_none
      "walk_op_stream": fork test_walk_op_stream(); join_none
      "park_stream": fork test_park_stream(); join_none
      "fence_spin": fork test_fence_spin(); join_none
      "shared_adue": fork test_shared_adue(); join_none
      "shared_pbmte": fork test_shared_pbmte(); join_none
      "shared_pbmte_guest": fork test_shared_pbmte_guest(); join_none
      "superpage_over_leaf": fork test_superpage_over_leaf(); join_none
      "park_fill_busy": fork test_park_fill_busy(); join_none
      "slow_walk_ops": fork test_slow_walk_ops(); join_none
      "slice_fan_in": fork test_slice_fan_in(); join_none
      "store_priv_park": fork test_store_priv_park(); join_none
      "fault_order": fork test_fault_order(); join_none
      "gstage_refused_a": fork test_gstage_refused_a(); join_none
      "bare_g_dirty": fork test_bare_g_dirty(); join_none
      "vsdirty_refused_d", "vsdirty_refused_d_gro", "vsdirty_order", "vsdirty_g_readonly", "vsdirty_shared_walk", "vsdirty_sum_merge": fork test_vsdirty(name); join_none
      default: begin
        $display("FAIL %s: no such test", name);
        $fatal(1, "unknown test %s", name);
      end
    endcase
    wait fork;
  endtask

  // Build the environment and run the chosen test
  initial begin
    cycle = 0;
    test_errors = 0;
    present_in_reset = 0;
    traffic_on = 0;
    traffic_depth = 2;
    traffic_store_percent = 30;
    cyclic_on = 0;
    fences_acked = 0;
    commands_pushed = 0;
    commands_seen_done = 0;
    l2_lookups = 0;
    l2_hit_count = 0;
    shootdown_starts = 0;
    shootdown_dones = 0;
    last_shootdown_done = 0;
    walk_busy_cycles = 0;
    read_classes = '{0, 0, 0, 0};
    for (int core = 0; core < NumCores; core++) begin
      fence_next_id[core] = 0;
      harness.fence_req_valid[core] = 1'b0;
      harness.fence_req[core] = '0;
      harness.itlb_req_valid[core] = 1'b0;
      harness.itlb_req[core] = '0;
      cyclic_pos[core] = 0;
      cyclic_sweep[core] = 0;
      for (int port = 0; port < DtlbLookupPorts; port++) begin
        harness.dtlb_req_valid[core][port] = 1'b0;
        harness.dtlb_req[core][port] = '0;
      end
    end
    mem = new();
    model = new(mem);
    scoreboard = new(model, mem);
    store = new(mem);
    axi_knobs = new();
    chk_knobs = new();
    u_axi.store = store;
    u_axi.knobs = axi_knobs;
    u_chk.knobs = chk_knobs;
    pool = new(TablePoolFirst, TablePoolPages);
    desc_pool = new(DescPoolFirst, DescPoolPages);
    tags = new(mem, desc_pool, SummaryBase, TagRegions);
    if (!$value$plusargs("test=%s", test_name)) test_name = "fence_random";
    if ($test$plusargs("verbose")) scoreboard.verbose = 1;
    trace_mem = $test$plusargs("trace_mem");
    void'($value$plusargs("slow_bound=%d", scoreboard.slow_bound));
    void'($value$plusargs("slow_prints=%d", scoreboard.slow_prints));
    $display("%s: %0d cores, %0d slices, %0d walkers, %0d DTLB entries", test_name, NumCores,
             NumSlices, Cfg.NumWalkers, Cfg.DtlbEntries);
    rst_n = 1'b0;
    run_test(test_name);
    finish_test();
  end

endmodule
