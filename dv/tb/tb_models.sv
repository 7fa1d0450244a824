// Self-test of the memory and check-port models
module tb_models;
  import alp_pkg::*;
  import alp_tb_pkg::*;

  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned NumReads = 600;
  localparam int unsigned NumAtomics = 200;
  localparam int unsigned NumChecks = 300;
  localparam paddr_t ErrorAddr = paddr_t'(56'h0000_0000_8000_0040);
  localparam paddr_t AtomicBase = paddr_t'(56'h0000_0000_8000_0100);
  localparam paddr_t RaceWatch = ErrorAddr + 8;
  localparam paddr_t RaceTarget = ErrorAddr + 16;

  logic clk;
  logic rst_n;

  logic aw_valid;
  axi_aw_t aw;
  logic aw_ready;
  logic w_valid;
  axi_w_t w;
  logic w_ready;
  logic b_valid;
  axi_b_t b;
  logic b_ready;
  logic ar_valid;
  axi_ar_t ar;
  logic ar_ready;
  logic r_valid;
  axi_r_t r;
  logic r_ready;

  logic chk_valid;
  chk_req_t chk_req;
  logic chk_ready;
  logic chk_rsp_valid;
  chk_rsp_t chk_rsp;

  alp_axi_mem_model u_axi (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .aw_valid_i(aw_valid),
      .aw_i      (aw),
      .aw_ready_o(aw_ready),
      .w_valid_i (w_valid),
      .w_i       (w),
      .w_ready_o (w_ready),
      .b_valid_o (b_valid),
      .b_o       (b),
      .b_ready_i (b_ready),
      .ar_valid_i(ar_valid),
      .ar_i      (ar),
      .ar_ready_o(ar_ready),
      .r_valid_o (r_valid),
      .r_o       (r),
      .r_ready_i (r_ready)
  );

  alp_chk_model u_chk (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_valid_i(chk_valid),
      .req_i      (chk_req),
      .req_ready_o(chk_ready),
      .rsp_valid_o(chk_rsp_valid),
      .rsp_o      (chk_rsp)
  );

  alp_sparse_store store;
  word_t shadow[paddr_t];
  paddr_t id_addr[int];
  bit id_atomic[int];
  word_t id_compare[int];
  word_t id_swap[int];
  word_t id_old[int];
  bit id_r_seen[int];
  bit id_b_seen[int];
  chk_rsp_t chk_expect[$];
  int errors;
  int reads_done;
  int atomics_done;
  int checks_done;
  int error_responses;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Stop a hung test
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL tb_models: watchdog after %0d cycles", WatchdogCycles);
    $fatal(1, "watchdog");
  end

  // Random address among a few lines, so IDs and addresses collide
  function automatic paddr_t random_addr(paddr_t base);
    return base + paddr_t'($urandom_range(7, 0) * 8);
  endfunction

  // Shadow follows every change the model makes
  class shadow_observer extends alp_mem_observer;
    int sw_writes;
    int swaps;
    virtual function void sw_write(longint cycle, paddr_t addr, word_t old_data, word_t new_data);
      if (old_data != shadow_load(addr)) fail($sformatf("software write saw %h at %h", old_data, addr));
      shadow[addr] = new_data;
      sw_writes++;
    endfunction
    virtual function void atomic_done(longint cycle, paddr_t addr, word_t compare, word_t swap,
                                      word_t old_data, bit swapped, bit error);
      if (error) return;
      if (old_data != shadow_load(addr)) fail($sformatf("atomic saw %h at %h", old_data, addr));
      if (swapped != (shadow_load(addr) == compare)) fail("atomic compare outcome");
      if (swapped) begin
        shadow[addr] = swap;
        swaps++;
      end
    endfunction
  endclass

  function automatic word_t shadow_load(paddr_t addr);
    return shadow.exists(addr) ? shadow[addr] : '0;
  endfunction

  // Free ID, or -1
  function automatic int free_id();
    int candidates[$];
    for (int id = 0; id < (1 << AxiIdWidth); id++) if (!id_addr.exists(id)) candidates.push_back(id);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size() - 1, 0)];
  endfunction

  function automatic void fail(string text);
    errors++;
    $error("tb_models: %s", text);
  endfunction

  // Manager requests
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      aw_valid <= 1'b0;
      w_valid <= 1'b0;
      ar <= '0;
      aw <= '0;
      w <= '0;
      r_ready <= 1'b0;
      b_ready <= 1'b0;
      cycle <= 0;
    end else begin
      int id;
      cycle <= cycle + 1;
      r_ready <= ($urandom_range(3, 0) != 0);
      b_ready <= ($urandom_range(3, 0) != 0);

      // Read address channel
      if (ar_valid && ar_ready) ar_valid <= 1'b0;
      if ((!ar_valid || ar_ready) && reads_done + id_addr.size() < NumReads + NumAtomics &&
          $urandom_range(1, 0) == 0) begin
        id = free_id();
        if (id >= 0) begin
          axi_ar_t next;
          next = '0;
          next.id = axi_id_t'(id);
          next.addr = random_addr(ErrorAddr);
          next.size = 3'd3;
          next.burst = AxiBurstIncr;
          id_addr[id] = next.addr;
          id_atomic[id] = 0;
          ar <= next;
          ar_valid <= 1'b1;
        end
      end

      // Atomic on AW and W together
      if (aw_valid && aw_ready) aw_valid <= 1'b0;
      if (w_valid && w_ready) w_valid <= 1'b0;
      if (!aw_valid && !w_valid && atomics_done + 4 < NumAtomics && $urandom_range(3, 0) == 0) begin
        id = free_id();
        if (id >= 0) begin
          axi_aw_t next;
          axi_w_t data;
          automatic paddr_t addr = random_addr(AtomicBase);
          automatic word_t compare = ($urandom_range(1, 0) == 0) ? shadow_load(addr) :
              word_t'($urandom);
          automatic word_t swap = {$urandom, $urandom};
          next = '0;
          next.id = axi_id_t'(id);
          next.addr = addr;
          next.size = 3'd4;
          next.burst = addr[3] ? 2'b10 : AxiBurstIncr;
          next.atop = AxiAtopCompare;
          data.data = addr[3] ? {compare, swap} : {swap, compare};
          data.strb = '1;
          data.last = 1'b1;
          id_addr[id] = addr;
          id_atomic[id] = 1;
          id_compare[id] = compare;
          id_swap[id] = swap;
          id_r_seen[id] = 0;
          id_b_seen[id] = 0;
          aw <= next;
          w <= data;
          aw_valid <= 1'b1;
          w_valid <= 1'b1;
        end
      end
    end
  end

  // Responses against the shadow memory
  always @(posedge clk) begin
    if (rst_n && r_valid && r_ready) begin
      automatic int id = int'(r.id);
      if (!id_addr.exists(id)) begin
        fail($sformatf("R for idle id %0d", id));
      end else begin
        automatic paddr_t addr = id_addr[id];
        automatic word_t data = r.data[addr[3]*64+:64];
        if (r.resp != AxiRespOkay) begin
          error_responses++;
          if (addr != ErrorAddr) fail($sformatf("error response at %h", addr));
        end else if (!id_atomic[id] && data != shadow_load(addr)) begin
          fail($sformatf("id %0d at %h read %h, expected %h", id, addr, data, shadow_load(addr)));
        end
        if (id_atomic[id]) begin
          id_r_seen[id] = 1;
          if (id_b_seen[id]) begin
            id_addr.delete(id);
            atomics_done++;
          end
        end else begin
          id_addr.delete(id);
          reads_done++;
        end
      end
    end
    if (rst_n && b_valid && b_ready) begin
      automatic int id = int'(b.id);
      if (!id_addr.exists(id) || !id_atomic[id]) begin
        fail($sformatf("B for idle id %0d", id));
      end else begin
        id_b_seen[id] = 1;
        if (id_r_seen[id]) begin
          id_addr.delete(id);
          atomics_done++;
        end
      end
    end
  end

  // Check-port traffic
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid <= 1'b0;
      chk_req <= '0;
    end else begin
      if (chk_valid && chk_ready) begin
        chk_expect.push_back(u_chk.knobs.decide(paddr_t'(chk_req.paddr), int'(chk_req.core),
                                                int'(chk_req.kind)));
        chk_valid <= 1'b0;
      end
      if ((!chk_valid || chk_ready) && $urandom_range(1, 0) == 0) begin
        chk_req_t next;
        next.paddr = paddr_t'({$urandom_range(3, 0), 12'h000});
        next.core = core_id_t'($urandom_range(7, 0));
        next.kind = chk_kind_e'($urandom_range(2, 0));
        chk_req <= next;
        chk_valid <= 1'b1;
      end
      if (chk_rsp_valid) begin
        if (chk_expect.size() == 0) begin
          fail("check answer without a request");
        end else if (chk_rsp != chk_expect.pop_front()) begin
          fail("check answer differs from the rule");
        end
        checks_done++;
      end
    end
  end

  initial begin
    shadow_observer observer;
    alp_axi_knobs axi_knobs;
    alp_chk_knobs chk_knobs;
    errors = 0;
    reads_done = 0;
    atomics_done = 0;
    checks_done = 0;
    error_responses = 0;
    store = new();
    axi_knobs = new();
    axi_knobs.read_latency_max = 20;
    axi_knobs.error_rules.push_back(alp_rule(ErrorAddr, ErrorAddr + 7, AxiRespSlverr, 3));
    chk_knobs = new();
    chk_knobs.latency_max = 6;
    chk_knobs.deny_rules.push_back(alp_rule(paddr_t'(56'h1000), paddr_t'(56'h1fff)));
    chk_knobs.atomic_rules.push_back(alp_rule(paddr_t'(56'h2000), paddr_t'(56'h2fff), 0,
                                                        -1, -1, 1 << CHK_PTE_UPDATE));
    observer = new();
    u_axi.store = store;
    u_axi.observer = observer;
    u_axi.arm_race(RACE_AFTER_READ, 0, RaceWatch, RaceTarget, 64'h1234_5678_9abc_def0);
    u_axi.arm_race(RACE_BEFORE_ATOMIC, 0, AtomicBase + 8, AtomicBase + 8, 64'h0fed_cba9_8765_4321);
    u_axi.arm_race(RACE_AT_CYCLE, 500, '0, AtomicBase, 64'h5555_aaaa_5555_aaaa);
    u_axi.knobs = axi_knobs;
    u_chk.knobs = chk_knobs;
    for (int i = 0; i < 8; i++) begin
      automatic paddr_t addr = ErrorAddr + paddr_t'(i * 8);
      shadow[addr] = {$urandom, $urandom};
      store.store(addr, shadow[addr]);
      addr = AtomicBase + paddr_t'(i * 8);
      shadow[addr] = {$urandom, $urandom};
      store.store(addr, shadow[addr]);
    end

    // Reset, then traffic
    $display("tb_models: reset");
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    $display("tb_models: %0d reads, %0d atomics, %0d checks", NumReads, NumAtomics, NumChecks);
    while (reads_done < NumReads || atomics_done + 4 < NumAtomics || checks_done < NumChecks) begin
      @(posedge clk);
      if (cycle % 2000 == 0) begin
        $display("tb_models: cycle %0d reads %0d atomics %0d checks %0d", cycle, reads_done,
                 atomics_done, checks_done);
      end
    end
    repeat (100) @(posedge clk);

    $display("tb_models: cycle %0d reads %0d atomics %0d (%0d swapped) checks %0d errors %0d",
             cycle, reads_done, u_axi.atomic_count, u_axi.atomic_swaps, checks_done, error_responses);

    // Every hook fired, errors and atomics seen
    if (observer.sw_writes != 3) fail($sformatf("%0d software writes, expected 3", observer.sw_writes));
    if (error_responses != 3) fail($sformatf("%0d error responses, expected 3", error_responses));
    if (u_axi.atomic_swaps == 0) fail("no AtomicCompare swapped");
    if (u_axi.atomic_swaps == u_axi.atomic_count) fail("every AtomicCompare swapped");
    if (errors == 0) $display("PASS tb_models");
    else $display("FAIL tb_models: %0d errors", errors);
    $finish;
  end

endmodule
