// Memory port under the fastest environment
module tb;
  import alp_pkg::*;

  localparam int unsigned AxiIds = 2;
  localparam int unsigned CheckDepth = 2;
  localparam int unsigned AmoSlots = 1;
  localparam int unsigned Sources = 2;
  localparam int unsigned Requesters = 2;
  localparam int unsigned Walk = 0;
  localparam int unsigned Tag = 1;
  localparam int unsigned Cycles = 40000;
  localparam int unsigned DrainCycles = 200;

  function automatic alp_cfg_t make_cfg();
    alp_cfg_t cfg = AlpDefaultCfg;
    cfg.AxiIds = AxiIds;
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = make_cfg();

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Ports
  logic     req_valid     [Requesters];
  mem_req_t req           [Requesters];
  logic     req_ready     [Requesters];
  logic     rsp_valid     [Requesters];
  mem_rsp_t rsp           [Requesters];
  logic     chk_req_valid;
  chk_req_t chk_req;
  logic     chk_req_ready;
  logic     chk_rsp_valid;
  chk_rsp_t chk_rsp;
  logic     aw_valid;
  axi_aw_t  aw;
  logic     aw_ready;
  logic     w_valid;
  axi_w_t   w;
  logic     w_ready;
  logic     b_valid;
  axi_b_t   b;
  logic     b_ready;
  logic     ar_valid;
  axi_ar_t  ar;
  logic     ar_ready;
  logic     r_valid;
  axi_r_t   r;
  logic     r_ready;

  alp_mem_port #(
      .Cfg       (Cfg),
      .CheckDepth(CheckDepth),
      .AmoSlots  (AmoSlots)
  ) dut (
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
      .tag_rsp_o       (rsp[Tag]),
      .chk_req_valid_o (chk_req_valid),
      .chk_req_o       (chk_req),
      .chk_req_ready_i (chk_req_ready),
      .chk_rsp_valid_i (chk_rsp_valid),
      .chk_rsp_i       (chk_rsp),
      .axi_aw_valid_o  (aw_valid),
      .axi_aw_o        (aw),
      .axi_aw_ready_i  (aw_ready),
      .axi_w_valid_o   (w_valid),
      .axi_w_o         (w),
      .axi_w_ready_i   (w_ready),
      .axi_b_valid_i   (b_valid),
      .axi_b_i         (b),
      .axi_b_ready_o   (b_ready),
      .axi_ar_valid_o  (ar_valid),
      .axi_ar_o        (ar),
      .axi_ar_ready_i  (ar_ready),
      .axi_r_valid_i   (r_valid),
      .axi_r_i         (r),
      .axi_r_ready_o   (r_ready)
  );

  // Environment state
  bit          stopping;
  bit          busy        [Requesters] [Sources];
  int unsigned checks_owed;
  int unsigned check_wait;
  bit          r_owed      [    AxiIds];
  bit          b_owed      [    AxiIds];
  int unsigned age         [    AxiIds];
  int unsigned aw_seq      [    AxiIds];
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned errors;
  int unsigned accepted    [Requesters];
  int unsigned answered    [Requesters];
  int unsigned faults;

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Take a ready low for at most one cycle in a row
  function automatic logic next_ready(logic valid, logic ready);
    return (valid && !ready) || chance(60);
  endfunction

  function automatic mem_req_t new_request(int unsigned requester, int unsigned source);
    mem_req_t request = '0;
    request.src   = mem_src_id_t'(source);
    request.paddr = paddr_t'({$urandom, $urandom});
    if (requester == Tag) request.kind = MEM_TAG_READ;
    else request.kind = chance(25) ? MEM_PTE_AMO : MEM_PTE_READ;
    request.compare = {$urandom, $urandom};
    request.swap = {$urandom, $urandom};
    return request;
  endfunction

  function automatic logic [1:0] new_resp();
    return chance(5) ? AxiRespSlverr : AxiRespOkay;
  endfunction

  // Play both requesters, the check port and the subordinate
  always @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned requester = 0; requester < Requesters; requester++) begin
        req_valid[requester] <= 1'b0;
        req[requester] <= '0;
        for (int unsigned source = 0; source < Sources; source++) busy[requester][source] = 1'b0;
      end
      chk_req_ready <= 1'b0;
      chk_rsp_valid <= 1'b0;
      chk_rsp <= '0;
      ar_ready <= 1'b0;
      aw_ready <= 1'b0;
      w_ready <= 1'b0;
      r_valid <= 1'b0;
      r <= '0;
      b_valid <= 1'b0;
      b <= '0;
      checks_owed = 0;
      check_wait = 0;
      aw_count = 0;
      w_count = 0;
      for (int unsigned id = 0; id < AxiIds; id++) begin
        r_owed[id] = 1'b0;
        b_owed[id] = 1'b0;
        age[id] = 0;
        aw_seq[id] = 0;
      end
    end else begin
      int unsigned oldest;
      bit found;

      // Check answers against the requests taken
      for (int unsigned requester = 0; requester < Requesters; requester++) begin
        if (rsp_valid[requester]) begin
          int unsigned source;
          source = int'(rsp[requester].src);
          if (source >= Sources || !busy[requester][source]) begin
            $error("requester %0d: response for source %0d that has no request", requester, source);
            errors++;
          end else begin
            busy[requester][source] = 1'b0;
          end
          answered[requester]++;
          if (rsp[requester].fault) faults++;
        end
      end

      // Offer new requests and hold refused ones
      for (int unsigned requester = 0; requester < Requesters; requester++) begin
        if (req_valid[requester] && req_ready[requester]) begin
          busy[requester][req[requester].src] = 1'b1;
          accepted[requester]++;
        end
        if (!req_valid[requester] || req_ready[requester]) begin
          int unsigned start;
          int unsigned source;
          start = $urandom % Sources;
          req_valid[requester] <= 1'b0;
          for (int unsigned offset = 0; offset < Sources; offset++) begin
            source = (start + offset) % Sources;
            if (!stopping && !busy[requester][source] && chance(70)) begin
              req_valid[requester] <= 1'b1;
              req[requester] <= new_request(requester, source);
              break;
            end
          end
        end
      end

      // Answer checks in order, one or two cycles after each is sent
      check_wait  = (checks_owed != 0 && !chk_rsp_valid) ? check_wait + 1 : 0;
      checks_owed = checks_owed + int'(chk_req_valid && chk_req_ready) - int'(chk_rsp_valid);
      chk_rsp_valid <= checks_owed != 0 && (check_wait >= 1 || chance(50));
      chk_rsp.allow <= chance(90);
      chk_rsp.atomic_ok <= chance(90);
      chk_req_ready <= next_ready(chk_req_valid, chk_req_ready);

      // Follow what each ID owes, as the proof's subordinate does
      for (int unsigned id = 0; id < AxiIds; id++) begin
        if ((r_owed[id] || b_owed[id]) && age[id] < 1) age[id]++;
        if (r_valid && r_ready && int'(r.id) == id) r_owed[id] = 1'b0;
        if (b_valid && b_ready && int'(b.id) == id) b_owed[id] = 1'b0;
        if (ar_valid && ar_ready && int'(ar.id) == id) begin
          r_owed[id] = 1'b1;
          age[id] = 0;
        end
        if (aw_valid && aw_ready && int'(aw.id) == id) begin
          r_owed[id] = 1'b1;
          b_owed[id] = 1'b1;
          aw_seq[id] = aw_count;
          age[id] = 0;
        end
      end
      if (aw_valid && aw_ready) aw_count++;
      if (w_valid && w_ready) w_count++;
      ar_ready <= next_ready(ar_valid, ar_ready);
      aw_ready <= next_ready(aw_valid, aw_ready);
      w_ready  <= next_ready(w_valid, w_ready);

      // Answer R for the oldest owed ID, at once when two are owed
      found  = 1'b0;
      oldest = 0;
      for (int unsigned id = 0; id < AxiIds; id++) begin
        if (r_owed[id] && (!found || age[id] > age[oldest])) begin
          found  = 1'b1;
          oldest = id;
        end
      end
      r_valid <= found && (age[oldest] >= 1 || (r_owed[0] && r_owed[1]) || chance(60));
      r.id <= axi_id_t'(oldest);
      r.data <= {$urandom, $urandom, $urandom, $urandom};
      r.resp <= new_resp();
      r.last <= 1'b1;

      // Answer B once its W has gone, holding a stalled B
      if (!(b_valid && !b_ready)) begin
        found = 1'b0;
        for (int unsigned id = 0; id < AxiIds; id++) begin
          if (b_owed[id] && w_count > aw_seq[id] && !found) begin
            found  = 1'b1;
            oldest = id;
          end
        end
        b_valid <= found && (age[oldest] >= 1 || chance(60));
        b.id <= axi_id_t'(oldest);
        b.resp <= new_resp();
      end
    end
  end

  // Run, drain and report
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $display("mem_port_refusal: %0d IDs, check queue of %0d, %0d atomic slot, %0d sources each",
             AxiIds, CheckDepth, AmoSlots, Sources);
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (cycle % 10000 == 0) begin
        $display("mem_port_refusal: cycle %0d, %0d walk and %0d tag requests taken", cycle,
                 accepted[Walk], accepted[Tag]);
      end
    end
    stopping = 1'b1;
    repeat (DrainCycles) @(posedge clk);
    for (int unsigned requester = 0; requester < Requesters; requester++) begin
      for (int unsigned source = 0; source < Sources; source++) begin
        if (busy[requester][source]) begin
          $error("requester %0d source %0d unanswered after the drain", requester, source);
          errors++;
        end
      end
      if (accepted[requester] != answered[requester]) begin
        $error("requester %0d: %0d taken, %0d answered", requester, accepted[requester],
               answered[requester]);
        errors++;
      end
    end
    $display("mem_port_refusal: %0d walk and %0d tag requests answered, %0d faults",
             answered[Walk], answered[Tag], faults);
    if (errors == 0) $display("PASS: mem_port_refusal");
    else $display("FAIL: mem_port_refusal, %0d errors", errors);
    $finish;
  end

endmodule
