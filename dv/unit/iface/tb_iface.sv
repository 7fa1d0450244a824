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
        checks_due.push_back('{req: harness.chk_req, due: cycle + 1});
      end
    end
  end

  // Take the oldest allowed check of an access, which must precede it
  function automatic void match_check(paddr_t addr, chk_kind_e kind, string channel);
    foreach (checks_allowed[index]) begin
      if (checks_allowed[index].paddr == addr && checks_allowed[index].kind == kind) begin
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
