// Memory port proof harness
module alp_mem_port_fv
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type mem_rsp_t = alp_pkg::mem_rsp_t,
    parameter type chk_req_t = alp_pkg::chk_req_t,
    parameter type chk_rsp_t = alp_pkg::chk_rsp_t,
    parameter type axi_aw_t = alp_pkg::axi_aw_t,
    parameter type axi_w_t = alp_pkg::axi_w_t,
    parameter type axi_b_t = alp_pkg::axi_b_t,
    parameter type axi_ar_t = alp_pkg::axi_ar_t,
    parameter type axi_r_t = alp_pkg::axi_r_t,
    parameter int unsigned AxiIds = 4,
    parameter int unsigned CheckDepth = 4,
    parameter int unsigned AmoSlots = 2,
    parameter int unsigned SourceWidth = 2,
    parameter int unsigned ReadyStall = 2,
    parameter int unsigned CheckLatency = 3,
    parameter int unsigned MemLatency = 4,
    parameter int unsigned ResponseBound = 40,
    parameter bit CheckWalkRefusal = 1'b0,
    parameter int unsigned WalkRefusal = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input logic                   walk_valid_i,
    input logic [SourceWidth-1:0] walk_src_i,
    input mem_kind_e              walk_kind_i,
    input logic                   walk_upper_i,
    input logic                   tag_valid_i,
    input logic [SourceWidth-1:0] tag_src_i,
    input logic                   chk_req_ready_i,
    input logic                   chk_rsp_valid_i,
    input chk_rsp_t               chk_rsp_i,
    input logic                   axi_aw_ready_i,
    input logic                   axi_w_ready_i,
    input logic                   axi_b_valid_i,
    input axi_id_t                axi_b_id_i,
    input logic [1:0]             axi_b_resp_i,
    input logic                   axi_ar_ready_i,
    input logic                   axi_r_valid_i,
    input axi_id_t                axi_r_id_i,
    input logic [1:0]             axi_r_resp_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.AxiIds = AxiIds;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam int unsigned Sources = 1 << SourceWidth;
  localparam int unsigned StallWidth = $clog2(ReadyStall + 1);
  localparam int unsigned CheckWaitWidth = $clog2(CheckLatency + 1);
  localparam int unsigned MemWaitWidth = $clog2(MemLatency + 1);
  localparam int unsigned CheckCountWidth = $clog2(CheckDepth + 1);
  localparam int unsigned SeqWidth = 3;

  typedef logic [SeqWidth-1:0] seq_t;

  // Requests carry only the fields that steer the port
  mem_req_t walk_req;
  mem_req_t tag_req;
  logic     walk_req_ready;
  logic     tag_req_ready;
  logic     walk_rsp_valid;
  mem_rsp_t walk_rsp;
  logic     tag_rsp_valid;
  mem_rsp_t tag_rsp;

  always_comb begin
    walk_req = '0;
    walk_req.src = mem_src_id_t'(walk_src_i);
    walk_req.kind = walk_kind_i;
    walk_req.paddr[3] = walk_upper_i;
    tag_req = '0;
    tag_req.src = mem_src_id_t'(tag_src_i);
    tag_req.kind = MEM_TAG_READ;
  end

  // Check port and AXI
  logic     chk_req_valid;
  chk_req_t chk_req;
  logic     axi_aw_valid;
  axi_aw_t  axi_aw;
  logic     axi_w_valid;
  axi_w_t   axi_w;
  logic     axi_b_ready;
  axi_b_t   axi_b;
  logic     axi_ar_valid;
  axi_ar_t  axi_ar;
  logic     axi_r_ready;
  axi_r_t   axi_r;

  always_comb begin
    axi_b = '0;
    axi_b.id = axi_b_id_i;
    axi_b.resp = axi_b_resp_i;
    axi_r = '0;
    axi_r.id = axi_r_id_i;
    axi_r.resp = axi_r_resp_i;
    axi_r.last = 1'b1;
  end

  alp_mem_port #(
      .Cfg       (FvCfg),
      .CheckDepth(CheckDepth),
      .AmoSlots  (AmoSlots)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .walk_req_valid_i(walk_valid_i),
      .walk_req_i      (walk_req),
      .walk_req_ready_o(walk_req_ready),
      .walk_rsp_valid_o(walk_rsp_valid),
      .walk_rsp_o      (walk_rsp),
      .tag_req_valid_i (tag_valid_i),
      .tag_req_i       (tag_req),
      .tag_req_ready_o (tag_req_ready),
      .tag_rsp_valid_o (tag_rsp_valid),
      .tag_rsp_o       (tag_rsp),
      .chk_req_valid_o (chk_req_valid),
      .chk_req_o       (chk_req),
      .chk_req_ready_i (chk_req_ready_i),
      .chk_rsp_valid_i (chk_rsp_valid_i),
      .chk_rsp_i       (chk_rsp_i),
      .axi_aw_valid_o  (axi_aw_valid),
      .axi_aw_o        (axi_aw),
      .axi_aw_ready_i  (axi_aw_ready_i),
      .axi_w_valid_o   (axi_w_valid),
      .axi_w_o         (axi_w),
      .axi_w_ready_i   (axi_w_ready_i),
      .axi_b_valid_i   (axi_b_valid_i),
      .axi_b_i         (axi_b),
      .axi_b_ready_o   (axi_b_ready),
      .axi_ar_valid_o  (axi_ar_valid),
      .axi_ar_o        (axi_ar),
      .axi_ar_ready_i  (axi_ar_ready_i),
      .axi_r_valid_i   (axi_r_valid_i),
      .axi_r_i         (axi_r),
      .axi_r_ready_o   (axi_r_ready)
  );

  alp_mem_port_props #(
      .Cfg          (FvCfg),
      .SourceWidth     (SourceWidth),
      .ResponseBound   (ResponseBound),
      .CheckWalkRefusal(CheckWalkRefusal),
      .WalkRefusal     (WalkRefusal)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .walk_req_valid_i(walk_valid_i),
      .walk_req_i      (walk_req),
      .walk_req_ready_i(walk_req_ready),
      .walk_rsp_valid_i(walk_rsp_valid),
      .walk_rsp_i      (walk_rsp),
      .tag_req_valid_i (tag_valid_i),
      .tag_req_i       (tag_req),
      .tag_req_ready_i (tag_req_ready),
      .tag_rsp_valid_i (tag_rsp_valid),
      .tag_rsp_i       (tag_rsp),
      .axi_aw_valid_i  (axi_aw_valid),
      .axi_aw_i        (axi_aw),
      .axi_aw_ready_i  (axi_aw_ready_i),
      .axi_b_valid_i   (axi_b_valid_i),
      .axi_b_i         (axi_b),
      .axi_b_ready_i   (axi_b_ready),
      .axi_ar_valid_i  (axi_ar_valid),
      .axi_ar_i        (axi_ar),
      .axi_ar_ready_i  (axi_ar_ready_i),
      .axi_r_valid_i   (axi_r_valid_i),
      .axi_r_i         (axi_r),
      .axi_r_ready_i   (axi_r_ready)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Requesters hold a stalled request and never reuse a source before its answer
  logic               walk_held_q;
  logic               tag_held_q;
  mem_req_t           walk_held_req_q;
  mem_req_t           tag_held_req_q;
  logic [Sources-1:0] walk_busy_q;
  logic [Sources-1:0] tag_busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_held_q <= 1'b0;
      tag_held_q  <= 1'b0;
      walk_busy_q <= '0;
      tag_busy_q  <= '0;
    end else begin
      walk_held_q <= walk_valid_i && !walk_req_ready;
      tag_held_q  <= tag_valid_i && !tag_req_ready;
      for (int unsigned source = 0; source < Sources; source++) begin
        if (walk_rsp_valid && walk_rsp.src == mem_src_id_t'(source)) walk_busy_q[source] <= 1'b0;
        if (tag_rsp_valid && tag_rsp.src == mem_src_id_t'(source)) tag_busy_q[source] <= 1'b0;
      end
      if (walk_valid_i && walk_req_ready) walk_busy_q[walk_src_i] <= 1'b1;
      if (tag_valid_i && tag_req_ready) tag_busy_q[tag_src_i] <= 1'b1;
    end
    walk_held_req_q <= walk_req;
    tag_held_req_q  <= tag_req;
  end

  assume_walk_held :
  assume property (@(posedge clk_i) !walk_held_q || (walk_valid_i && walk_req == walk_held_req_q));
  assume_tag_held :
  assume property (@(posedge clk_i) !tag_held_q || (tag_valid_i && tag_req == tag_held_req_q));
  assume_walk_source_free :
  assume property (@(posedge clk_i) !walk_valid_i || walk_held_q || !walk_busy_q[walk_src_i]);
  assume_tag_source_free :
  assume property (@(posedge clk_i) !tag_valid_i || tag_held_q || !tag_busy_q[tag_src_i]);
  assume_walk_kind :
  assume property (@(posedge clk_i) walk_kind_i != MEM_TAG_READ && walk_kind_i != 2'd3);

  // Check port: ready within the stall limit, answers in order a cycle or more later
  logic [     StallWidth-1:0] chk_stall_q;
  logic [CheckCountWidth-1:0] chk_owed_q;
  logic [ CheckWaitWidth-1:0] chk_wait_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chk_stall_q <= '0;
      chk_owed_q  <= '0;
      chk_wait_q  <= '0;
    end else begin
      chk_stall_q <= (chk_req_valid && !chk_req_ready_i) ? chk_stall_q + 1'b1 : '0;
      chk_owed_q <= chk_owed_q + (CheckCountWidth)'(chk_req_valid && chk_req_ready_i) -
          (CheckCountWidth)'(chk_rsp_valid_i);
      chk_wait_q <= (chk_owed_q != '0 && !chk_rsp_valid_i) ? chk_wait_q + 1'b1 : '0;
    end
  end

  assume_chk_ready :
  assume property (@(posedge clk_i) chk_stall_q < ReadyStall || chk_req_ready_i);
  assume_chk_rsp_owed :
  assume property (@(posedge clk_i) !chk_rsp_valid_i || chk_owed_q != '0);
  assume_chk_rsp_latency :
  assume property (@(posedge clk_i) chk_wait_q < CheckLatency || chk_rsp_valid_i);

  // AXI subordinate: ready within the stall limit, R and B only for outstanding IDs
  logic [StallWidth-1:0] ar_stall_q;
  logic [StallWidth-1:0] aw_stall_q;
  logic [StallWidth-1:0] w_stall_q;
  logic [    AxiIds-1:0] r_owed_q;
  logic [    AxiIds-1:0] b_owed_q;
  seq_t                  aw_seq_q          [AxiIds];
  seq_t                  aw_count_q;
  seq_t                  w_count_q;
  logic [MemWaitWidth-1:0] age_q           [AxiIds];
  logic                  r_held_q;
  logic                  b_held_q;
  axi_r_t                r_held_beat_q;
  axi_b_t                b_held_beat_q;
  logic                  r_late;
  logic                  b_late;
  logic [    AxiIds-1:0] b_allowed;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_stall_q <= '0;
      aw_stall_q <= '0;
      w_stall_q  <= '0;
      r_owed_q   <= '0;
      b_owed_q   <= '0;
      aw_count_q <= '0;
      w_count_q  <= '0;
      r_held_q   <= 1'b0;
      b_held_q   <= 1'b0;
      for (int unsigned id = 0; id < AxiIds; id++) begin
        aw_seq_q[id] <= '0;
        age_q[id] <= '0;
      end
    end else begin
      ar_stall_q <= (axi_ar_valid && !axi_ar_ready_i) ? ar_stall_q + 1'b1 : '0;
      aw_stall_q <= (axi_aw_valid && !axi_aw_ready_i) ? aw_stall_q + 1'b1 : '0;
      w_stall_q  <= (axi_w_valid && !axi_w_ready_i) ? w_stall_q + 1'b1 : '0;
      r_held_q   <= axi_r_valid_i && !axi_r_ready;
      b_held_q   <= axi_b_valid_i && !axi_b_ready;
      if (axi_aw_valid && axi_aw_ready_i) aw_count_q <= aw_count_q + 1'b1;
      if (axi_w_valid && axi_w_ready_i) w_count_q <= w_count_q + 1'b1;
      for (int unsigned id = 0; id < AxiIds; id++) begin
        if ((r_owed_q[id] || b_owed_q[id]) && age_q[id] != MemLatency) age_q[id] <= age_q[id] + 1'b1;
        if (axi_r_valid_i && axi_r_ready && axi_r.id == axi_id_t'(id)) r_owed_q[id] <= 1'b0;
        if (axi_b_valid_i && axi_b_ready && axi_b.id == axi_id_t'(id)) b_owed_q[id] <= 1'b0;
        if (axi_ar_valid && axi_ar_ready_i && axi_ar.id == axi_id_t'(id)) begin
          r_owed_q[id] <= 1'b1;
          age_q[id] <= '0;
        end
        if (axi_aw_valid && axi_aw_ready_i && axi_aw.id == axi_id_t'(id)) begin
          r_owed_q[id] <= 1'b1;
          b_owed_q[id] <= 1'b1;
          aw_seq_q[id] <= aw_count_q;
          age_q[id] <= '0;
        end
      end
    end
    r_held_beat_q <= axi_r;
    b_held_beat_q <= axi_b;
  end

  // A B waits for the W of its own AW, the W being in AW order
  always_comb begin
    r_late = 1'b0;
    b_late = 1'b0;
    for (int unsigned id = 0; id < AxiIds; id++) begin
      b_allowed[id] = b_owed_q[id] && (w_count_q - aw_seq_q[id]) != '0 &&
          (w_count_q - aw_seq_q[id]) <= seq_t'(AmoSlots + 1);
      if (r_owed_q[id] && age_q[id] >= MemLatency) r_late = 1'b1;
      if (b_allowed[id] && age_q[id] >= MemLatency) b_late = 1'b1;
    end
  end

  assume_ar_ready :
  assume property (@(posedge clk_i) ar_stall_q < ReadyStall || axi_ar_ready_i);
  assume_aw_ready :
  assume property (@(posedge clk_i) aw_stall_q < ReadyStall || axi_aw_ready_i);
  assume_w_ready :
  assume property (@(posedge clk_i) w_stall_q < ReadyStall || axi_w_ready_i);
  assume_r_owed :
  assume property (@(posedge clk_i)
      !axi_r_valid_i || (int'(axi_r_id_i) < AxiIds && r_owed_q[axi_r_id_i]));
  assume_b_owed :
  assume property (@(posedge clk_i)
      !axi_b_valid_i || (int'(axi_b_id_i) < AxiIds && b_allowed[axi_b_id_i]));
  assume_r_held :
  assume property (@(posedge clk_i) !r_held_q || (axi_r_valid_i && axi_r == r_held_beat_q));
  assume_b_held :
  assume property (@(posedge clk_i) !b_held_q || (axi_b_valid_i && axi_b == b_held_beat_q));
  assume_r_latency :
  assume property (@(posedge clk_i) !r_late || axi_r_valid_i);
  assume_b_latency :
  assume property (@(posedge clk_i) !b_late || axi_b_valid_i);

  // Helper invariants for induction
  localparam int unsigned PtrWidth = $clog2(CheckDepth) + 1;
  localparam int unsigned HolderWidth = $clog2(CheckDepth + AxiIds + 3);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [HolderWidth-1:0] holders_t;

  // Count the places that hold a request of each requester and source
  holders_t holders       [2] [Sources];
  holders_t holders_all   [2];
  holders_t pending_count [2];
  logic     requests_held;

  always_comb begin
    requests_held = 1'b1;
    for (int unsigned requester = 0; requester < 2; requester++) begin
      logic [Sources-1:0] pending;
      pending = (requester == 0) ? u_props.gen_requester[0].pending_q :
          u_props.gen_requester[1].pending_q;
      holders_all[requester] = '0;
      pending_count[requester] = '0;
      for (int unsigned source = 0; source < Sources; source++) holders[requester][source] = '0;

      for (int unsigned offset = 0; offset < CheckDepth; offset++) begin
        ptr_t position;
        position = dut.head_q + ptr_t'(offset);
        if (ptr_t'(offset) < ptr_t'(dut.tail_q - dut.head_q) &&
            dut.queue_tag_q[position[PtrWidth-2:0]] == (requester == 1)) begin
          holders_all[requester] = holders_all[requester] + 1'b1;
          for (int unsigned source = 0; source < Sources; source++) begin
            if (dut.queue_req_q[position[PtrWidth-2:0]].src == mem_src_id_t'(source)) begin
              holders[requester][source] = holders[requester][source] + 1'b1;
            end
          end
        end
      end

      for (int unsigned id = 0; id < AxiIds; id++) begin
        if (dut.id_busy[id] && dut.id_tag_q[id] == (requester == 1)) begin
          holders_all[requester] = holders_all[requester] + 1'b1;
          for (int unsigned source = 0; source < Sources; source++) begin
            if (dut.id_src_q[id] == mem_src_id_t'(source)) begin
              holders[requester][source] = holders[requester][source] + 1'b1;
            end
          end
        end
      end

      if (dut.hold_valid_q[requester]) begin
        holders_all[requester] = holders_all[requester] + 1'b1;
        for (int unsigned source = 0; source < Sources; source++) begin
          if (dut.hold_q[requester].src == mem_src_id_t'(source)) begin
            holders[requester][source] = holders[requester][source] + 1'b1;
          end
        end
      end

      if (dut.out_valid_q[requester]) begin
        holders_all[requester] = holders_all[requester] + 1'b1;
        for (int unsigned source = 0; source < Sources; source++) begin
          if (dut.out_q[requester].src == mem_src_id_t'(source)) begin
            holders[requester][source] = holders[requester][source] + 1'b1;
          end
        end
      end

      for (int unsigned source = 0; source < Sources; source++) begin
        pending_count[requester] = pending_count[requester] + holders_t'(pending[source]);
        if (holders[requester][source] != holders_t'(pending[source])) requests_held = 1'b0;
      end
      if (holders_all[requester] != pending_count[requester]) requests_held = 1'b0;
    end

    if (int'(u_props.gen_requester[0].outstanding_q) != int'(pending_count[0]) ||
        int'(u_props.gen_requester[1].outstanding_q) != int'(pending_count[1]) ||
        walk_busy_q != u_props.gen_requester[0].pending_q ||
        tag_busy_q != u_props.gen_requester[1].pending_q) begin
      requests_held = 1'b0;
    end
  end

  // Tie the ID table, the AXI registers and the subordinate's debts together
  logic ids_consistent;

  always_comb begin
    ids_consistent = (!dut.ar_valid_q || (int'(dut.ar_q.id) < AxiIds &&
        dut.id_busy[dut.ar_q.id] && !dut.id_amo_q[dut.ar_q.id])) &&
        (!dut.aw_valid_q || (int'(dut.aw_q.id) < AxiIds &&
        dut.id_busy[dut.aw_q.id] && dut.id_amo_q[dut.aw_q.id])) &&
        !(dut.ar_valid_q && dut.aw_valid_q && dut.ar_q.id == dut.aw_q.id) &&
        (!dut.w_valid_q || (int'(dut.aw_q.id) < AxiIds && dut.id_busy[dut.aw_q.id] &&
        dut.id_amo_q[dut.aw_q.id] && !dut.id_b_done_q[dut.aw_q.id])) &&
        !(dut.hold_valid_q[0] && !dut.out_valid_q[0]) &&
        !(dut.hold_valid_q[1] && !dut.out_valid_q[1]);
    for (int unsigned id = 0; id < AxiIds; id++) begin
      logic address_sent;
      logic busy_read;
      logic busy_amo;
      seq_t writes_since;
      address_sent = !(dut.ar_valid_q && int'(dut.ar_q.id) == id) &&
          !(dut.aw_valid_q && int'(dut.aw_q.id) == id);
      busy_read = dut.id_busy[id] && !dut.id_amo_q[id];
      busy_amo = dut.id_busy[id] && dut.id_amo_q[id];
      writes_since = seq_t'(w_count_q - aw_seq_q[id]);
      if (r_owed_q[id] != (dut.id_busy[id] && !dut.id_r_done_q[id] && address_sent) ||
          b_owed_q[id] != (busy_amo && !dut.id_b_done_q[id] && address_sent)) begin
        ids_consistent = 1'b0;
      end
      if (!address_sent && (dut.id_r_done_q[id] || dut.id_b_done_q[id])) ids_consistent = 1'b0;
      if (b_owed_q[id] && dut.w_valid_q && int'(dut.aw_q.id) == id && writes_since != '0) begin
        ids_consistent = 1'b0;
      end
      if (busy_read && (dut.id_r_done_q[id] || dut.id_b_done_q[id])) ids_consistent = 1'b0;
      if (busy_amo && dut.id_r_done_q[id] && dut.id_b_done_q[id]) ids_consistent = 1'b0;
      if (busy_amo &&
          (int'(dut.id_slot_q[id]) >= AmoSlots || !dut.amo_busy[dut.id_slot_q[id]])) begin
        ids_consistent = 1'b0;
      end
    end
    for (int unsigned slot = 0; slot < AmoSlots; slot++) begin
      int unsigned owners;
      owners = 0;
      for (int unsigned id = 0; id < AxiIds; id++) begin
        if (dut.id_busy[id] && dut.id_amo_q[id] && int'(dut.id_slot_q[id]) == slot) begin
          owners++;
        end
      end
      if (owners != 32'(dut.amo_busy[slot])) ids_consistent = 1'b0;
    end
  end

  // Tie the check port and the write channels to the queue and registers
  seq_t w_lead;
  logic ports_consistent;

  always_comb begin
    w_lead = '0;
    if (dut.aw_valid_q && !dut.w_valid_q) w_lead = seq_t'(1);
    if (dut.w_valid_q && !dut.aw_valid_q) w_lead = '1;
    ports_consistent = ptr_t'(dut.tail_q - dut.head_q) <= ptr_t'(CheckDepth) &&
        ptr_t'(dut.check_q - dut.head_q) <= ptr_t'(dut.tail_q - dut.head_q) &&
        ptr_t'(dut.send_q - dut.check_q) <= ptr_t'(dut.tail_q - dut.check_q) &&
        int'(chk_owed_q) == int'(ptr_t'(dut.send_q - dut.check_q)) &&
        seq_t'(w_count_q - aw_count_q) == w_lead &&
        (!walk_held_q || !walk_busy_q[walk_held_req_q.src[SourceWidth-1:0]]) &&
        (!tag_held_q || !tag_busy_q[tag_held_req_q.src[SourceWidth-1:0]]);
  end

  // A B owed for an atomic whose W has gone is allowed, so its latency rule applies
  logic b_owed_allowed;

  always_comb begin
    b_owed_allowed = 1'b1;
    for (int unsigned id = 0; id < AxiIds; id++) begin
      if (b_owed_q[id] && !(dut.w_valid_q && int'(dut.aw_q.id) == id) && !b_allowed[id]) begin
        b_owed_allowed = 1'b0;
      end
    end
  end

  // Queued and issued requests keep the kinds their requesters send
  logic kinds_kept;

  always_comb begin
    kinds_kept = 1'b1;
    for (int unsigned offset = 0; offset < CheckDepth; offset++) begin
      ptr_t position;
      mem_kind_e kind;
      position = dut.head_q + ptr_t'(offset);
      kind = dut.queue_req_q[position[PtrWidth-2:0]].kind;
      if (ptr_t'(offset) < ptr_t'(dut.tail_q - dut.head_q) &&
          (dut.queue_tag_q[position[PtrWidth-2:0]] ? kind != MEM_TAG_READ :
          (kind == MEM_TAG_READ || kind == 2'd3))) begin
        kinds_kept = 1'b0;
      end
    end
    for (int unsigned id = 0; id < AxiIds; id++) begin
      if (dut.id_busy[id] && dut.id_tag_q[id] && dut.id_amo_q[id]) kinds_kept = 1'b0;
    end
  end

  if (CheckWalkRefusal) begin : gen_refusal_helpers
    helper_b_allowed :
    assert property (@(posedge clk_i) !rst_ni || b_owed_allowed);
    helper_kinds :
    assert property (@(posedge clk_i) !rst_ni || kinds_kept);
  end

  helper_requests_held :
  assert property (@(posedge clk_i) !rst_ni || requests_held);
  helper_ids :
  assert property (@(posedge clk_i) !rst_ni || ids_consistent);
  helper_ports :
  assert property (@(posedge clk_i) !rst_ni || ports_consistent);

endmodule
