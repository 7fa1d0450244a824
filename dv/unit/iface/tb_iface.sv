// Top-level port rules
module tb_iface;
  import alp_pkg::*;

  // Small configuration
  function automatic alp_cfg_t iface_cfg();
    alp_cfg_t cfg;
    cfg = AlpDefaultCfg;
    cfg.NumCores = 2;
    cfg.NumSlices = 2;
    cfg.NumWalkers = 4;
    cfg.DtlbEntries = 16;
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = iface_cfg();
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned ResponseCycles = 3000;
  localparam int unsigned MemoryLatency = 6;
  localparam int unsigned WordBytes = 8;
  localparam int unsigned Sv39Levels = 3;
  localparam int unsigned IndexWidth = 9;
  localparam int unsigned HitLatency = 2;

  // Register map of the interface specification
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegCmdBaseLo = 12'h020;
  localparam logic [11:0] RegCmdBaseHi = 12'h024;
  localparam logic [11:0] RegCmdPagesLo = 12'h028;
  localparam logic [11:0] RegCmdPagesHi = 12'h02C;
  localparam logic [11:0] RegCmdPush = 12'h030;
  localparam logic [11:0] RegCmdStatus = 12'h034;
  localparam logic [11:0] RegUnmapped = 12'h100;
  localparam logic [31:0] IdValue = 32'h414C_0100;

  // AXI values of the interface specification
  localparam logic [3:0] AxiCache = 4'b0010;
  localparam logic [2:0] AxiProt = 3'b001;
  localparam logic [2:0] ReadSize = 3'd3;
  localparam logic [2:0] AtomicSize = 3'd4;
  localparam logic [1:0] AxiBurstWrap = 2'b10;

  // Page tables
  localparam paddr_t RootTable = 56'h0000_0040_0000_0000;
  localparam paddr_t MidTable = 56'h0000_0040_0000_1000;
  localparam paddr_t LeafTable = 56'h0000_0040_0000_2000;
  localparam asid_t Asid = 16'h0017;
  localparam vaddr_t PageBase = 64'h0000_0000_4060_0000;
  localparam int unsigned Pages = 6;
  localparam vaddr_t BareAddr = 64'h0000_0023_4567_8a40;

  // A 2 MiB region mapped first by 4 KiB leaves and then by one 2 MiB leaf
  localparam vaddr_t RegionBase = 64'h0000_0000_4080_0000;
  localparam paddr_t PieceTable = 56'h0000_0040_0000_3000;
  localparam ppn_t PieceFirst = 44'h0_0003_4600;
  localparam ppn_t RegionPpn = 44'h0_0005_6600;
  localparam int unsigned OldPiece = 3;
  localparam int unsigned NewPiece = 5;
  localparam vaddr_t BeyondPa = 64'h0100_0000_0000_1000;

  // Pages of the rules test, one leaf table, one slice
  localparam vaddr_t RulesBase = 64'h0000_0000_40A0_0000;
  localparam paddr_t RulesTable = 56'h0000_0040_0000_4000;
  localparam ppn_t RulesFirst = 44'h0_0001_2300;
  localparam int unsigned RulesPages = 14;
  localparam int unsigned NoExecPage = 10;
  localparam int unsigned ExecOnlyPage = 11;
  localparam int unsigned ParkDelay = 12;
  localparam int unsigned FenceBurst = 12;

  // Tag tables of the rules test: a non-uniform region, and a page whose descriptor is the
  // second halfword of its word
  localparam logic [11:0] RegTagBaseLo = 12'h010;
  localparam logic [11:0] RegTagBaseHi = 12'h014;
  localparam logic [11:0] RegTagRegionsLo = 12'h018;
  localparam paddr_t TagTable = 56'h0000_0040_0010_0000;
  localparam paddr_t DescArray = 56'h0000_0040_0020_0000;
  localparam int unsigned TagPage = 'h45;
  localparam ppn_t TagPpn = 44'h0_0001_2345;
  localparam int unsigned TagRegion = int'(TagPpn >> 9);
  localparam logic [8:0] TagDescIndex = TagPpn[8:0];
  localparam logic [15:0] TagDescriptor = 16'h0015;

  logic clk;
  logic rst_n;
  int unsigned cycle;
  int unsigned errors;
  int unsigned shootdown_starts;
  int unsigned shootdown_dones;
  int unsigned atomics;
  int unsigned reads;

  alp_top_harness #(
      .Cfg(Cfg)
  ) harness (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  function automatic void fail(string what);
    errors++;
    $display("[%0d] ERROR tb_iface: %s", cycle, what);
  endfunction

  // Clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL tb_iface: watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Memory image of 8-byte words
  logic [63:0] memory[paddr_t];

  function automatic logic [63:0] read_word(paddr_t addr);
    paddr_t aligned;
    aligned = {addr[PaWidth-1:3], 3'b000};
    return memory.exists(aligned) ? memory[aligned] : '0;
  endfunction

  function automatic pte_t table_pte(paddr_t next);
    pte_t pte;
    pte = '0;
    pte.v = 1'b1;
    pte.ppn = ppn_t'(next >> PageOffsetWidth);
    return pte;
  endfunction

  function automatic pte_t leaf_pte(ppn_t ppn, logic accessed, logic dirty);
    pte_t pte;
    pte = '0;
    pte.v = 1'b1;
    pte.r = 1'b1;
    pte.w = 1'b1;
    pte.a = accessed;
    pte.d = dirty;
    pte.ppn = ppn;
    return pte;
  endfunction

  function automatic paddr_t leaf_addr(vaddr_t va);
    return LeafTable + paddr_t'(va[PageOffsetWidth+:IndexWidth]) * WordBytes;
  endfunction

  // Sv39 walk of the image after the privileged specification, for a leaf at level 0
  function automatic paddr_t sv39_translate(vaddr_t va);
    paddr_t table_base;
    pte_t   pte;
    table_base = RootTable;
    for (int level = Sv39Levels - 1; level >= 0; level--) begin
      pte = pte_t'(read_word(table_base + paddr_t
                             '(va[PageOffsetWidth+level*IndexWidth+:IndexWidth]) * WordBytes));
      if (pte.r || pte.x) return {pte.ppn, va[PageOffsetWidth-1:0]};
      table_base = paddr_t'(pte.ppn) << PageOffsetWidth;
    end
    return '0;
  endfunction

  // Count events and check them against the configuration. The check in reset starts at the
  // second edge that finds reset asserted, as the harness does.
  bit reset_before;

  always @(posedge clk) begin
    reset_before <= rst_n === 1'b0;
    if (rst_n === 1'b0 && reset_before && harness.events !== '0) begin
      fail($sformatf("events_o %h while reset is asserted", harness.events));
    end
    if (rst_n === 1'b1) begin
      for (int core = Cfg.NumCores; core < MaxCores; core++) begin
        if (harness.events.l1d_hits[core] !== '0 || harness.events.l1d_misses[core] !== '0 ||
            harness.events.l1i_hits[core] !== 1'b0 || harness.events.l1i_misses[core] !== 1'b0) begin
          fail($sformatf("events of core %0d, which the configuration lacks", core));
        end
      end
      for (int slice = Cfg.NumSlices; slice < MaxSlices; slice++) begin
        if (harness.events.l2_hits[slice] !== 1'b0 || harness.events.l2_misses[slice] !== 1'b0) begin
          fail($sformatf("events of slice %0d, which the configuration lacks", slice));
        end
      end
      if (harness.events.walks_busy > Cfg.NumWalkers) begin
        fail($sformatf("%0d walk contexts busy", harness.events.walks_busy));
      end
      if (harness.events.shootdown_start === 1'b1) shootdown_starts++;
      if (harness.events.shootdown_done === 1'b1) shootdown_dones++;
    end
  end

  // Check port: allow every access, answer in order one cycle later
  typedef struct {
    chk_req_t req;
    int unsigned due;
  } check_t;
  check_t checks_due[$];
  chk_req_t checks_allowed[$];
  paddr_t tag_checks[$];

  assign harness.chk_req_ready = rst_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harness.chk_rsp_valid <= 1'b0;
      harness.chk_rsp <= '0;
      checks_due.delete();
      checks_allowed.delete();
    end else begin
      harness.chk_rsp_valid <= 1'b0;
      if (checks_due.size() != 0 && checks_due[0].due <= cycle) begin
        checks_allowed.push_back(checks_due[0].req);
        void'(checks_due.pop_front());
        harness.chk_rsp_valid <= 1'b1;
        harness.chk_rsp <= '{allow: 1'b1, atomic_ok: 1'b1};
      end
      if (harness.chk_req_valid && harness.chk_req_ready) begin
        if (harness.chk_req.paddr[2:0] != 3'b000) begin
          fail($sformatf(
               "check of kind %0d at %h, not an aligned word",
               harness.chk_req.kind,
               harness.chk_req.paddr
               ));
        end
        if (harness.chk_req.kind == CHK_TAG_READ) tag_checks.push_back(harness.chk_req.paddr);
        checks_due.push_back('{req: harness.chk_req, due: cycle + 1});
      end
    end
  end

  // Take the oldest allowed check of an access, which must precede it
  function automatic void match_check(paddr_t addr, chk_kind_e kind, string channel);
    foreach (checks_allowed[index]) begin
      if (checks_allowed[index].paddr == addr && (checks_allowed[index].kind == kind ||
          (kind == CHK_PTE_READ && checks_allowed[index].kind == CHK_TAG_READ))) begin
        checks_allowed.delete(index);
        return;
      end
    end
    fail($sformatf("%s at %h without an allowed check of kind %0d", channel, addr, kind));
  endfunction

  // AXI subordinate with fixed latency, reads and AtomicCompares in order
  typedef struct {
    axi_id_t id;
    paddr_t addr;
    logic [63:0] word;
    int unsigned due;
  } beat_t;
  beat_t r_queue[$];
  beat_t b_queue[$];
  axi_aw_t aw_queue[$];
  axi_w_t w_queue[$];
  int unsigned id_pending[1<<AxiIdWidth];
  paddr_t read_log[$];

  assign harness.axi_ar_ready = rst_n;
  assign harness.axi_aw_ready = rst_n;
  assign harness.axi_w_ready  = rst_n;

  // Check the fixed fields of a read
  function automatic void check_ar(axi_ar_t ar);
    if (ar.len != 8'd0 || ar.size != ReadSize || ar.burst != AxiBurstIncr) begin
      fail($sformatf("AR %h with len %0d size %0d burst %b", ar.addr, ar.len, ar.size, ar.burst));
    end
    if (ar.lock != 1'b0) fail($sformatf("AR %h with lock set", ar.addr));
    if (ar.cache != AxiCache || ar.prot != AxiProt) begin
      fail($sformatf("AR %h with cache %b prot %b", ar.addr, ar.cache, ar.prot));
    end
    if (ar.qos != 4'd0) fail($sformatf("AR %h with qos %0d", ar.addr, ar.qos));
    if (ar.addr[2:0] != 3'b000) fail($sformatf("AR address %h not aligned", ar.addr));
    if (id_pending[ar.id] != 0) fail($sformatf("AR reuses ID %0d before its last response", ar.id));
  endfunction

  // Check the fixed fields of an AtomicCompare
  function automatic void check_aw(axi_aw_t aw);
    if (aw.atop != AxiAtopCompare || aw.len != 8'd0 || aw.size != AtomicSize) begin
      fail($sformatf("AW %h with atop %b len %0d size %0d", aw.addr, aw.atop, aw.len, aw.size));
    end
    if (aw.burst != (aw.addr[3] ? AxiBurstWrap : AxiBurstIncr)) begin
      fail($sformatf("AW %h with burst %b", aw.addr, aw.burst));
    end
    if (aw.lock != 1'b0) fail($sformatf("AW %h with lock set", aw.addr));
    if (aw.cache != AxiCache || aw.prot != AxiProt) begin
      fail($sformatf("AW %h with cache %b prot %b", aw.addr, aw.cache, aw.prot));
    end
    if (aw.qos != 4'd0) fail($sformatf("AW %h with qos %0d", aw.addr, aw.qos));
    if (aw.addr[2:0] != 3'b000) fail($sformatf("AW address %h not aligned", aw.addr));
    if (id_pending[aw.id] != 0) fail($sformatf("AW reuses ID %0d before its last response", aw.id));
  endfunction

  // Apply an AtomicCompare whose AW and W have both arrived
  function automatic void execute_atomic(axi_aw_t aw, axi_w_t w);
    logic [63:0] compare;
    logic [63:0] swap;
    logic [63:0] old;
    if (w.strb != '1 || w.last != 1'b1) fail($sformatf("W strobes %h last %b", w.strb, w.last));
    compare = aw.addr[3] ? w.data[127:64] : w.data[63:0];
    swap = aw.addr[3] ? w.data[63:0] : w.data[127:64];
    old = read_word(paddr_t'(aw.addr));
    if (old == compare) memory[paddr_t'(aw.addr)] = swap;
    atomics++;
    $display("[%0d] AtomicCompare at %h: old %h compare %h swap %h", cycle, aw.addr, old, compare,
             swap);
    r_queue.push_back('{id: aw.id, addr: paddr_t'(aw.addr), word: old,
                      due: cycle + MemoryLatency});
    b_queue.push_back('{id: aw.id, addr: paddr_t'(aw.addr), word: '0, due: cycle + MemoryLatency
                      });
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      harness.axi_r_valid <= 1'b0;
      harness.axi_r <= '0;
      harness.axi_b_valid <= 1'b0;
      harness.axi_b <= '0;
      r_queue.delete();
      b_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      foreach (id_pending[id]) id_pending[id] = 0;
    end else begin
      // Retire the beats taken in this cycle
      if (harness.axi_r_valid && harness.axi_r_ready) begin
        harness.axi_r_valid <= 1'b0;
        id_pending[harness.axi_r.id]--;
      end
      if (harness.axi_b_valid && harness.axi_b_ready) begin
        harness.axi_b_valid <= 1'b0;
        id_pending[harness.axi_b.id]--;
      end

      // Drive the next R and B beats when due
      if ((!harness.axi_r_valid || harness.axi_r_ready) && r_queue.size() != 0 &&
          r_queue[0].due <= cycle) begin
        beat_t beat;
        beat = r_queue.pop_front();
        harness.axi_r_valid <= 1'b1;
        harness.axi_r.id <= beat.id;
        harness.axi_r.data <= beat.addr[3] ? {beat.word, 64'h0} : {64'h0, beat.word};
        harness.axi_r.resp <= AxiRespOkay;
        harness.axi_r.last <= 1'b1;
      end
      if ((!harness.axi_b_valid || harness.axi_b_ready) && b_queue.size() != 0 &&
          b_queue[0].due + 2 <= cycle) begin
        beat_t beat;
        beat = b_queue.pop_front();
        harness.axi_b_valid <= 1'b1;
        harness.axi_b.id <= beat.id;
        harness.axi_b.resp <= AxiRespOkay;
      end

      // Take requests
      if (harness.axi_ar_valid && harness.axi_ar_ready) begin
        check_ar(harness.axi_ar);
        match_check(paddr_t'(harness.axi_ar.addr), CHK_PTE_READ, "AR");
        id_pending[harness.axi_ar.id] = 1;
        reads++;
        read_log.push_back(paddr_t'(harness.axi_ar.addr));
        r_queue.push_back('{id: harness.axi_ar.id, addr: paddr_t'(harness.axi_ar.addr),
                          word: read_word(paddr_t'(harness.axi_ar.addr)),
                          due: cycle + MemoryLatency});
      end
      if (harness.axi_aw_valid && harness.axi_aw_ready) begin
        check_aw(harness.axi_aw);
        match_check(paddr_t'(harness.axi_aw.addr), CHK_PTE_UPDATE, "AW");
        id_pending[harness.axi_aw.id] = 2;
        aw_queue.push_back(harness.axi_aw);
      end
      if (harness.axi_w_valid && harness.axi_w_ready) w_queue.push_back(harness.axi_w);
      if (aw_queue.size() != 0 && w_queue.size() != 0) begin
        execute_atomic(aw_queue.pop_front(), w_queue.pop_front());
      end
    end
  end

  // APB rules in every cycle: pready only in an access phase
  always @(posedge clk) begin
    if (rst_n === 1'b1 && !(harness.apb_req.psel && harness.apb_req.penable) &&
        harness.apb_rsp.pready !== 1'b0) begin
      fail("pready outside an access phase");
    end
  end

  // Responses of every lookup port, with the cycle they were valid
  typedef struct {
    lookup_rsp_t rsp;
    int unsigned cycle;
  } seen_t;
  seen_t dtlb_seen[Cfg.NumCores][DtlbLookupPorts][$];
  seen_t itlb_seen[Cfg.NumCores][$];

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int core = 0; core < Cfg.NumCores; core++) begin
        for (int port = 0; port < DtlbLookupPorts; port++) begin
          if (harness.dtlb_rsp_valid[core][port]) begin
            dtlb_seen[core][port].push_back('{rsp: harness.dtlb_rsp[core][port], cycle: cycle});
          end
        end
        if (harness.itlb_rsp_valid[core]) begin
          itlb_seen[core].push_back('{rsp: harness.itlb_rsp[core], cycle: cycle});
        end
      end
    end
  end

  // Fence acknowledgments of every core, with their IDs
  fence_id_t acks[Cfg.NumCores][$];

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int core = 0; core < Cfg.NumCores; core++) begin
        if (harness.fence_ack_valid[core]) acks[core].push_back(harness.fence_ack[core].id);
      end
    end
  end

  function automatic xlate_ctx_t machine_ctx();
    xlate_ctx_t ctx;
    ctx = '0;
    ctx.priv = PRIV_M;
    return ctx;
  endfunction

  function automatic xlate_ctx_t sv39_ctx(logic svadu);
    xlate_ctx_t ctx;
    ctx = '0;
    ctx.priv = PRIV_S;
    ctx.satp_mode = AtpSv39;
    ctx.satp_asid = Asid;
    ctx.satp_ppn = ppn_t'(RootTable >> PageOffsetWidth);
    ctx.adue = svadu;
    return ctx;
  endfunction

  lookup_rsp_t last_rsp;

  // Expected response of a lookup
  typedef struct {
    logic   fault;
    cause_e cause;
    paddr_t paddr;
  } expect_t;

  function automatic expect_t translated(paddr_t paddr);
    return '{fault: 1'b0, cause: cause_e'(0), paddr: paddr};
  endfunction

  function automatic expect_t faulted(cause_e cause);
    return '{fault: 1'b1, cause: cause, paddr: '0};
  endfunction

  // Attributes of a page with tagging off
  function automatic tag_attr_t untagged();
    tag_attr_t attr;
    attr.mode = TAG_OFF;
    attr.granule = GRANULE_16;
    attr.storage = 1'b0;
    return attr;
  endfunction

  // Compare one response with its expectation
  function automatic void check_rsp(string name, lookup_rsp_t rsp, req_tag_t tag, vaddr_t va,
                                    expect_t expected);
    if (rsp.tag !== tag || rsp.fault !== expected.fault) begin
      fail($sformatf(
           "%s: tag %h fault %b, expected tag %h fault %b",
           name,
           rsp.tag,
           rsp.fault,
           tag,
           expected.fault
           ));
      return;
    end
    if (rsp.gpa !== '0)
      fail($sformatf("%s: gpa %h on a response without a guest-page fault", name, rsp.gpa));
    if (expected.fault) begin
      if (rsp.cause !== expected.cause || rsp.tval !== va) begin
        fail($sformatf(
             "%s: cause %0d tval %h, expected %0d and %h",
             name,
             rsp.cause,
             rsp.tval,
             expected.cause,
             va
             ));
      end
    end else if (rsp.paddr !== expected.paddr || rsp.pbmt !== PBMT_PMA ||
                 rsp.tag_attr !== untagged()) begin
      fail($sformatf(
           "%s: paddr %h pbmt %0d tag %b, expected %h, PMA and tag mode off",
           name,
           rsp.paddr,
           rsp.pbmt,
           rsp.tag_attr,
           expected.paddr
           ));
    end
  endfunction

  // Send one lookup, wait for its response on the same port and return the latency
  task automatic lookup(input int core, input int port, input req_tag_t tag, input vaddr_t va,
                        input access_e access, input xlate_ctx_t ctx, input expect_t expected,
                        input string name, output int unsigned latency, input bit check = 1'b1);
    int unsigned accepted;
    bit instruction;
    instruction = access == ACC_FETCH;
    if (instruction) begin
      harness.itlb_req[core] = '{tag: tag, vaddr: va, access : access, hlvx: 1'b0, ctx: ctx};
      harness.itlb_req_valid[core] = 1'b1;
      do @(posedge clk); while (!harness.itlb_req_ready[core]);
      accepted = cycle;
      #1 harness.itlb_req_valid[core] = 1'b0;
    end else begin
      harness.dtlb_req[core][port] = '{
          tag: tag,
          vaddr: va,
          access : access,
          hlvx: 1'b0,
          ctx: ctx
      };
      harness.dtlb_req_valid[core][port] = 1'b1;
      do @(posedge clk); while (!harness.dtlb_req_ready[core][port]);
      accepted = cycle;
      #1 harness.dtlb_req_valid[core][port] = 1'b0;
    end
    wait_response(core, port, instruction, tag, va, expected, name, accepted, latency, check);
  endtask

  task automatic wait_response(input int core, input int port, input bit instruction,
                               input req_tag_t tag, input vaddr_t va, input expect_t expected,
                               input string name, input int unsigned accepted,
                               output int unsigned latency, input bit check = 1'b1);
    seen_t seen;
    int unsigned start;
    start = cycle;
    while ((instruction ? itlb_seen[core].size() : dtlb_seen[core][port].size()) == 0) begin
      @(posedge clk);
      if (cycle - start > ResponseCycles) begin
        $display("FAIL tb_iface: %s got no response", name);
        $fatal(1, "no response");
      end
    end
    #1;
    seen = instruction ? itlb_seen[core].pop_front() : dtlb_seen[core][port].pop_front();
    latency = seen.cycle - accepted;
    last_rsp = seen.rsp;
    $display("[%0d] %s: answered %0d cycles after acceptance, fault %b cause %0d paddr %h", cycle,
             name, latency, seen.rsp.fault, seen.rsp.cause, seen.rsp.paddr);
    if (check) check_rsp(name, seen.rsp, tag, va, expected);
  endtask

  // APB transfer: setup phase in the current cycle, access phase in the next
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic slverr);
    harness.apb_req = '0;
    harness.apb_req.psel = 1'b1;
    harness.apb_req.pwrite = write;
    harness.apb_req.paddr = addr;
    harness.apb_req.pwdata = data;
    harness.apb_req.pstrb = write ? '1 : '0;
    @(posedge clk);
    #1 harness.apb_req.penable = 1'b1;
    @(posedge clk);
    if (harness.apb_rsp.pready !== 1'b1) fail($sformatf("wait state at %h", addr));
    rdata  = harness.apb_rsp.prdata;
    slverr = harness.apb_rsp.pslverr;
    #1 harness.apb_req = '0;
  endtask

  task automatic apb_expect(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            input logic [31:0] expected, input logic expected_error,
                            input string name);
    logic [31:0] rdata;
    logic slverr;
    apb(write, addr, data, rdata, slverr);
    if (slverr !== expected_error || (!write && rdata !== expected)) begin
      fail($sformatf(
           "%s: pslverr %b read %h, expected pslverr %b read %h",
           name,
           slverr,
           rdata,
           expected_error,
           expected
           ));
    end
  endtask

  task automatic idle_inputs();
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
  endtask

  // Wait some cycles and leave the inputs to change just after the edge
  task automatic cycles(input int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  // Wait for the acknowledgment of a fence already accepted
  task automatic wait_ack(input int core, input fence_id_t id, input string name);
    int unsigned start;
    fence_id_t   acked;
    start = cycle;
    while (acks[core].size() == 0) begin
      @(posedge clk);
      #1;
      if (cycle - start > ResponseCycles) begin
        $display("FAIL tb_iface: %s got no acknowledgment", name);
        $fatal(1, "no acknowledgment");
      end
    end
    acked = acks[core].pop_front();
    if (acked !== id) fail($sformatf("%s: acknowledged ID %0d, expected %0d", name, acked, id));
    if (acks[core].size() != 0) fail($sformatf("%s: more than one acknowledgment", name));
    $display("[%0d] %s: acknowledged", cycle, name);
  endtask

  // Send one fence and wait for its acknowledgment
  task automatic send_fence(input int core, input fence_req_t request, input fence_id_t id,
                            input string name);
    request.id = id;
    harness.fence_req[core] = request;
    harness.fence_req_valid[core] = 1'b1;
    do @(posedge clk); while (!harness.fence_req_ready[core]);
    #1 harness.fence_req_valid[core] = 1'b0;
    wait_ack(core, id, name);
  endtask

  // Release reset and present a lookup, a barrier and an APB read in the first cycle
  task automatic first_cycle(input string name);
    fence_req_t barrier;
    int unsigned latency;
    int unsigned released;
    bit fence_taken;
    $display("[%0d] %s: reset released, requests in the first cycle", cycle, name);
    #1 rst_n = 1'b1;
    released = cycle;
    harness.dtlb_req[0][1] = '{
        tag: 8'h01,
        vaddr: BareAddr,
        access : ACC_LOAD,
        hlvx: 1'b0,
        ctx: machine_ctx()
    };
    harness.dtlb_req_valid[0][1] = 1'b1;
    barrier = '0;
    barrier.op = FENCE_INVAL_IR;
    barrier.id = 4'h9;
    harness.fence_req[1] = barrier;
    harness.fence_req_valid[1] = 1'b1;
    harness.apb_req = '0;
    harness.apb_req.psel = 1'b1;
    harness.apb_req.paddr = RegId;

    // First edge: the lookup is taken
    @(posedge clk);
    fence_taken = harness.fence_req_ready[1] === 1'b1;
    if (harness.dtlb_req_ready[0][1] !== 1'b1)
      fail($sformatf("%s: lookup not taken in the first cycle", name));
    if (harness.itlb_req_ready[0] !== 1'b1 || harness.dtlb_req_ready[1][0] !== 1'b1) begin
      fail($sformatf("%s: a lookup port is not open in the first cycle", name));
    end
    #1 harness.dtlb_req_valid[0][1] = 1'b0;
    harness.apb_req.penable = 1'b1;
    if (fence_taken) harness.fence_req_valid[1] = 1'b0;

    // Second edge: the fence port, R and B ready and the APB access phase
    @(posedge clk);
    if (harness.fence_req_ready[1] !== 1'b1 || harness.fence_req_ready[0] !== 1'b1) begin
      fail($sformatf("%s: fence port not open in the second cycle", name));
    end
    if (harness.axi_r_ready !== 1'b1 || harness.axi_b_ready !== 1'b1) begin
      fail($sformatf(
           "%s: R ready %b B ready %b in the second cycle",
           name,
           harness.axi_r_ready,
           harness.axi_b_ready
           ));
    end
    if (harness.apb_rsp.pready !== 1'b1 || harness.apb_rsp.pslverr !== 1'b0 ||
        harness.apb_rsp.prdata !== IdValue) begin
      fail($sformatf(
           "%s: ID read in the second cycle gave pready %b pslverr %b %h",
           name,
           harness.apb_rsp.pready,
           harness.apb_rsp.pslverr,
           harness.apb_rsp.prdata
           ));
    end
    #1 harness.apb_req = '0;
    harness.fence_req_valid[1] = 1'b0;
    wait_response(0, 1, 1'b0, 8'h01, BareAddr, translated(paddr_t'(BareAddr)), {
                  name, " first lookup"}, released, latency);
    wait_ack(1, 4'h9, {name, " barrier"});
  endtask

  // Readable, writable and executable leaf with A and D set
  function automatic pte_t rwx_pte(ppn_t ppn, logic global_page);
    pte_t pte;
    pte   = leaf_pte(ppn, 1'b1, 1'b1);
    pte.x = 1'b1;
    pte.g = global_page;
    return pte;
  endfunction

  function automatic paddr_t piece_addr(int unsigned piece);
    return paddr_t'(PieceFirst + ppn_t'(piece)) << PageOffsetWidth;
  endfunction

  function automatic paddr_t region_addr(int unsigned piece);
    return paddr_t'(RegionPpn + ppn_t'(piece)) << PageOffsetWidth;
  endfunction

  // A lookup that either translation may answer, but never a mix of the two
  task automatic lookup_either(input int core, input int port, input req_tag_t tag,
                               input vaddr_t va, input access_e access, input paddr_t old_addr,
                               input paddr_t new_addr, input string name, output bit got_old);
    int unsigned latency;
    lookup(core, port, tag, va, access, sv39_ctx(1'b0), translated(new_addr), name, latency, 1'b0);
    got_old = !last_rsp.fault && last_rsp.paddr == old_addr;
    check_rsp(name, last_rsp, tag, va, translated(got_old ? old_addr : new_addr));
  endtask

  // A 2 MiB install over a cached global 4 KiB piece of a different, smaller leaf
  task automatic super_pieces();
    fence_req_t request;
    int unsigned latency;
    bit got_old;
    vaddr_t old_va;
    vaddr_t new_va;
    old_va = RegionBase + vaddr_t'(OldPiece) * 64'h1000;
    new_va = RegionBase + vaddr_t'(NewPiece) * 64'h1000;

    // Declare the IDs shared, then remove every cached translation as software must
    if ($test$plusargs("shared_ids")) begin
      apb_expect(1'b1, RegCtrl, 32'h2, '0, 1'b0, "CTRL.SHARED_IDS");
      request = '0;
      request.op = FENCE_SFENCE_VMA;
      request.global_op = 1'b1;
      send_fence(0, request, 4'h4, "global SFENCE.VMA");
      request.op = FENCE_HFENCE_GVMA;
      send_fence(0, request, 4'h5, "global HFENCE.GVMA");
    end

    // Cache the global 4 KiB piece in the slice and in core 0
    $display("[%0d] super_pieces: global 4 KiB piece cached", cycle);
    memory[MidTable+paddr_t'(RegionBase[29:21])*WordBytes] = table_pte(PieceTable);
    for (int piece = 0; piece < 8; piece++) begin
      memory[PieceTable+paddr_t'(piece)*WordBytes] = rwx_pte(PieceFirst + ppn_t'(piece), 1'b1);
    end
    lookup(0, 0, 8'h60, old_va + 64'h8, ACC_LOAD, sv39_ctx(1'b0), translated(
           piece_addr(OldPiece) + 8), "old piece", latency);

    // Remap the region as one 2 MiB leaf, and fence the ASID, which leaves global entries
    memory[MidTable+paddr_t'(RegionBase[29:21])*WordBytes] = rwx_pte(RegionPpn, 1'b0);
    request = '0;
    request.op = FENCE_SFENCE_VMA;
    request.id = 4'h6;
    request.asid_valid = 1'b1;
    request.asid = Asid;
    harness.fence_req[1] = request;
    harness.fence_req_valid[1] = 1'b1;
    do @(posedge clk); while (!harness.fence_req_ready[1]);
    #1 harness.fence_req_valid[1] = 1'b0;
    wait_ack(1, 4'h6, "SFENCE.VMA of the ASID");

    // Another piece walks the new table and installs the 2 MiB entry in core 0 and the slice
    lookup(0, 1, 8'h61, new_va + 64'h10, ACC_LOAD, sv39_ctx(1'b0), translated(
           region_addr(NewPiece) + 16), "new piece", latency);

    // The cached piece and the 2 MiB entry both cover the old piece, in the slice and in the L1
    lookup_either(0, 0, 8'h62, old_va + 64'h20, ACC_FETCH, piece_addr(OldPiece) + 32, region_addr(
                  OldPiece) + 32, "fetch of the old piece from the slice, core 0", got_old);
    $display("[%0d] super_pieces: the slice answered with the %s translation", cycle,
             got_old ? "old 4 KiB" : "new 2 MiB");
    lookup_either(0, 0, 8'h63, old_va + 64'h28, ACC_LOAD, piece_addr(OldPiece) + 40, region_addr(
                  OldPiece) + 40, "load of the old piece from the L1, core 0", got_old);
    $display("[%0d] super_pieces: the L1 answered with the %s translation", cycle,
             got_old ? "old 4 KiB" : "new 2 MiB");
    lookup_either(1, 0, 8'h64, old_va + 64'h30, ACC_FETCH, piece_addr(OldPiece) + 48, region_addr(
                  OldPiece) + 48, "fetch of the old piece, core 1", got_old);

    // A full global fence leaves only the new translation
    request = '0;
    request.op = FENCE_SFENCE_VMA;
    request.global_op = 1'b1;
    request.id = 4'h7;
    harness.fence_req[0] = request;
    harness.fence_req_valid[0] = 1'b1;
    do @(posedge clk); while (!harness.fence_req_ready[0]);
    #1 harness.fence_req_valid[0] = 1'b0;
    wait_ack(0, 4'h7, "global SFENCE.VMA");
    lookup(1, 1, 8'h65, old_va + 64'h38, ACC_LOAD, sv39_ctx(1'b0), translated(
           region_addr(OldPiece) + 56), "old piece after the full fence, core 1", latency);
    lookup(0, 0, 8'h66, old_va + 64'h40, ACC_FETCH, sv39_ctx(1'b0), translated(
           region_addr(OldPiece) + 64), "old piece after the full fence, core 0", latency);
  endtask

  // Event outputs of every cycle that has one
  typedef struct {
    int unsigned cycle;
    events_t events;
  } event_record_t;
  event_record_t event_log[$];

  always @(posedge clk) begin
    if (rst_n === 1'b1 && harness.events !== '0) begin
      event_log.push_back('{cycle: cycle, events: harness.events});
    end
  end

  function automatic events_t events_at(int unsigned at);
    foreach (event_log[index]) if (event_log[index].cycle == at) return event_log[index].events;
    return '0;
  endfunction

  // Event totals of one core and of every slice over a window of cycles
  typedef struct {
    int unsigned l1d_hits[DtlbLookupPorts];
    int unsigned l1d_misses[DtlbLookupPorts];
    int unsigned l1i_hits;
    int unsigned l1i_misses;
    int unsigned l2_hits;
    int unsigned l2_misses;
  } tally_t;

  function automatic tally_t tally(int core, int unsigned first, int unsigned last);
    tally_t sum;
    sum = '{default: 0};
    foreach (event_log[index]) begin
      if (event_log[index].cycle >= first && event_log[index].cycle <= last) begin
        for (int port = 0; port < DtlbLookupPorts; port++) begin
          sum.l1d_hits[port] += event_log[index].events.l1d_hits[core][port];
          sum.l1d_misses[port] += event_log[index].events.l1d_misses[core][port];
        end
        sum.l1i_hits += event_log[index].events.l1i_hits[core];
        sum.l1i_misses += event_log[index].events.l1i_misses[core];
        for (int slice = 0; slice < Cfg.NumSlices; slice++) begin
          sum.l2_hits += event_log[index].events.l2_hits[slice];
          sum.l2_misses += event_log[index].events.l2_misses[slice];
        end
      end
    end
    return sum;
  endfunction

  function automatic void expect_tally(string name, tally_t seen, tally_t expected);
    if (seen.l1d_hits != expected.l1d_hits || seen.l1d_misses != expected.l1d_misses ||
        seen.l1i_hits != expected.l1i_hits || seen.l1i_misses != expected.l1i_misses ||
        seen.l2_hits != expected.l2_hits || seen.l2_misses != expected.l2_misses) begin
      fail($sformatf(
           "%s: events D hits %0d/%0d misses %0d/%0d, I %0d/%0d, L2 %0d/%0d, expected D hits %0d/%0d misses %0d/%0d, I %0d/%0d, L2 %0d/%0d",
           name,
           seen.l1d_hits[0],
           seen.l1d_hits[1],
           seen.l1d_misses[0],
           seen.l1d_misses[1],
           seen.l1i_hits,
           seen.l1i_misses,
           seen.l2_hits,
           seen.l2_misses,
           expected.l1d_hits[0],
           expected.l1d_hits[1],
           expected.l1d_misses[0],
           expected.l1d_misses[1],
           expected.l1i_hits,
           expected.l1i_misses,
           expected.l2_hits,
           expected.l2_misses
           ));
    end
  endfunction

  // Fence ports: ready while fewer than FenceOutstanding operations wait for their
  // acknowledgment, an operation counting as done in the cycle of its acknowledgment
  localparam int unsigned FenceOutstanding = 6;
  bit fence_watch;
  int unsigned fence_accepted[Cfg.NumCores];
  int unsigned fence_acked[Cfg.NumCores];
  int unsigned fence_peak;

  always @(posedge clk) begin
    if (rst_n === 1'b1 && fence_watch) begin
      for (int core = 0; core < Cfg.NumCores; core++) begin
        int unsigned outstanding;
        outstanding = fence_accepted[core] - fence_acked[core] - int'(harness.fence_ack_valid[core]);
        if (harness.fence_req_ready[core] !== (outstanding < FenceOutstanding)) begin
          fail($sformatf(
               "fence ready %b on core %0d with %0d operations outstanding",
               harness.fence_req_ready[core],
               core,
               outstanding
               ));
        end
        if (harness.fence_req_valid[core] && harness.fence_req_ready[core]) fence_accepted[core]++;
        if (harness.fence_ack_valid[core]) fence_acked[core]++;
        if (fence_accepted[core] - fence_acked[core] > fence_peak) begin
          fence_peak = fence_accepted[core] - fence_acked[core];
        end
      end
    end
  end

  // Present a lookup on a chosen TLB port and return the cycle it was accepted in
  task automatic issue(input int core, input bit instruction, input int port, input req_tag_t tag,
                       input vaddr_t va, input access_e access, input logic hlvx,
                       input xlate_ctx_t ctx, output int unsigned accepted);
    lookup_req_t request;
    request = '{tag: tag, vaddr: va, access : access, hlvx: hlvx, ctx: ctx};
    if (instruction) begin
      harness.itlb_req[core] = request;
      harness.itlb_req_valid[core] = 1'b1;
      do @(posedge clk); while (!harness.itlb_req_ready[core]);
      accepted = cycle;
      #1 harness.itlb_req_valid[core] = 1'b0;
    end else begin
      harness.dtlb_req[core][port] = request;
      harness.dtlb_req_valid[core][port] = 1'b1;
      do @(posedge clk); while (!harness.dtlb_req_ready[core][port]);
      accepted = cycle;
      #1 harness.dtlb_req_valid[core][port] = 1'b0;
    end
  endtask

  task automatic lookup_on(input int core, input bit instruction, input int port,
                           input req_tag_t tag, input vaddr_t va, input access_e access,
                           input logic hlvx, input xlate_ctx_t ctx, input expect_t expected,
                           input string name, output int unsigned latency);
    int unsigned accepted;
    issue(core, instruction, port, tag, va, access, hlvx, ctx, accepted);
    wait_response(core, port, instruction, tag, va, expected, name, accepted, latency);
  endtask

  // Wait for the responses to a set of tags on one port, in any order
  task automatic collect(input int core, input bit instruction, input int port,
                         input req_tag_t tags[$], input vaddr_t vas[$], input string name);
    int unsigned start;
    seen_t seen;
    start = cycle;
    while ((instruction ? itlb_seen[core].size() : dtlb_seen[core][port].size()) < tags.size()) begin
      @(posedge clk);
      if (cycle - start > ResponseCycles) begin
        $display("FAIL tb_iface: %s got too few responses", name);
        $fatal(1, "no response");
      end
    end
    #1;
    repeat (tags.size()) begin
      int found[$];
      seen  = instruction ? itlb_seen[core].pop_front() : dtlb_seen[core][port].pop_front();
      found = tags.find_first_index(tag) with (tag == seen.rsp.tag);
      if (found.size() == 0) begin
        fail($sformatf("%s: response with tag %h", name, seen.rsp.tag));
      end else begin
        check_rsp($sformatf("%s, tag %h", name, seen.rsp.tag), seen.rsp, seen.rsp.tag,
                  vas[found[0]], translated(sv39_translate(vas[found[0]])));
        tags.delete(found[0]);
        vas.delete(found[0]);
      end
    end
  endtask

  function automatic vaddr_t rules_page(int unsigned page);
    return RulesBase + vaddr_t'(page) * 64'h1000;
  endfunction

  function automatic paddr_t rules_leaf(int unsigned page);
    return RulesTable + paddr_t'(page) * WordBytes;
  endfunction

  // Context fields that a single-stage or Bare lookup does not use, set to arbitrary values
  function automatic xlate_ctx_t with_unused(xlate_ctx_t ctx);
    ctx.vsatp_mode = AtpSv48;
    ctx.vsatp_asid = 16'h5a5a;
    ctx.vsatp_ppn = 44'h0_0777_7000;
    ctx.hgatp_mode = AtpSv39;
    ctx.hgatp_vmid = 14'h1234;
    ctx.hgatp_ppn = 44'h0_0888_8000;
    ctx.vs_sum = 1'b1;
    ctx.vs_mxr = 1'b1;
    ctx.vs_adue = 1'b1;
    ctx.vs_pbmte = 1'b1;
    if (ctx.priv == PRIV_M) begin
      ctx.satp_mode = AtpSv48;
      ctx.satp_asid = 16'h3c3c;
      ctx.satp_ppn = 44'h0_0999_9000;
      ctx.sum = 1'b1;
      ctx.mxr = 1'b1;
      ctx.adue = 1'b1;
      ctx.pbmte = 1'b1;
    end
    return ctx;
  endfunction

  // Event, port, context, fence and tag descriptor rules
  task automatic rules();
    int unsigned latency;
    int unsigned first;
    int unsigned accepted[4];
    int unsigned leaf_reads;
    tally_t expected;
    tally_t seen;
    events_t events;
    fence_req_t request;
    pte_t pte;
    logic [31:0] rdata;
    logic slverr;
    req_tag_t tags[$];
    vaddr_t vas[$];

    // Tables of the rules region: leaves with A and D set, X clear on one page, X alone on
    // the next
    memory[MidTable+paddr_t'(RulesBase[29:21])*WordBytes] = table_pte(RulesTable);
    for (int unsigned page = 0; page < RulesPages; page++) begin
      memory[rules_leaf(page)] = rwx_pte(RulesFirst + ppn_t'(page), 1'b0);
    end
    memory[rules_leaf(NoExecPage)] = leaf_pte(RulesFirst + ppn_t'(NoExecPage), 1'b1, 1'b1);
    pte = '0;
    pte.v = 1'b1;
    pte.x = 1'b1;
    pte.a = 1'b1;
    pte.ppn = RulesFirst + ppn_t'(ExecOnlyPage);
    memory[rules_leaf(ExecOnlyPage)] = pte;

    // A cold miss on DTLB port 1: one miss event on its bit two cycles after acceptance, one
    // L2 miss, and nothing for the replay that answers it
    $display("[%0d] rules: events of a miss, a hit and an ITLB miss that hits in the L2", cycle);
    issue(0, 1'b0, 1, 8'h80, rules_page(0), ACC_LOAD, 1'b0, sv39_ctx(1'b0), first);
    wait_response(0, 1, 1'b0, 8'h80, rules_page(0), translated(sv39_translate(rules_page(0))),
                  "cold load on DTLB port 1", first, latency);
    events = events_at(first + HitLatency);
    if (events.l1d_misses[0] !== 2'b10 || events.l1d_hits[0] !== 2'b00) begin
      fail($sformatf(
           "cold load: DTLB events hit %b miss %b two cycles after acceptance",
           events.l1d_hits[0],
           events.l1d_misses[0]
           ));
    end
    cycles(4);
    expected = '{default: 0};
    expected.l1d_misses[1] = 1;
    expected.l2_misses = 1;
    expect_tally("cold load", tally(0, first, cycle), expected);

    // The same page on port 0 hits in the L1
    issue(0, 1'b0, 0, 8'h81, rules_page(0) + 64'h8, ACC_LOAD, 1'b0, sv39_ctx(1'b0), first);
    wait_response(0, 0, 1'b0, 8'h81, rules_page(0) + 64'h8, translated(
                  sv39_translate(rules_page(0) + 64'h8)), "load hit on DTLB port 0", first,
                  latency);
    if (latency != HitLatency) fail($sformatf("load hit answered after %0d cycles", latency));
    events = events_at(first + HitLatency);
    if (events.l1d_hits[0] !== 2'b01 || events.l1d_misses[0] !== 2'b00) begin
      fail($sformatf(
           "load hit: DTLB events hit %b miss %b two cycles after acceptance",
           events.l1d_hits[0],
           events.l1d_misses[0]
           ));
    end
    cycles(4);
    expected = '{default: 0};
    expected.l1d_hits[0] = 1;
    expect_tally("load hit", tally(0, first, cycle), expected);

    // A fetch of the page misses in the ITLB and hits the slice entry of the core
    issue(0, 1'b1, 0, 8'h82, rules_page(0) + 64'h10, ACC_FETCH, 1'b0, sv39_ctx(1'b0), first);
    wait_response(0, 0, 1'b1, 8'h82, rules_page(0) + 64'h10, translated(
                  sv39_translate(rules_page(0) + 64'h10)), "fetch, L2 hit", first, latency);
    events = events_at(first + HitLatency);
    if (events.l1i_misses[0] !== 1'b1) begin
      fail("fetch: no ITLB miss event two cycles after acceptance");
    end
    cycles(4);
    expected = '{default: 0};
    expected.l1i_misses = 1;
    expected.l2_hits = 1;
    expect_tally("fetch, L2 hit", tally(0, first, cycle), expected);

    // Two misses to one page in one cycle: both bits set, one L2 lookup
    $display("[%0d] rules: two DTLB misses to one page in one cycle", cycle);
    fork
      issue(0, 1'b0, 0, 8'h83, rules_page(1), ACC_LOAD, 1'b0, sv39_ctx(1'b0), accepted[0]);
      issue(0, 1'b0, 1, 8'h84, rules_page(1) + 64'h8, ACC_LOAD, 1'b0, sv39_ctx(1'b0), accepted[1]);
    join
    if (accepted[0] != accepted[1]) fail("the two lookups were not accepted in one cycle");
    first = accepted[0];
    wait_response(0, 0, 1'b0, 8'h83, rules_page(1), translated(sv39_translate(rules_page(1))),
                  "port 0 of the pair", accepted[0], latency);
    wait_response(0, 1, 1'b0, 8'h84, rules_page(1) + 64'h8, translated(
                  sv39_translate(rules_page(1) + 64'h8)), "port 1 of the pair", accepted[1],
                  latency);
    events = events_at(first + HitLatency);
    if (events.l1d_misses[0] !== 2'b11) begin
      fail("pair: both miss bits not set two cycles after acceptance");
    end
    cycles(4);
    expected = '{default: 0};
    expected.l1d_misses[0] = 1;
    expected.l1d_misses[1] = 1;
    expected.l2_misses = 1;
    expect_tally("pair", tally(0, first, cycle), expected);
    // The access kind decides the check and the cause on any port, and HLVX is ignored on
    // anything but a load
    $display("[%0d] rules: access kinds on other ports and HLVX", cycle);
    lookup_on(0, 1'b0, 0, 8'h85, rules_page(NoExecPage), ACC_FETCH, 1'b0, sv39_ctx(1'b0), faulted(
              CAUSE_FETCH_PAGE), "fetch on DTLB port 0, X clear", latency);
    lookup_on(0, 1'b0, 1, 8'h86, rules_page(ExecOnlyPage) + 64'h4, ACC_FETCH, 1'b0, sv39_ctx(1'b0),
              translated(sv39_translate(rules_page(ExecOnlyPage) + 64'h4)),
              "fetch on DTLB port 1, X set", latency);
    lookup_on(0, 1'b1, 0, 8'h87, rules_page(NoExecPage) + 64'h20, ACC_LOAD, 1'b0, sv39_ctx(1'b0),
              translated(sv39_translate(rules_page(NoExecPage) + 64'h20)),
              "load on the ITLB port, R set", latency);
    lookup_on(0, 1'b1, 0, 8'h88, rules_page(ExecOnlyPage) + 64'h28, ACC_LOAD, 1'b0, sv39_ctx(1'b0),
              faulted(CAUSE_LOAD_PAGE), "load on the ITLB port, R clear", latency);
    lookup_on(1, 1'b0, 0, 8'h89, rules_page(NoExecPage) + 64'h30, ACC_STORE, 1'b1, sv39_ctx(1'b0),
              translated(sv39_translate(rules_page(NoExecPage) + 64'h30)),
              "store with HLVX set, X clear", latency);
    lookup_on(1, 1'b0, 1, 8'h8a, rules_page(NoExecPage) + 64'h38, ACC_AMO, 1'b1, sv39_ctx(1'b0),
              translated(sv39_translate(rules_page(NoExecPage) + 64'h38)),
              "AMO with HLVX set, X clear", latency);
    lookup_on(1, 1'b1, 0, 8'h8b, rules_page(NoExecPage) + 64'h40, ACC_FETCH, 1'b1, sv39_ctx(1'b0),
              faulted(CAUSE_FETCH_PAGE), "fetch with HLVX set, X clear", latency);

    // Context fields that the regime does not use: a hit on the entry made without them, and
    // one walk for two misses that differ only there
    $display("[%0d] rules: context fields the regime does not use", cycle);
    lookup_on(1, 1'b0, 0, 8'h8c, rules_page(12), ACC_LOAD, 1'b0, sv39_ctx(1'b0), translated(
              sv39_translate(rules_page(12))), "load, plain context", latency);
    lookup_on(1, 1'b0, 1, 8'h8d, rules_page(12) + 64'h8, ACC_LOAD, 1'b0, with_unused(sv39_ctx(1'b0)
              ), translated(sv39_translate(rules_page(12) + 64'h8)), "load, unused fields set",
              latency);
    if (latency != HitLatency) fail("unused context fields missed the entry of the plain context");
    lookup_on(1, 1'b0, 1, 8'h8e, BareAddr + 64'h100, ACC_LOAD, 1'b0, machine_ctx(), translated(
              paddr_t'(BareAddr) + 64'h100), "M-mode load, plain context", latency);
    lookup_on(1, 1'b0, 0, 8'h8f, BareAddr + 64'h108, ACC_LOAD, 1'b0, with_unused(machine_ctx()),
              translated(paddr_t'(BareAddr) + 64'h108), "M-mode load, unused fields set", latency);
    if (latency != HitLatency) fail("unused context fields missed the Bare entry");
    first = read_log.size();
    fork
      issue(1, 1'b0, 0, 8'h90, rules_page(13), ACC_LOAD, 1'b0, sv39_ctx(1'b0), accepted[0]);
      issue(1, 1'b0, 1, 8'h91, rules_page(13) + 64'h8, ACC_LOAD, 1'b0, with_unused(sv39_ctx(1'b0)),
            accepted[1]);
    join
    wait_response(1, 0, 1'b0, 8'h90, rules_page(13), translated(sv39_translate(rules_page(13))),
                  "pair, plain context", accepted[0], latency);
    wait_response(1, 1, 1'b0, 8'h91, rules_page(13) + 64'h8, translated(
                  sv39_translate(rules_page(13) + 64'h8)), "pair, unused fields set", accepted[1],
                  latency);
    leaf_reads = 0;
    for (int unsigned index = first; index < read_log.size(); index++) begin
      if (read_log[index] == rules_leaf(13)) leaf_reads++;
    end
    if (leaf_reads != 1)
      fail($sformatf("pair with unused fields: %0d reads of the leaf", leaf_reads));

    // Share the IDs, then remove every cached translation as software must
    $display("[%0d] rules: a miss parked behind full slice miss entries", cycle);
    apb_expect(1'b1, RegCtrl, 32'h2, '0, 1'b0, "CTRL.SHARED_IDS");
    request = '0;
    request.op = FENCE_SFENCE_VMA;
    request.global_op = 1'b1;
    send_fence(0, request, 4'h1, "global SFENCE.VMA");
    request.op = FENCE_HFENCE_GVMA;
    send_fence(0, request, 4'h2, "global HFENCE.GVMA");
    cycles(4);

    // Eight walks of one slice from core 0, the first alone, then a store from core 1 to the
    // first page, which cannot join a load walk and finds no free miss entry
    first = cycle;
    issue(0, 1'b0, 0, 8'ha0, rules_page(2), ACC_LOAD, 1'b0, sv39_ctx(1'b0), accepted[0]);
    fork
      begin
        issue(0, 1'b0, 0, 8'ha1, rules_page(3), ACC_LOAD, 1'b0, sv39_ctx(1'b0), accepted[1]);
        issue(0, 1'b0, 0, 8'ha2, rules_page(4), ACC_LOAD, 1'b0, sv39_ctx(1'b0), accepted[1]);
      end
      issue(0, 1'b0, 1, 8'ha3, rules_page(5), ACC_LOAD, 1'b0, sv39_ctx(1'b0), accepted[2]);
      for (int unsigned page = 6; page < 10; page++) begin
        issue(0, 1'b1, 0, req_tag_t'(8'ha4 + page - 6), rules_page(page), ACC_FETCH, 1'b0, sv39_ctx(
              1'b0), accepted[3]);
      end
    join
    cycles(ParkDelay);
    lookup_on(1, 1'b0, 0, 8'ha8, rules_page(2) + 64'h18, ACC_STORE, 1'b0, sv39_ctx(1'b0),
              translated(sv39_translate(rules_page(2) + 64'h18)), "store behind full miss entries",
              latency);
    tags = {8'ha0, 8'ha1, 8'ha2};
    vas  = {rules_page(2), rules_page(3), rules_page(4)};
    collect(0, 1'b0, 0, tags, vas, "loads on port 0");
    tags = {8'ha3};
    vas  = {rules_page(5)};
    collect(0, 1'b0, 1, tags, vas, "load on port 1");
    tags = {8'ha4, 8'ha5, 8'ha6, 8'ha7};
    vas  = {rules_page(6), rules_page(7), rules_page(8), rules_page(9)};
    collect(0, 1'b1, 0, tags, vas, "fetches");
    cycles(4);
    expected = '{default: 0};
    expected.l1d_misses[0] = 3;
    expected.l1d_misses[1] = 1;
    expected.l1i_misses = 4;
    expected.l2_misses = 9;
    expect_tally("eight walks and a parked store, core 0 and slices", tally(0, first, cycle),
                 expected);
    expected = '{default: 0};
    expected.l1d_misses[0] = 1;
    expected.l2_misses = 9;
    expect_tally("eight walks and a parked store, core 1 and slices", tally(1, first, cycle),
                 expected);

    // Fences offered back to back: long sweeps, barriers and single pages
    $display("[%0d] rules: fence flow control", cycle);
    fence_accepted = '{default: 0};
    fence_acked = '{default: 0};
    fence_peak = 0;
    acks[0].delete();
    fence_watch = 1'b1;
    for (int unsigned index = 0; index < FenceBurst; index++) begin
      request = '0;
      request.id = fence_id_t'(index);
      case (index % 3)
        0: begin
          request.op = FENCE_SFENCE_VMA;
          request.global_op = 1'b1;
        end
        1: request.op = FENCE_INVAL_IR;
        default: begin
          request.op = FENCE_SFENCE_VMA;
          request.addr_valid = 1'b1;
          request.addr = rules_page(index);
        end
      endcase
      harness.fence_req[0] = request;
      harness.fence_req_valid[0] = 1'b1;
      do @(posedge clk); while (!harness.fence_req_ready[0]);
      #1;
    end
    harness.fence_req_valid[0] = 1'b0;
    begin
      int unsigned start;
      start = cycle;
      while (acks[0].size() < FenceBurst && cycle - start < ResponseCycles) @(posedge clk);
    end
    cycles(4);
    fence_watch = 1'b0;
    if (acks[0].size() != FenceBurst) begin
      fail($sformatf("%0d acknowledgments for %0d fences", acks[0].size(), FenceBurst));
    end
    for (int index = 0; index < acks[0].size(); index++) begin
      if (acks[0][index] !== fence_id_t'(index)) begin
        fail($sformatf("acknowledgment %0d carries ID %0d", index, acks[0][index]));
      end
    end
    acks[0].delete();
    if (fence_peak != FenceOutstanding) begin
      fail($sformatf(
           "at most %0d fences outstanding, expected the port to fill at %0d",
           fence_peak,
           FenceOutstanding
           ));
    end
    $display("[%0d] rules: at most %0d fences outstanding", cycle, fence_peak);

    // Tagging on, a non-uniform region, and a page whose descriptor sits in the second
    // halfword of its word: checks and reads of the summary word and the aligned word
    $display("[%0d] rules: tag descriptor reads", cycle);
    memory[TagTable+paddr_t'(TagRegion)*WordBytes] = 64'(DescArray);
    memory[DescArray+paddr_t'(TagDescIndex[8:2])*WordBytes] =
        64'(TagDescriptor) << (16 * TagDescIndex[1:0]);
    apb_expect(1'b1, RegTagBaseLo, 32'(TagTable), '0, 1'b0, "TAG_BASE_LO");
    apb_expect(1'b1, RegTagBaseHi, 32'(TagTable >> 32), '0, 1'b0, "TAG_BASE_HI");
    apb_expect(1'b1, RegTagRegionsLo, 32'(TagRegion + 1), '0, 1'b0, "TAG_REGIONS_LO");
    apb_expect(1'b1, RegCtrl, 32'h3, '0, 1'b0, "CTRL.TAG_ENABLE");
    apb_expect(1'b1, RegCmdBaseLo, '0, '0, 1'b0, "CMD_BASE_LO");
    apb_expect(1'b1, RegCmdBaseHi, '0, '0, 1'b0, "CMD_BASE_HI");
    apb_expect(1'b1, RegCmdPagesLo, '1, '0, 1'b0, "CMD_PAGES_LO");
    apb_expect(1'b1, RegCmdPagesHi, 32'hfff, '0, 1'b0, "CMD_PAGES_HI");
    apb_expect(1'b1, RegCmdPush, 32'h1, '0, 1'b0, "CMD_PUSH");
    begin
      int unsigned polls;
      polls = 0;
      do begin
        apb(1'b0, RegCmdStatus, '0, rdata, slverr);
        polls++;
      end while (rdata[31:16] != 16'd1 && polls < 400);
      if (rdata[31:16] != 16'd1)
        fail($sformatf("CMD_STATUS %h after the full-range command", rdata));
    end
    tag_checks.delete();
    memory[rules_leaf(TagPage)] = rwx_pte(TagPpn, 1'b0);
    issue(0, 1'b0, 0, 8'hb0, rules_page(TagPage) + 64'h48, ACC_LOAD, 1'b0, sv39_ctx(1'b0), first);
    wait_response(0, 0, 1'b0, 8'hb0, rules_page(TagPage) + 64'h48, translated(
                  sv39_translate(rules_page(TagPage) + 64'h48)), "load of a page with a descriptor",
                  first, latency, 1'b0);
    begin
      tag_attr_t attr;
      attr.mode = TAG_SYNC;
      attr.granule = GRANULE_32;
      attr.storage = 1'b1;
      if (last_rsp.fault !== 1'b0 || last_rsp.paddr !== sv39_translate(
              rules_page(TagPage) + 64'h48
          ) || last_rsp.tag_attr !== attr) begin
        fail($sformatf(
             "descriptor page: fault %b paddr %h tag %b",
             last_rsp.fault,
             last_rsp.paddr,
             last_rsp.tag_attr
             ));
      end
    end
    if (tag_checks.size() != 2 || tag_checks[0] != TagTable + paddr_t'(TagRegion) * WordBytes ||
        tag_checks[1] != DescArray + paddr_t'(TagDescIndex[8:2]) * WordBytes) begin
      fail($sformatf(
           "%0d tag read checks, first %h, last %h",
           tag_checks.size(),
           tag_checks.size() ? tag_checks[0] : '0,
           tag_checks.size() ? tag_checks[$] : '0
           ));
    end
  endtask

  // Stimulus
  initial begin
    int unsigned latency;
    int unsigned starts_before;
    int unsigned atomics_before;
    fence_req_t request;
    logic [31:0] rdata;
    logic slverr;
    vaddr_t pages[Pages];
    pte_t leaf;
    string test_name;
    cycle = 0;
    errors = 0;
    shootdown_starts = 0;
    shootdown_dones = 0;
    atomics = 0;
    reads = 0;
    idle_inputs();

    // Sv39 tables: even and odd leaf slots with A and D clear, set, or A alone set
    memory[RootTable+paddr_t'(PageBase[38:30])*WordBytes] = table_pte(MidTable);
    memory[MidTable+paddr_t'(PageBase[29:21])*WordBytes]  = table_pte(LeafTable);
    for (int page = 0; page < Pages; page++) begin
      pages[page] = PageBase + vaddr_t'(page) * 64'h1000;
      memory[leaf_addr(pages[page])] =
          leaf_pte(ppn_t'(44'h3_4500) + ppn_t'(page * 7), page >= 2 && page < 4, page >= 4);
    end

    // Reset: outputs and events quiet
    rst_n = 1'b0;
    repeat (6) @(posedge clk);
    first_cycle("reset 1");
    if (!$value$plusargs("test=%s", test_name)) test_name = "ports";
    if (test_name == "super_pieces") begin
      super_pieces();
    end else if (test_name == "rules") begin
      rules();
    end else begin

      // Bare miss, then a hit from the L1 exactly two cycles after acceptance
      $display("[%0d] bare lookups", cycle);
      lookup(0, 0, 8'h10, BareAddr + 64'h8, ACC_LOAD, machine_ctx(), translated(
             paddr_t'(BareAddr) + 8), "bare hit", latency);
      if (latency != HitLatency) fail($sformatf("L1 hit answered after %0d cycles", latency));
      lookup(1, 0, 8'h11, BeyondPa, ACC_LOAD, machine_ctx(), faulted(CAUSE_LOAD_ACCESS),
             "bare load beyond the physical space", latency);
      lookup(1, 1, 8'h12, BeyondPa + 64'h10, ACC_STORE, machine_ctx(), faulted(CAUSE_STORE_ACCESS),
             "bare store beyond the physical space", latency);
      lookup(1, 0, 8'h13, BeyondPa + 64'h20, ACC_FETCH, machine_ctx(), faulted(CAUSE_FETCH_ACCESS),
             "bare fetch beyond the physical space", latency);

      // Svadu: loads set A, stores set A and D, in both halves of the data bus
      $display("[%0d] hardware A/D updates", cycle);
      atomics_before = atomics;
      for (int page = 0; page < 2; page++) begin
        lookup(1, page, req_tag_t'(8'h20 + page), pages[page] + 64'h18, ACC_LOAD, sv39_ctx(1'b1),
               translated(sv39_translate(pages[page] + 64'h18)), $sformatf(
               "load to page %0d, A clear", page), latency);
        leaf = pte_t'(read_word(leaf_addr(pages[page])));
        if (!leaf.a || leaf.d) begin
          fail($sformatf(
               "page %0d: PTE %h after a load with Svadu", page, read_word(leaf_addr(pages[page]))
               ));
        end
      end
      for (int page = 2; page < 4; page++) begin
        lookup(0, page % 2, req_tag_t'(8'h30 + page), pages[page] + 64'h28, ACC_STORE, sv39_ctx(1'b1
               ), translated(sv39_translate(pages[page] + 64'h28)), $sformatf(
               "store to page %0d, D clear", page), latency);
        leaf = pte_t'(read_word(leaf_addr(pages[page])));
        if (!leaf.a || !leaf.d) begin
          fail($sformatf(
               "page %0d: PTE %h after a store with Svadu", page, read_word(leaf_addr(pages[page]))
               ));
        end
      end
      if (atomics - atomics_before != 4)
        fail($sformatf("%0d AtomicCompares for four updates", atomics - atomics_before));

      // Svade: a store to D clear faults, a load does not
      lookup(0, 0, 8'h40, pages[0] + 64'h40, ACC_LOAD, sv39_ctx(1'b0), translated(
             sv39_translate(pages[0] + 64'h40)), "Svade load, A set", latency);
      lookup(0, 1, 8'h41, pages[1] + 64'h48, ACC_STORE, sv39_ctx(1'b0), faulted(CAUSE_STORE_PAGE),
             "Svade store, D clear", latency);

      // Registers at the top
      $display("[%0d] registers", cycle);
      apb_expect(1'b0, RegConfig, '0,
                 32'(Cfg.NumCores) | (32'(Cfg.NumSlices) << 4) | (32'(Cfg.NumWalkers) << 8) |
               (32'(Cfg.DtlbEntries) << 16),
                 1'b0, "CONFIG");
      apb_expect(1'b0, RegUnmapped, '0, '0, 1'b1, "unmapped read");
      apb_expect(1'b0, RegCmdPush, '0, '0, 1'b0, "CMD_PUSH read");
      apb_expect(1'b1, RegId, 32'h1234_5678, '0, 1'b1, "ID write");
      apb_expect(1'b0, RegId, '0, IdValue, 1'b0, "ID after the refused write");

      // A barrier starts no invalidation, a global fence and a command start one each
      $display("[%0d] operations and their events", cycle);
      cycles(4);
      starts_before = shootdown_starts;
      request = '0;
      request.op = FENCE_INVAL_IR;
      request.id = 4'h2;
      harness.fence_req[0] = request;
      harness.fence_req_valid[0] = 1'b1;
      do @(posedge clk); while (!harness.fence_req_ready[0]);
      #1 harness.fence_req_valid[0] = 1'b0;
      wait_ack(0, 4'h2, "barrier");
      cycles(8);
      if (shootdown_starts != starts_before) fail("a barrier started an invalidation");
      request = '0;
      request.op = FENCE_SFENCE_VMA;
      request.global_op = 1'b1;
      request.id = 4'h5;
      harness.fence_req[1] = request;
      harness.fence_req_valid[1] = 1'b1;
      do @(posedge clk); while (!harness.fence_req_ready[1]);
      #1 harness.fence_req_valid[1] = 1'b0;
      wait_ack(1, 4'h5, "global SFENCE.VMA");
      cycles(4);
      if (shootdown_starts != starts_before + 1 || shootdown_dones != starts_before + 1) begin
        fail($sformatf(
             "%0d starts and %0d completions for one fence",
             shootdown_starts - starts_before,
             shootdown_dones - starts_before
             ));
      end
      apb_expect(1'b1, RegCmdBaseLo, 32'h0020_0000, '0, 1'b0, "CMD_BASE_LO");
      apb_expect(1'b1, RegCmdBaseHi, 32'h0000_0000, '0, 1'b0, "CMD_BASE_HI");
      apb_expect(1'b1, RegCmdPagesLo, 32'd512, '0, 1'b0, "CMD_PAGES_LO");
      apb_expect(1'b1, RegCmdPagesHi, '0, '0, 1'b0, "CMD_PAGES_HI");
      apb_expect(1'b1, RegCmdPush, 32'h1, '0, 1'b0, "CMD_PUSH");
      begin
        int unsigned polls;
        polls = 0;
        do begin
          apb(1'b0, RegCmdStatus, '0, rdata, slverr);
          polls++;
        end while (rdata[31:16] != 16'd1 && polls < 200);
        if (rdata !== 32'h0001_0000) fail($sformatf("CMD_STATUS %h after one command", rdata));
      end
      cycles(4);
      if (shootdown_starts != starts_before + 2 || shootdown_dones != starts_before + 2) begin
        fail("a tag-policy command did not start and complete one invalidation");
      end

      // Reset with a walk and its AtomicCompare in flight, then the first cycle again
      $display("[%0d] reset in mid-traffic", cycle);
      memory[leaf_addr(pages[5])] = leaf_pte(ppn_t'(44'h3_4523), 1'b0, 1'b0);
      harness.dtlb_req[1][0] = '{
          tag: 8'h50,
          vaddr: pages[5],
          access : ACC_STORE,
          hlvx: 1'b0,
          ctx: sv39_ctx(1'b1)
      };
      harness.dtlb_req_valid[1][0] = 1'b1;
      do @(posedge clk); while (!harness.dtlb_req_ready[1][0]);
      #1 harness.dtlb_req_valid[1][0] = 1'b0;
      while (!(harness.axi_ar_valid || harness.axi_aw_valid)) @(posedge clk);
      repeat (2) @(posedge clk);
      #2 rst_n = 1'b0;
      idle_inputs();
      repeat (5) @(posedge clk);
      for (int core = 0; core < Cfg.NumCores; core++) begin
        for (int port = 0; port < DtlbLookupPorts; port++) dtlb_seen[core][port].delete();
        itlb_seen[core].delete();
        acks[core].delete();
      end
      first_cycle("reset 2");
      lookup(1, 0, 8'h51, pages[4] + 64'h8, ACC_LOAD, sv39_ctx(1'b1), translated(
             sv39_translate(pages[4] + 64'h8)), "load after the second reset", latency);

    end
    cycles(10);
    errors += harness.errors;
    if (harness.reset_checks == 0) fail("no output was checked in reset");
    $display("[%0d] %0d reads, %0d AtomicCompares, %0d invalidations", cycle, reads, atomics,
             shootdown_starts);
    if (errors != 0) begin
      $display("FAIL tb_iface: %0d errors", errors);
      $fatal(1, "errors");
    end
    $display("PASS tb_iface");
    $finish;
  end

endmodule
