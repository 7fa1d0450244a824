// Memory port unit test
module tb;
  import alp_pkg::*;
  import alp_mem_tb_pkg::*;

`ifdef MEM_TB_AXI_IDS
  localparam int unsigned AxiIds = `MEM_TB_AXI_IDS;
`else
  localparam int unsigned AxiIds = 32;
`endif

  function automatic alp_cfg_t make_cfg();
    alp_cfg_t cfg = AlpDefaultCfg;
    cfg.AxiIds = AxiIds;
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = make_cfg();
  localparam int unsigned Requesters = 2;
  localparam int unsigned Walk = 0;
  localparam int unsigned Tag = 1;
  localparam int unsigned SrcCount = 32;
  localparam int unsigned CheckDepth = 8;
  localparam int unsigned AmoSlots = 4;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned IdleTimeout = 20000;
  localparam int unsigned PoolLines = 24;
  localparam int unsigned PoolSingles = 16;
  localparam int unsigned IdOverhead = 3;

  logic clk;
  logic rst_n;

  // Requester ports
  logic req_valid[Requesters];
  mem_req_t req[Requesters];
  logic req_ready[Requesters];
  logic rsp_valid[Requesters];
  mem_rsp_t rsp[Requesters];

  alp_mem_harness #(
      .Cfg       (Cfg),
      .CheckDepth(CheckDepth),
      .AmoSlots  (AmoSlots)
  ) memory (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .walk_req_valid_i(req_valid[Walk]),
      .walk_req_i      (req[Walk]),
      .walk_req_ready_o(req_ready[Walk]),
      .walk_rsp_valid_o(rsp_valid[Walk]),
      .walk_rsp_o      (rsp[Walk]),
      .tag_req_valid_i (req_valid[Tag]),
      .tag_req_i       (req[Tag]),
      .tag_req_ready_o (req_ready[Tag]),
      .tag_rsp_valid_o (rsp_valid[Tag]),
      .tag_rsp_o       (rsp[Tag])
  );

  // Environment
  alp_word_store store;
  alp_mem_rules  rules;
  alp_axi_knobs  axi_knobs;
  alp_chk_knobs  chk_knobs;

  // Scoreboard state
  typedef struct {
    paddr_t addr;
    bit atomic;
  } chk_wait_t;

  bit pending_valid[Requesters][SrcCount];
  mem_req_t pending_req[Requesters][SrcCount];
  bit src_busy[Requesters][SrcCount];
  mem_req_t send_q[Requesters][$];
  int unsigned valid_percent[Requesters];
  word_t ref_mem[paddr_t];
  paddr_t addr_pool[$];
  int unsigned reads_open[paddr_t];
  bit atomic_open[paddr_t];
  chk_req_t chk_expect[$];
  chk_wait_t chk_wait[$];
  int unsigned axi_expect_read[paddr_t];
  int unsigned axi_expect_atomic[paddr_t];
  bit release_pending;
  mem_req_t last_request;
  int unsigned write_percent;
  longint unsigned cycle;

  // Statistics
  int unsigned errors;
  int unsigned generated;
  int unsigned answered;
  int unsigned dropped;
  int unsigned accepted[Requesters];
  int unsigned read_ok;
  int unsigned read_faults;
  int unsigned amo_swapped;
  int unsigned amo_kept;
  int unsigned amo_faults;
  int unsigned refusals;
  int unsigned b_stalls;
  int unsigned rsp_both_cycles;
  int unsigned soft_writes;

  function automatic void fail(string message);
    $error("%0t: %s", $time, message);
    errors++;
  endfunction

  function automatic chk_kind_e chk_kind_of(mem_kind_e kind);
    case (kind)
      MEM_PTE_AMO: return CHK_PTE_UPDATE;
      MEM_TAG_READ: return CHK_TAG_READ;
      default: return CHK_PTE_READ;
    endcase
  endfunction

  function automatic paddr_t word_of(paddr_t addr);
    return {addr[PaWidth-1:3], 3'b000};
  endfunction

  function automatic int unsigned free_src(int unsigned requester);
    int unsigned start = $urandom % SrcCount;
    for (int unsigned offset = 0; offset < SrcCount; offset++) begin
      int unsigned src = (start + offset) % SrcCount;
      if (!src_busy[requester][src]) return src;
    end
    return SrcCount;
  endfunction

  // Build a request, or return 0 when no source or address is free
  function automatic bit make_request(int unsigned requester, mem_kind_e kind, paddr_t addr,
                                      bit compare_equal, output mem_req_t request);
    int unsigned src = free_src(requester);
    paddr_t word = word_of(addr);
    if (src == SrcCount) return 1'b0;
    if (!ref_mem.exists(word)) set_word(word, {$urandom, $urandom});
    if (atomic_open.exists(word) && atomic_open[word]) return 1'b0;
    if (kind == MEM_PTE_AMO && reads_open.exists(word) && reads_open[word] != 0) return 1'b0;
    request = '0;
    request.src = mem_src_id_t'(src);
    request.core = core_id_t'($urandom);
    request.kind = kind;
    request.paddr = addr;
    if (kind == MEM_PTE_AMO) begin
      request.compare = compare_equal ? ref_mem[word] : ref_mem[word] ^ (64'h1 << ($urandom % 64));
      request.swap = {$urandom, $urandom};
      atomic_open[word] = 1'b1;
    end else begin
      if (reads_open.exists(word)) reads_open[word]++;
      else reads_open[word] = 1;
    end
    src_busy[requester][src] = 1'b1;
    pending_valid[requester][src] = 1'b1;
    pending_req[requester][src] = request;
    generated++;
    return 1'b1;
  endfunction

  // Queue a request for one requester
  function automatic bit queue_request(int unsigned requester, mem_kind_e kind, paddr_t addr,
                                       bit compare_equal);
    mem_req_t request;
    if (!make_request(requester, kind, addr, compare_equal, request)) return 1'b0;
    send_q[requester].push_back(request);
    return 1'b1;
  endfunction

  // Draw a random request
  function automatic bit queue_random(int unsigned requester, int unsigned amo_percent);
    mem_kind_e kind;
    paddr_t addr = addr_pool[$urandom%addr_pool.size()];
    if (requester == Tag) begin
      kind = MEM_TAG_READ;
      addr = {addr[PaWidth-1:3], 2'(($urandom % 4)), 1'b0};
    end else begin
      kind = chance(amo_percent) ? MEM_PTE_AMO : MEM_PTE_READ;
    end
    return queue_request(requester, kind, addr, chance(60));
  endfunction

  function automatic void release_address(mem_req_t request);
    paddr_t word = word_of(request.paddr);
    if (request.kind == MEM_PTE_AMO) atomic_open[word] = 1'b0;
    else reads_open[word]--;
  endfunction

  // Check one response against the memory image
  function automatic void check_response(int unsigned requester, mem_rsp_t response);
    mem_req_t request;
    paddr_t word;
    bit expect_fault;
    if (!pending_valid[requester][response.src]) begin
      fail($sformatf(
           "requester %0d: response for src %0d that nothing waits for", requester, response.src));
      return;
    end
    request = pending_req[requester][response.src];
    pending_valid[requester][response.src] = 1'b0;
    src_busy[requester][response.src] = 1'b0;
    answered++;
    word = word_of(request.paddr);
    release_address(request);
    if (rules.refused(request.paddr, request.core, request.kind)) begin
      refusals++;
      if (!response.fault)
        fail($sformatf(
             "requester %0d src %0d addr %h: refused by the check, answered without fault",
             requester,
             response.src,
             request.paddr
             ));
      return;
    end
    expect_fault = rules.axi_fault(word, request.kind);
    if (response.fault != expect_fault) begin
      fail($sformatf(
           "requester %0d src %0d kind %0d addr %h: fault %0d, expected %0d",
           requester,
           response.src,
           request.kind,
           request.paddr,
           response.fault,
           expect_fault
           ));
      return;
    end
    if (expect_fault) begin
      if (request.kind == MEM_PTE_AMO) amo_faults++;
      else read_faults++;
      return;
    end
    if (response.data != ref_mem[word]) begin
      fail($sformatf(
           "requester %0d src %0d kind %0d addr %h: data %h, expected %h",
           requester,
           response.src,
           request.kind,
           request.paddr,
           response.data,
           ref_mem[word]
           ));
      return;
    end
    if (request.kind != MEM_PTE_AMO) begin
      read_ok++;
    end else if (ref_mem[word] == request.compare) begin
      ref_mem[word] = request.swap;
      amo_swapped++;
    end else begin
      amo_kept++;
    end
  endfunction

  // Forget requests lost to a reset
  // An atomic in flight may have been performed, so its word may hold either
  // the old value or the swap value.
  function automatic void drop_in_flight();
    for (int unsigned requester = 0; requester < Requesters; requester++) begin
      send_q[requester].delete();
      for (int unsigned src = 0; src < SrcCount; src++) begin
        if (pending_valid[requester][src]) begin
          mem_req_t request = pending_req[requester][src];
          paddr_t   word = word_of(request.paddr);
          if (request.kind == MEM_PTE_AMO) begin
            word_t now = store.read64(word);
            if (now == request.swap && ref_mem[word] == request.compare) ref_mem[word] = now;
            else if (now != ref_mem[word])
              fail($sformatf(
                   "reset: word %h holds %h, neither %h nor the swap %h",
                   word,
                   now,
                   ref_mem[word],
                   request.swap
                   ));
          end
          release_address(request);
          pending_valid[requester][src] = 1'b0;
          dropped++;
        end
        src_busy[requester][src] = 1'b0;
      end
    end
    chk_expect.delete();
    chk_wait.delete();
    axi_expect_read.delete();
    axi_expect_atomic.delete();
  endfunction

  function automatic int unsigned open_count();
    int unsigned count = 0;
    for (int unsigned requester = 0; requester < Requesters; requester++) begin
      count += send_q[requester].size();
      for (int unsigned src = 0; src < SrcCount; src++) count += pending_valid[requester][src];
    end
    return count;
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

  // Drive requests, watch the check port and AXI, check responses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned requester = 0; requester < Requesters; requester++) begin
        if (release_pending && send_q[requester].size() > 0) begin
          req_valid[requester] <= 1'b1;
          req[requester] <= send_q[requester].pop_front();
        end else begin
          req_valid[requester] <= 1'b0;
          req[requester] <= '0;
        end
      end
    end else begin
      cycle++;

      // Checks go out in acceptance order
      if (memory.chk_req_valid && memory.chk_req_ready) begin
        if (chk_expect.size() == 0) begin
          fail("check request with no accepted access");
        end else begin
          automatic chk_req_t expected = chk_expect.pop_front();
          if (memory.chk_req != expected)
            fail($sformatf("check request %p, expected %p", memory.chk_req, expected));
          chk_wait.push_back('{word_of(memory.chk_req.paddr), memory.chk_req.kind == CHK_PTE_UPDATE});
        end
      end

      // Passed checks license one AXI access each
      if (memory.chk_rsp_valid) begin
        if (chk_wait.size() == 0) begin
          fail("check response with no check outstanding");
        end else begin
          automatic chk_wait_t waiting = chk_wait.pop_front();
          if (memory.chk_rsp.allow && (!waiting.atomic || memory.chk_rsp.atomic_ok)) begin
            if (waiting.atomic) begin
              if (axi_expect_atomic.exists(waiting.addr)) axi_expect_atomic[waiting.addr]++;
              else axi_expect_atomic[waiting.addr] = 1;
            end else begin
              if (axi_expect_read.exists(waiting.addr)) axi_expect_read[waiting.addr]++;
              else axi_expect_read[waiting.addr] = 1;
            end
          end
        end
      end
      if (memory.axi_ar_valid && memory.axi_ar_ready) begin
        if (!axi_expect_read.exists(memory.axi_ar.addr) || axi_expect_read[memory.axi_ar.addr] == 0)
          fail($sformatf("AR to %h without a passed check", memory.axi_ar.addr));
        else axi_expect_read[memory.axi_ar.addr]--;
      end
      if (memory.axi_aw_valid && memory.axi_aw_ready) begin
        if (!axi_expect_atomic.exists(memory.axi_aw.addr) || axi_expect_atomic[memory.axi_aw.addr] == 0)
          fail($sformatf("AW to %h without a passed check", memory.axi_aw.addr));
        else axi_expect_atomic[memory.axi_aw.addr]--;
      end
      if (memory.axi_b_valid && !memory.axi_b_ready) b_stalls++;

      // Responses
      if (rsp_valid[Walk] && rsp_valid[Tag]) rsp_both_cycles++;
      for (int unsigned requester = 0; requester < Requesters; requester++) begin
        if (rsp_valid[requester]) check_response(requester, rsp[requester]);
      end

      // Requests hold until taken
      for (int unsigned requester = 0; requester < Requesters; requester++) begin
        automatic bit busy = req_valid[requester];
        if (req_valid[requester] && req_ready[requester]) begin
          chk_req_t expected;
          expected.paddr = req[requester].paddr;
          expected.core  = req[requester].core;
          expected.kind  = chk_kind_of(req[requester].kind);
          chk_expect.push_back(expected);
          accepted[requester]++;
          busy = 1'b0;
        end
        if (!busy && send_q[requester].size() > 0 && chance(valid_percent[requester])) begin
          req_valid[requester] <= 1'b1;
          req[requester] <= send_q[requester].pop_front();
        end else if (!busy) begin
          req_valid[requester] <= 1'b0;
          req[requester] <= '0;
        end
      end

      // Software changes words that no access is using
      if (chance(write_percent)) begin
        automatic paddr_t word = addr_pool[$urandom%addr_pool.size()];
        if (!(atomic_open.exists(
                word
            ) && atomic_open[word]) && !(reads_open.exists(
                word
            ) && reads_open[word] != 0)) begin
          automatic word_t value = {$urandom, $urandom};
          store.write64(word, value);
          ref_mem[word] = value;
          soft_writes++;
        end
      end
    end
  end

  // Reset ends with every output idle
  // Skip the first edge, which may be the one that applies a reset held since
  // time zero.
  int unsigned reset_edges;
  always @(posedge clk) begin
    if (rst_n) begin
      reset_edges <= 0;
    end else begin
      reset_edges <= reset_edges + 1;
      if (reset_edges != 0 && (rsp_valid[Walk] || rsp_valid[Tag] || memory.chk_req_valid || memory.axi_ar_valid || memory.axi_aw_valid ||
          memory.axi_w_valid || memory.axi_r_ready || memory.axi_b_ready))
        fail("memory port output active during reset");
    end
  end

  task automatic wait_idle(string phase);
    int unsigned waited = 0;
    while (open_count() != 0 || req_valid[Walk] || req_valid[Tag]) begin
      @(posedge clk);
      waited++;
      if (waited > IdleTimeout) begin
        fail($sformatf(
             "%s: %0d requests still open after %0d cycles", phase, open_count(), IdleTimeout));
        $display("FAIL: %s did not drain", phase);
        $fatal(1, "drain");
      end
    end
    repeat (4) @(posedge clk);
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

  // Run one request and wait for its answer
  task automatic run_one(int unsigned requester, mem_kind_e kind, paddr_t addr, bit compare_equal);
    @(negedge clk);
    if (!queue_request(requester, kind, addr, compare_equal)) fail("directed request not queued");
    last_request = send_q[requester][$];
    wait_idle("directed");
  endtask

  task automatic expect_word(paddr_t addr, word_t value, string what);
    if (store.read64(addr) !== value)
      fail($sformatf("%s: memory %h holds %h, expected %h", what, addr, store.read64(addr), value));
    if (ref_mem[word_of(addr)] !== value)
      fail($sformatf(
           "%s: reference %h holds %h, expected %h", what, addr, ref_mem[word_of(addr)], value));
  endtask

  function automatic void set_word(paddr_t addr, word_t value);
    store.write64(addr, value);
    ref_mem[word_of(addr)] = value;
  endfunction

  // Hand-checked cases, one access at a time
  task automatic directed_phase();
    paddr_t base = 56'h00_1234_5678_9a00;
    int unsigned faults_before;
    $display("phase directed: single accesses with hand-computed results");
    rules.clear_forced();
    rules.deny_percent = 0;
    rules.no_atomic_percent = 0;
    rules.error_percent = 0;
    set_word(base, 64'h1111_2222_3333_4444);
    set_word(base + 8, 64'h5555_6666_7777_8888);

    // Read both halves of a line
    run_one(Walk, MEM_PTE_READ, base, 1'b0);
    run_one(Walk, MEM_PTE_READ, base + 8, 1'b0);
    run_one(Tag, MEM_TAG_READ, base + 14, 1'b0);

    // AtomicCompare in each half, then one whose compare fails
    run_one(Walk, MEM_PTE_AMO, base, 1'b1);
    expect_word(base, last_request.swap, "swap in lower half");
    set_word(base, 64'h0000_0000_0000_00c1);
    begin
      mem_req_t request;
      @(negedge clk);
      void'(make_request(Walk, MEM_PTE_AMO, base + 8, 1'b1, request));
      request.compare = 64'h5555_6666_7777_8888;
      request.swap = 64'h5555_6666_7777_88c8;
      pending_req[Walk][request.src] = request;
      send_q[Walk].push_back(request);
      wait_idle("directed upper swap");
      expect_word(base + 8, 64'h5555_6666_7777_88c8, "swap in upper half");
      expect_word(base, 64'h0000_0000_0000_00c1, "lower half untouched");
      @(negedge clk);
      void'(make_request(Walk, MEM_PTE_AMO, base, 1'b0, request));
      request.compare = 64'h0000_0000_0000_0081;
      request.swap = 64'h0000_0000_0000_00c1;
      pending_req[Walk][request.src] = request;
      send_q[Walk].push_back(request);
      wait_idle("directed failed compare");
      expect_word(base, 64'h0000_0000_0000_00c1, "failed compare keeps the word");
    end

    // Check-port refusals never reach AXI
    faults_before = refusals;
    rules.forced_deny[base+16] = 1'b1;
    rules.forced_no_atomic[base+24] = 1'b1;
    set_word(base + 24, 64'h0000_0000_0000_0041);
    run_one(Walk, MEM_PTE_READ, base + 16, 1'b0);
    run_one(Tag, MEM_TAG_READ, base + 18, 1'b0);
    run_one(Walk, MEM_PTE_AMO, base + 16, 1'b1);
    run_one(Walk, MEM_PTE_AMO, base + 24, 1'b1);
    run_one(Walk, MEM_PTE_READ, base + 24, 1'b0);
    expect_word(base + 24, 64'h0000_0000_0000_0041, "refused atomic keeps the word");
    if (refusals - faults_before != 4) fail("directed: expected four refusals");
    if (memory.u_axi.read_traffic.exists(
            base + 16
        ) || memory.u_axi.atomic_traffic.exists(
            base + 16
        ) || memory.u_axi.atomic_traffic.exists(
            base + 24
        ))
      fail("directed: a refused access reached AXI");

    // Error responses fault their own access only
    rules.forced_read_resp[base+32]   = AxiRespSlverr;
    rules.forced_read_resp[base+40]   = AxiRespDecerr;
    rules.forced_atomic_resp[base+48] = {AxiRespSlverr, AxiRespOkay};
    rules.forced_atomic_resp[base+56] = {AxiRespOkay, AxiRespDecerr};
    rules.forced_atomic_resp[base+64] = {AxiRespDecerr, AxiRespSlverr};
    set_word(base + 48, 64'h0000_0000_0000_0001);
    set_word(base + 56, 64'h0000_0000_0000_0001);
    set_word(base + 64, 64'h0000_0000_0000_0001);
    faults_before = read_faults + amo_faults;
    run_one(Walk, MEM_PTE_READ, base + 32, 1'b0);
    run_one(Tag, MEM_TAG_READ, base + 40, 1'b0);
    run_one(Walk, MEM_PTE_AMO, base + 48, 1'b1);
    run_one(Walk, MEM_PTE_AMO, base + 56, 1'b1);
    run_one(Walk, MEM_PTE_AMO, base + 64, 1'b1);
    if (read_faults + amo_faults - faults_before != 5) fail("directed: expected five AXI faults");
    expect_word(base + 48, 64'h0000_0000_0000_0001, "R error leaves the word");
    expect_word(base + 56, 64'h0000_0000_0000_0001, "B error leaves the word");
    rules.clear_forced();
  endtask

  // Random traffic from both requesters
  task automatic random_phase(string name, int unsigned requests, int unsigned amo_percent,
                              bit walk_only = 1'b0);
    int unsigned issued = 0;
    int unsigned stuck = 0;
    $display("phase %s: %0d random requests, %0d%% atomics", name, requests, amo_percent);
    while (issued < requests) begin
      @(negedge clk);
      for (int unsigned requester = 0; requester < Requesters; requester++) begin
        if (walk_only && requester == Tag) continue;
        if (issued < requests && send_q[requester].size() < 4 && chance(70)) begin
          if (queue_random(requester, amo_percent)) issued++;
          else stuck++;
        end
      end
      if (issued % 1000 == 0 && issued != 0 && send_q[Walk].size() == 0)
        $display("  %0d requests issued, %0d answered", issued, answered);
    end
    wait_idle(name);
  endtask

  function automatic void randomize_knobs();
    axi_knobs.latency_min = urange(1, 4);
    axi_knobs.latency_max = axi_knobs.latency_min + urange(0, 60);
    axi_knobs.ar_ready_percent = urange(30, 100);
    axi_knobs.aw_ready_percent = urange(30, 100);
    axi_knobs.w_ready_percent = urange(30, 100);
    axi_knobs.rsp_percent = urange(30, 100);
    chk_knobs.latency_min = urange(1, 3);
    chk_knobs.latency_max = chk_knobs.latency_min + urange(0, 10);
    chk_knobs.ready_percent = urange(30, 100);
    valid_percent[Walk] = urange(30, 100);
    valid_percent[Tag] = urange(30, 100);
  endfunction

  // Hold every response until all IDs are out
  task automatic exhaustion_phase();
    int unsigned waited = 0;
    int unsigned reads_before;
    $display("phase exhaustion: %0d IDs, %0d atomic slots", AxiIds, AmoSlots);
    rules.deny_percent = 0;
    rules.no_atomic_percent = 0;
    rules.error_percent = 0;
    axi_knobs.ar_ready_percent = 100;
    axi_knobs.aw_ready_percent = 100;
    axi_knobs.w_ready_percent = 100;
    chk_knobs.ready_percent = 100;
    chk_knobs.latency_min = 1;
    chk_knobs.latency_max = 2;
    valid_percent[Walk] = 100;
    valid_percent[Tag] = 100;
    axi_knobs.hold_responses = 1'b1;
    @(negedge clk);
    for (int unsigned index = 0; index < AxiIds + CheckDepth + 2; index++) begin
      int unsigned requester = index % Requesters;
      paddr_t addr = 56'h00_0040_0000_0000 + 56'(index * 16);
      if (!queue_request(requester, requester == Tag ? MEM_TAG_READ : MEM_PTE_READ, addr, 1'b0))
        fail("exhaustion: request not queued");
    end
    while (memory.u_axi.outstanding < AxiIds && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    if (memory.u_axi.outstanding != AxiIds)
      fail($sformatf(
           "exhaustion: %0d AXI reads outstanding, expected %0d", memory.u_axi.outstanding, AxiIds));
    reads_before = memory.u_axi.reads;
    repeat (100) @(posedge clk);
    if (memory.u_axi.reads != reads_before || memory.u_axi.outstanding != AxiIds)
      fail("exhaustion: an AXI request went out with every ID in use");
    if (req_ready[Walk] || req_ready[Tag]) fail("exhaustion: requests accepted past the queue");
    if (send_q[Walk].size() + send_q[Tag].size() + 32'(req_valid[Walk]) + 32'(req_valid[Tag]) != 2)
      fail("exhaustion: the queue did not hold its full depth");
    $display("  %0d reads outstanding, port holds further requests", memory.u_axi.outstanding);
    axi_knobs.hold_responses = 1'b0;
    wait_idle("exhaustion");

    // Atomic slots run out before IDs
    axi_knobs.hold_responses = 1'b1;
    @(negedge clk);
    for (int unsigned index = 0; index < AmoSlots + 3; index++) begin
      paddr_t addr = 56'h00_0050_0000_0000 + 56'(index * 8);
      set_word(addr, 64'(index));
      if (!queue_request(Walk, MEM_PTE_AMO, addr, 1'b1)) fail("exhaustion: atomic not queued");
    end
    waited = 0;
    while (memory.u_axi.outstanding < AmoSlots && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    repeat (50) @(posedge clk);
    if (memory.u_axi.outstanding != AmoSlots)
      fail($sformatf(
           "exhaustion: %0d atomics outstanding, expected %0d", memory.u_axi.outstanding, AmoSlots));
    $display("  %0d atomics outstanding, port holds further atomics", memory.u_axi.outstanding);
    axi_knobs.hold_responses = 1'b0;
    wait_idle("atomic exhaustion");
  endtask

  // Measure acceptance with a fast check port and memory
  task automatic throughput_phase();
    int unsigned first_cycle;
    int unsigned last_cycle;
    int unsigned count = 400;
    int unsigned start_walk;
    int unsigned start_tag;
    real rate;
    real bound;
    $display("phase throughput: back-to-back reads");
    rules.deny_percent = 0;
    rules.no_atomic_percent = 0;
    rules.error_percent = 0;
    axi_knobs.latency_min = 8;
    axi_knobs.latency_max = 8;
    axi_knobs.ar_ready_percent = 100;
    axi_knobs.rsp_percent = 100;
    chk_knobs.latency_min = 1;
    chk_knobs.latency_max = 1;
    chk_knobs.ready_percent = 100;
    valid_percent[Walk] = 100;
    valid_percent[Tag] = 100;
    @(negedge clk);
    start_walk  = accepted[Walk];
    first_cycle = int'(cycle) + 1;
    for (int unsigned index = 0; index < count; index++) begin
      paddr_t addr = 56'h00_0060_0000_0000 + 56'(index * 8);
      while (!queue_request(Walk, MEM_PTE_READ, addr, 1'b0)) @(negedge clk);
    end
    wait (accepted[Walk] - start_walk == count);
    last_cycle = int'(cycle);
    rate = real'(count) / real'(last_cycle - first_cycle + 1);
    $display("  %0d reads accepted in %0d cycles (%0.3f per cycle)", count,
             last_cycle - first_cycle + 1, rate);

    // An ID is held for the memory latency plus three cycles of issue and return
    bound = real'(AxiIds) / real'(axi_knobs.latency_min + IdOverhead);
    if (bound > 1.0) bound = 1.0;
    if (rate < 0.9 * bound)
      fail($sformatf("throughput: %0.3f requests per cycle, expected %0.3f", rate, 0.9 * bound));
    wait_idle("throughput");

    // Alternate under contention
    start_walk = accepted[Walk];
    start_tag  = accepted[Tag];
    for (int unsigned index = 0; index < 64; index++) begin
      void'(queue_request(Walk, MEM_PTE_READ, 56'h00_0070_0000_0000 + 56'(index * 8), 1'b0));
      void'(queue_request(Tag, MEM_TAG_READ, 56'h00_0078_0000_0000 + 56'(index * 8), 1'b0));
      @(negedge clk);
      if (accepted[Walk] - start_walk > accepted[Tag] - start_tag + 1 ||
          accepted[Tag] - start_tag > accepted[Walk] - start_walk + 1)
        fail("contention: requesters not served in turn");
    end
    wait_idle("contention");
  endtask

  // Reset with traffic in flight, then a request in the first cycle
  task automatic reset_phase(int unsigned rounds);
    mem_req_t first;
    for (int unsigned round = 0; round < rounds; round++) begin
      int unsigned waited = 0;
      $display("phase reset %0d: reset with traffic in flight", round);
      randomize_knobs();
      rules.salt = {$urandom, $urandom};
      while (waited < 100 + ($urandom % 200)) begin
        @(negedge clk);
        for (int unsigned requester = 0; requester < Requesters; requester++) begin
          if (send_q[requester].size() < 4) void'(queue_random(requester, 30));
        end
        waited++;
      end
      if (open_count() < 4) fail("reset: too little traffic in flight");
      apply_reset(urange(1, 4));
      wait_idle("after reset");
    end

    // First-cycle request
    $display("phase reset: request in the first cycle after reset");
    @(negedge clk);
    rst_n = 1'b0;
    drop_in_flight();
    set_word(56'h00_0080_0000_0008, 64'h0123_4567_89ab_cdef);
    if (!queue_request(Walk, MEM_PTE_READ, 56'h00_0080_0000_0008, 1'b0))
      fail("reset: first request not queued");
    first = send_q[Walk][0];
    repeat (3) @(posedge clk);
    @(negedge clk);
    release_pending = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    release_pending = 1'b0;
    if (!req_valid[Walk] || !req_ready[Walk])
      fail($sformatf(
           "reset: the first cycle's request was not offered (%0d) or not taken (%0d)",
           req_valid[Walk],
           req_ready[Walk]
           ));
    wait_idle("first cycle");
    if (pending_valid[Walk][first.src]) fail("reset: first request not answered");
  endtask

  initial begin
    store = new();
    rules = new();
    axi_knobs = new();
    chk_knobs = new();
    memory.u_axi.store = store;
    memory.u_axi.rules = rules;
    memory.u_axi.knobs = axi_knobs;
    memory.u_chk.rules = rules;
    memory.u_chk.knobs = chk_knobs;
    valid_percent[Walk] = 80;
    valid_percent[Tag] = 80;
    write_percent = 0;
    release_pending = 1'b0;

    // Fill the address pool: line pairs and single words anywhere in 56 bits
    for (int unsigned line = 0; line < PoolLines; line++) begin
      automatic paddr_t base = {$urandom, $urandom};
      base[3:0] = 4'b0000;
      addr_pool.push_back(base);
      addr_pool.push_back(base + 8);
    end
    for (int unsigned single = 0; single < PoolSingles; single++) begin
      automatic paddr_t base = {$urandom, $urandom};
      base[2:0] = 3'b000;
      addr_pool.push_back(base);
    end
    foreach (addr_pool[i]) set_word(addr_pool[i], {$urandom, $urandom});

    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    directed_phase();

    // Random traffic with errors, refusals and software writes
    for (int unsigned round = 0; round < 4; round++) begin
      randomize_knobs();
      rules.salt = {$urandom, $urandom};
      rules.deny_percent = 8;
      rules.no_atomic_percent = 15;
      rules.error_percent = 8;
      write_percent = 5;
      random_phase($sformatf("random %0d", round), 1500, 30);
    end

    // Fixed latency bunches responses, so R and B meet
    axi_knobs.latency_min = 12;
    axi_knobs.latency_max = 12;
    axi_knobs.rsp_percent = 100;
    axi_knobs.ar_ready_percent = 100;
    axi_knobs.aw_ready_percent = 100;
    axi_knobs.w_ready_percent = 100;
    chk_knobs.latency_min = 1;
    chk_knobs.latency_max = 1;
    chk_knobs.ready_percent = 100;
    valid_percent[Walk] = 100;
    valid_percent[Tag] = 100;
    random_phase("bunched", 2000, 60);

    // B trails R, so completions of both channels pile up
    axi_knobs.latency_min = 6;
    axi_knobs.latency_max = 9;
    axi_knobs.b_delay_min = 1;
    axi_knobs.b_delay_max = 3;
    random_phase("staggered", 2000, 50, 1'b1);
    axi_knobs.b_delay_min = 0;
    axi_knobs.b_delay_max = 0;
    write_percent = 0;

    exhaustion_phase();
    throughput_phase();
    reset_phase(4);
    randomize_knobs();
    random_phase("after reset", 500, 30);

    // Memory and reference agree word for word
    foreach (ref_mem[word]) begin
      if (store.read64(word) != ref_mem[word])
        fail($sformatf(
             "final: memory %h holds %h, reference %h", word, store.read64(word), ref_mem[word]));
    end

    $display("summary: %0d generated, %0d answered, %0d lost to resets", generated, answered,
             dropped);
    $display("summary: reads ok %0d, read faults %0d", read_ok, read_faults);
    $display("summary: atomics swapped %0d, kept %0d, faulted %0d, refused %0d", amo_swapped,
             amo_kept, amo_faults, refusals);
    $display("summary: AXI reads %0d, atomics %0d, errors %0d, max outstanding %0d", memory.u_axi.reads,
             memory.u_axi.atomics, memory.u_axi.errors, memory.u_axi.max_outstanding);
    $display("summary: R and B of one atomic together %0d, B stalls %0d, both responses %0d",
             memory.u_axi.same_cycle_rb, b_stalls, rsp_both_cycles);
    $display("summary: checks %0d, denials %0d, atomic refusals %0d, software writes %0d",
             memory.u_chk.checks, memory.u_chk.denials, memory.u_chk.atomic_refusals, soft_writes);
    if (memory.u_axi.same_cycle_rb == 0) fail("coverage: R and B of one atomic never met");
    if (b_stalls == 0) fail("coverage: B never waited for a response slot");
    if (amo_kept == 0 || amo_swapped == 0 || amo_faults == 0 || read_faults == 0)
      fail("coverage: an outcome class never occurred");
    if (generated != answered + dropped)
      fail($sformatf("%0d requests never answered", generated - answered - dropped));

    if (errors == 0) begin
      $display("PASS: memory port, %0d accesses checked", answered);
    end else begin
      $display("FAIL: memory port, %0d errors", errors);
      $fatal(1, "memory port test failed");
    end
    $finish;
  end

endmodule
