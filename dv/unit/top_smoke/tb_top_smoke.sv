// Top-level connectivity smoke test
module tb_top_smoke;
  import alp_pkg::*;

  // Small configuration
  function automatic alp_cfg_t smoke_cfg();
    alp_cfg_t cfg;
    cfg = AlpDefaultCfg;
    cfg.NumCores = 2;
    cfg.NumSlices = 2;
    cfg.NumWalkers = 4;
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = smoke_cfg();
  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned ResponseCycles = 2000;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned WordOffsetWidth = 3;
  localparam logic [31:0] IdValue = 32'h414C_0100;
  localparam int unsigned Sv39Levels = 3;
  localparam int unsigned Sv39IndexWidth = 9;
  localparam int unsigned ShootdownCycles = 48;

  // Page tables and the two lookups
  localparam paddr_t RootTable = 56'h0000_0080_0000_0000;
  localparam paddr_t MidTable = 56'h0000_0080_0000_1000;
  localparam paddr_t LeafTable = 56'h0000_0080_0000_2000;
  localparam ppn_t DataPage = 44'h0_0009_1234;
  localparam ppn_t MovedPage = 44'h0_000a_5678;
  localparam asid_t SmokeAsid = 16'h0005;
  localparam vaddr_t BareAddr = 64'h0000_0012_3456_789c;
  localparam vaddr_t Sv39Addr = 64'h0000_0000_4020_3abc;
  localparam paddr_t LeafPte = LeafTable + paddr_t'(Sv39Addr[20:12]) * WordBytes;

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned memory_reads;
  int unsigned leaf_reads;
  int unsigned l1_hit_events;
  int unsigned l1_miss_events;
  int unsigned l2_miss_events;
  int unsigned busy_cycles;
  int unsigned shootdown_starts;
  int unsigned shootdown_dones;

  alp_top_harness #(
      .Cfg(Cfg)
  ) harness (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL top_smoke: watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Memory image, 8-byte words
  logic [63:0] memory[paddr_t];

  function automatic logic [63:0] read_word(paddr_t addr);
    paddr_t aligned;
    aligned = {addr[PaWidth-1:WordOffsetWidth], WordOffsetWidth'(0)};
    return memory.exists(aligned) ? memory[aligned] : '0;
  endfunction

  // Page-table entry pointing to a table, or a readable and writable leaf
  function automatic pte_t make_pte(ppn_t ppn, logic leaf);
    pte_t pte;
    pte = '0;
    pte.ppn = ppn;
    pte.v = 1'b1;
    if (leaf) begin
      pte.r = 1'b1;
      pte.w = 1'b1;
      pte.a = 1'b1;
      pte.d = 1'b1;
    end
    return pte;
  endfunction

  // Sv39 reference walk of the image, as the privileged specification describes it
  function automatic paddr_t sv39_translate(ppn_t root, vaddr_t va);
    paddr_t table_base;
    pte_t pte;
    int level;
    table_base = paddr_t'(root) << PageOffsetWidth;
    for (level = Sv39Levels - 1; level >= 0; level--) begin
      pte = pte_t'(read_word(table_base + paddr_t'(
          va[PageOffsetWidth+level*Sv39IndexWidth+:Sv39IndexWidth]) * WordBytes));
      if (!pte.v || pte.r || pte.x) break;
      table_base = paddr_t'(pte.ppn) << PageOffsetWidth;
    end
    if (level != 0 || !pte.v || !pte.r) begin
      $display("FAIL top_smoke: smoke page table holds no readable 4 KiB leaf");
      $fatal(1, "page table");
    end
    return {pte.ppn, va[PageOffsetWidth-1:0]};
  endfunction

  // Check port: allow everything, answer in order after one cycle
  chk_req_t chk_pending[$];

  assign harness.chk_req_ready = rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harness.chk_rsp_valid <= 1'b0;
      harness.chk_rsp <= '0;
      chk_pending.delete();
    end else begin
      harness.chk_rsp_valid <= 1'b0;
      if (chk_pending.size() != 0) begin
        void'(chk_pending.pop_front());
        harness.chk_rsp_valid <= 1'b1;
        harness.chk_rsp <= '{allow: 1'b1, atomic_ok: 1'b1};
      end
      if (harness.chk_req_valid && harness.chk_req_ready) chk_pending.push_back(harness.chk_req);
    end
  end

  // AXI reads in order, no writes expected
  axi_ar_t ar_pending[$];

  assign harness.axi_ar_ready = rst_n;
  assign harness.axi_aw_ready = rst_n;
  assign harness.axi_w_ready = rst_n;
  assign harness.axi_b_valid = 1'b0;
  assign harness.axi_b = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harness.axi_r_valid <= 1'b0;
      harness.axi_r <= '0;
      ar_pending.delete();
    end else begin
      if (harness.axi_r_valid && harness.axi_r_ready) harness.axi_r_valid <= 1'b0;
      if ((!harness.axi_r_valid || harness.axi_r_ready) && ar_pending.size() != 0) begin
        axi_ar_t ar;
        logic [63:0] word;
        ar   = ar_pending.pop_front();
        word = read_word(paddr_t'(ar.addr));
        harness.axi_r_valid <= 1'b1;
        harness.axi_r.id <= ar.id;
        harness.axi_r.data <= ar.addr[3] ? {word, 64'h0} : {64'h0, word};
        harness.axi_r.resp <= AxiRespOkay;
        harness.axi_r.last <= 1'b1;
        $display("[%0d] memory read %h = %h", cycle, ar.addr, word);
      end
      if (harness.axi_ar_valid && harness.axi_ar_ready) begin
        if (harness.axi_ar.len != 8'd0 || harness.axi_ar.size != 3'd3) begin
          $display("FAIL top_smoke: read burst len %0d size %0d", harness.axi_ar.len, harness.axi_ar.size);
          errors++;
        end
        ar_pending.push_back(harness.axi_ar);
        memory_reads++;
        if (paddr_t'(harness.axi_ar.addr) == LeafPte) leaf_reads++;
      end
      if (harness.axi_aw_valid || harness.axi_w_valid) begin
        $display("FAIL top_smoke: unexpected write on AXI at %h", harness.axi_aw.addr);
        errors++;
      end
    end
  end

  // Count events
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < Cfg.NumCores; core++) begin
        l1_hit_events += $countones(harness.events.l1d_hits[core]);
        l1_miss_events += $countones(harness.events.l1d_misses[core]);
      end
      l2_miss_events += $countones(harness.events.l2_misses);
      if (harness.events.walks_busy != '0) busy_cycles++;
      if (harness.events.shootdown_start) shootdown_starts++;
      if (harness.events.shootdown_done) shootdown_dones++;
    end
  end

  // Translation context of each lookup
  function automatic xlate_ctx_t machine_ctx();
    xlate_ctx_t ctx;
    ctx = '0;
    ctx.priv = PRIV_M;
    return ctx;
  endfunction

  function automatic xlate_ctx_t sv39_ctx();
    xlate_ctx_t ctx;
    ctx = '0;
    ctx.priv = PRIV_S;
    ctx.satp_mode = AtpSv39;
    ctx.satp_asid = SmokeAsid;
    ctx.satp_ppn = ppn_t'(RootTable >> PageOffsetWidth);
    return ctx;
  endfunction

  // Send one load lookup on a DTLB port and check its answer
  task automatic lookup(input int core, input int port, input req_tag_t tag, input vaddr_t va,
                        input xlate_ctx_t ctx, input paddr_t expected, input string name);
    int unsigned waited;
    lookup_rsp_t rsp;
    $display("[%0d] %s: core %0d port %0d sends %h", cycle, name, core, port, va);
    harness.dtlb_req[core][port] = '{tag: tag, vaddr: va, access : ACC_LOAD, hlvx: 1'b0, ctx: ctx};
    harness.dtlb_req_valid[core][port] = 1'b1;
    do @(posedge clk); while (!harness.dtlb_req_ready[core][port]);
    #1 harness.dtlb_req_valid[core][port] = 1'b0;
    waited = 1;
    while (!harness.dtlb_rsp_valid[core][port]) begin
      @(posedge clk);
      #1 waited++;
      if (waited > ResponseCycles) begin
        $display("FAIL top_smoke: %s got no response", name);
        $fatal(1, "no response");
      end
    end
    rsp = harness.dtlb_rsp[core][port];
    $display(
        "[%0d] %s: response tag %h fault %0d paddr %h (expected %h), %0d cycles after acceptance",
        cycle, name, rsp.tag, rsp.fault, rsp.paddr, expected, waited);
    if (rsp.tag !== tag || rsp.fault !== 1'b0 || rsp.paddr !== expected ||
        rsp.pbmt !== PBMT_PMA || rsp.tag_attr.mode !== TAG_OFF) begin
      $display("FAIL top_smoke: %s answered wrongly", name);
      errors++;
    end
    @(posedge clk);
    #1;
  endtask

  // Send one fence and wait for its acknowledgment
  task automatic fence(input int core, input fence_req_t request, input string name,
                       output int unsigned waited);
    $display("[%0d] %s: core %0d sends fence %0d", cycle, name, core, request.id);
    harness.fence_req[core] = request;
    harness.fence_req_valid[core] = 1'b1;
    do @(posedge clk); while (!harness.fence_req_ready[core]);
    #1 harness.fence_req_valid[core] = 1'b0;
    waited = 1;
    while (!harness.fence_ack_valid[core]) begin
      @(posedge clk);
      #1 waited++;
      if (waited > ResponseCycles) begin
        $display("FAIL top_smoke: %s got no acknowledgment", name);
        $fatal(1, "no fence acknowledgment");
      end
    end
    $display("[%0d] %s: acknowledged fence %0d after %0d cycles", cycle, name, harness.fence_ack[core].id,
             waited);
    if (harness.fence_ack[core].id !== request.id) begin
      $display("FAIL top_smoke: %s acknowledged the wrong fence", name);
      errors++;
    end
    @(posedge clk);
    #1;
  endtask

  // Stimulus
  initial begin
    paddr_t bare_expected;
    paddr_t sv39_expected;
    paddr_t moved_expected;
    fence_req_t request;
    int unsigned fence_cycles;
    cycle  = 0;
    errors = 0;
    for (int core = 0; core < Cfg.NumCores; core++) begin
      for (int port = 0; port < DtlbLookupPorts; port++) begin
        harness.dtlb_req_valid[core][port] = 1'b0;
        harness.dtlb_req[core][port] = '0;
      end
      harness.itlb_req_valid[core] = 1'b0;
      harness.itlb_req[core] = '0;
      harness.fence_req_valid[core] = 1'b0;
      harness.fence_req[core] = '0;
    end
    harness.apb_req = '0;

    // Build the Sv39 tables for one 4 KiB data page
    memory[RootTable+paddr_t'(Sv39Addr[38:30])*WordBytes] =
        make_pte(ppn_t'(MidTable >> PageOffsetWidth), 1'b0);
    memory[MidTable+paddr_t'(Sv39Addr[29:21])*WordBytes] =
        make_pte(ppn_t'(LeafTable >> PageOffsetWidth), 1'b0);
    memory[LeafTable+paddr_t'(Sv39Addr[20:12])*WordBytes] = make_pte(DataPage, 1'b1);
    bare_expected = paddr_t'(BareAddr);
    sv39_expected = sv39_translate(ppn_t'(RootTable >> PageOffsetWidth), Sv39Addr);

    // Reset, with every ready and request output low while it is asserted
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    if (harness.reset_checks == 0) begin
      $display("FAIL top_smoke: no output was checked in reset");
      errors++;
    end
    #1 rst_n = 1'b1;
    $display("[%0d] reset released", cycle);

    // A barrier in the first cycle after reset
    request = '0;
    request.id = 4'h3;
    request.op = FENCE_INVAL_IR;
    fence(1, request, "barrier after reset", fence_cycles);

    // Misses through the crossbar, slices, walker and memory port
    lookup(0, 0, 8'h11, BareAddr, machine_ctx(), bare_expected, "bare miss");
    lookup(1, 0, 8'h22, Sv39Addr, sv39_ctx(), sv39_expected, "sv39 miss");

    // The same pages again, now from the L1
    lookup(0, 1, 8'h33, BareAddr + 64'h8, machine_ctx(), bare_expected + paddr_t'(8), "bare hit");
    lookup(1, 1, 8'h44, Sv39Addr + 64'h10, sv39_ctx(), sv39_expected + paddr_t'(16), "sv39 hit");

    // Move the page, then a global single-page fence removes it from both cores and the slice
    memory[LeafPte] = make_pte(MovedPage, 1'b1);
    moved_expected = sv39_translate(ppn_t'(RootTable >> PageOffsetWidth), Sv39Addr);
    request = '0;
    request.id = 4'h7;
    request.op = FENCE_SFENCE_VMA;
    request.global_op = 1'b1;
    request.addr_valid = 1'b1;
    request.addr = Sv39Addr;
    request.asid_valid = 1'b1;
    request.asid = SmokeAsid;
    fence(0, request, "global sfence.vma", fence_cycles);
    if (fence_cycles > ShootdownCycles) begin
      $display("FAIL top_smoke: single-page shootdown took %0d cycles", fence_cycles);
      errors++;
    end
    lookup(1, 0, 8'h55, Sv39Addr + 64'h18, sv39_ctx(), moved_expected + paddr_t'(24), "sv39 moved");

    // Read the identification register
    harness.apb_req.psel = 1'b1;
    @(posedge clk);
    #1 harness.apb_req.penable = 1'b1;
    #1;
    if (!harness.apb_rsp.pready || harness.apb_rsp.pslverr || harness.apb_rsp.prdata != IdValue) begin
      $display("FAIL top_smoke: ID register read %h (pready %b pslverr %b)", harness.apb_rsp.prdata,
               harness.apb_rsp.pready, harness.apb_rsp.pslverr);
      errors++;
    end
    @(posedge clk);
    #1 harness.apb_req = '0;

    // Bare needs no table read and the Sv39 leaf three, and after the fence the leaf is read again
    repeat (10) @(posedge clk);
    $display(
        "[%0d] %0d memory reads, L1 hits %0d misses %0d, L2 misses %0d, %0d busy walker cycles",
        cycle, memory_reads, l1_hit_events, l1_miss_events, l2_miss_events, busy_cycles);
    $display("[%0d] %0d shootdowns started, %0d done", cycle, shootdown_starts, shootdown_dones);
    if (memory_reads < Sv39Levels + 1 || memory_reads > 2 * Sv39Levels || leaf_reads != 2) begin
      $display("FAIL top_smoke: %0d memory reads with %0d of the leaf, expected the leaf twice",
               memory_reads, leaf_reads);
      errors++;
    end
    if (shootdown_starts != 1 || shootdown_dones != 1) begin
      $display("FAIL top_smoke: one fence needs one shootdown");
      errors++;
    end
    if (l1_hit_events < 2 || l1_miss_events < 3 || l2_miss_events < 3 || busy_cycles == 0) begin
      $display("FAIL top_smoke: events missing");
      errors++;
    end

    errors += harness.errors;
    if (errors != 0) begin
      $display("FAIL top_smoke: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("PASS top_smoke");
    $finish;
  end

endmodule
