// AXI5 memory port
module alp_mem_port
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type mem_rsp_t = alp_pkg::mem_rsp_t,
    parameter type chk_req_t = alp_pkg::chk_req_t,
    parameter type chk_rsp_t = alp_pkg::chk_rsp_t,
    parameter type axi_aw_t = alp_pkg::axi_aw_t,
    parameter type axi_w_t = alp_pkg::axi_w_t,
    parameter type axi_b_t = alp_pkg::axi_b_t,
    parameter type axi_ar_t = alp_pkg::axi_ar_t,
    parameter type axi_r_t = alp_pkg::axi_r_t,
    parameter int unsigned CheckDepth = 8,
    parameter int unsigned AmoSlots = 4
) (
    input logic clk_i,
    // The assertions' disable condition counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Walk scheduler
    input  logic     walk_req_valid_i,
    input  mem_req_t walk_req_i,
    output logic     walk_req_ready_o,
    output logic     walk_rsp_valid_o,
    output mem_rsp_t walk_rsp_o,

    // Tag-attribute engine
    input  logic     tag_req_valid_i,
    input  mem_req_t tag_req_i,
    output logic     tag_req_ready_o,
    output logic     tag_rsp_valid_o,
    output mem_rsp_t tag_rsp_o,

    // PMP and PMA check port
    output logic     chk_req_valid_o,
    output chk_req_t chk_req_o,
    input  logic     chk_req_ready_i,
    input  logic     chk_rsp_valid_i,
    input  chk_rsp_t chk_rsp_i,

    // AXI5 manager
    output logic    axi_aw_valid_o,
    output axi_aw_t axi_aw_o,
    input  logic    axi_aw_ready_i,
    output logic    axi_w_valid_o,
    output axi_w_t  axi_w_o,
    input  logic    axi_w_ready_i,
    input  logic    axi_b_valid_i,
    input  axi_b_t  axi_b_i,
    output logic    axi_b_ready_o,
    output logic    axi_ar_valid_o,
    output axi_ar_t axi_ar_o,
    input  logic    axi_ar_ready_i,
    input  logic    axi_r_valid_i,
    input  axi_r_t  axi_r_i,
    output logic    axi_r_ready_o
);

  // Requesters
  localparam int unsigned Requesters = 2;
  localparam int unsigned RequesterWalk = 0;
  localparam int unsigned RequesterTag = 1;

  // Queue of requests in the check
  localparam int unsigned SlotWidth = $clog2(CheckDepth);
  localparam int unsigned PtrWidth = SlotWidth + 1;
  localparam int unsigned IdIndexWidth = (Cfg.AxiIds > 1) ? $clog2(Cfg.AxiIds) : 1;
  localparam int unsigned AmoIndexWidth = (AmoSlots > 1) ? $clog2(AmoSlots) : 1;
  localparam int unsigned WordOffsetWidth = 3;
  localparam int unsigned HalfSelect = 3;

  // AXI attributes of every walk and tag access
  localparam logic [2:0] AxiSizeWord = 3'd3;
  localparam logic [2:0] AxiSizeCompare = 3'd4;
  localparam logic [1:0] AxiBurstWrap = 2'b10;
  localparam logic [3:0] AxiCacheModifiable = 4'b0010;
  localparam logic [2:0] AxiProtPrivileged = 3'b001;

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [IdIndexWidth-1:0] id_index_t;
  typedef logic [AmoIndexWidth-1:0] amo_index_t;
  typedef logic [XlenWidth-1:0] word_t;

  logic active_q;

  // Arbitration between the requesters
  logic prefer_tag_q;
  logic queue_space;
  logic grant_walk;
  logic grant_tag;
  logic accept;
  mem_req_t accept_req;

  // Check queue
  ptr_t tail_q;
  ptr_t send_q;
  ptr_t check_q;
  ptr_t head_q;
  mem_req_t queue_req_q[CheckDepth];
  logic queue_tag_q[CheckDepth];
  logic queue_pass_q[CheckDepth];
  logic [SlotWidth-1:0] tail_slot;
  logic [SlotWidth-1:0] send_slot;
  logic [SlotWidth-1:0] check_slot;
  logic [SlotWidth-1:0] head_slot;
  logic chk_send;
  logic chk_pass;

  // Issue of the queue head
  logic head_valid;
  mem_src_id_t head_src;
  paddr_t head_paddr;
  word_t head_compare;
  word_t head_swap;
  logic head_tag;
  logic head_pass;
  logic head_amo;
  logic ar_free;
  logic aw_free;
  logic w_free;
  logic issue_read;
  logic issue_amo;
  logic issue_deny;
  logic head_pop;
  logic deny_room;

  // ID and atomic slot pools
  logic id_avail;
  id_index_t id_index;
  logic id_release_valid[2];
  id_index_t id_release_index[2];
  logic [Cfg.AxiIds-1:0] id_busy;
  logic amo_avail;
  amo_index_t amo_index;
  logic amo_release_valid[2];
  amo_index_t amo_release_index[2];
  logic [AmoSlots-1:0] amo_busy;

  // Per-ID table
  logic id_tag_q[Cfg.AxiIds];
  mem_src_id_t id_src_q[Cfg.AxiIds];
  logic id_amo_q[Cfg.AxiIds];
  logic id_upper_q[Cfg.AxiIds];
  amo_index_t id_slot_q[Cfg.AxiIds];
  logic id_r_done_q[Cfg.AxiIds];
  logic id_b_done_q[Cfg.AxiIds];
  logic id_fault_q[Cfg.AxiIds];
  word_t amo_data_q[AmoSlots];

  // AXI output registers
  logic ar_valid_q;
  axi_ar_t ar_q;
  logic aw_valid_q;
  axi_aw_t aw_q;
  logic w_valid_q;
  axi_w_t w_q;

  // Completions on R and B
  logic r_take;
  id_index_t r_id;
  logic r_error;
  word_t r_word;
  logic r_same_b;
  logic r_complete;
  logic r_fault;
  logic b_take;
  id_index_t b_id;
  logic b_error;
  logic b_complete;
  logic b_fault;

  // Response delivery
  logic event_r[Requesters];
  logic event_b[Requesters];
  logic event_deny[Requesters];
  mem_rsp_t rsp_r;
  mem_rsp_t rsp_b;
  mem_rsp_t rsp_deny;
  logic hold_valid_q[Requesters];
  mem_rsp_t hold_q[Requesters];
  logic out_valid_q[Requesters];
  mem_rsp_t out_q[Requesters];

  // Keep R and B ready low in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) active_q <= 1'b0;
    else active_q <= 1'b1;
  end

  // Grant one requester, alternating under contention
  // The requester ports stay ready in reset, so a request is taken in the
  // first cycle after it. Both requesters are reset with this port.
  assign queue_space = (tail_q - head_q) != ptr_t'(CheckDepth);
  assign grant_tag = tag_req_valid_i && (!walk_req_valid_i || prefer_tag_q);
  assign grant_walk = walk_req_valid_i && !grant_tag;
  assign walk_req_ready_o = queue_space && !(tag_req_valid_i && prefer_tag_q);
  assign tag_req_ready_o = queue_space && !(walk_req_valid_i && !prefer_tag_q);
  assign accept = queue_space && (grant_walk || grant_tag);
  assign accept_req = grant_tag ? tag_req_i : walk_req_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) prefer_tag_q <= 1'b0;
    else if (accept) prefer_tag_q <= grant_walk;
  end

  // Queue slots
  assign tail_slot  = tail_q[SlotWidth-1:0];
  assign send_slot  = send_q[SlotWidth-1:0];
  assign check_slot = check_q[SlotWidth-1:0];
  assign head_slot  = head_q[SlotWidth-1:0];

  always_ff @(posedge clk_i) begin
    if (accept) begin
      queue_req_q[tail_slot] <= accept_req;
      queue_tag_q[tail_slot] <= grant_tag;
    end
  end

  // Send checks in order
  assign chk_req_valid_o = send_q != tail_q;
  assign chk_req_o.paddr = queue_req_q[send_slot].paddr;
  assign chk_req_o.core  = queue_req_q[send_slot].core;
  always_comb begin
    case (queue_req_q[send_slot].kind)
      MEM_PTE_READ: chk_req_o.kind = CHK_PTE_READ;
      MEM_PTE_AMO: chk_req_o.kind = CHK_PTE_UPDATE;
      MEM_TAG_READ: chk_req_o.kind = CHK_TAG_READ;
      default: chk_req_o.kind = CHK_PTE_READ;
    endcase
  end
  assign chk_send = chk_req_valid_o && chk_req_ready_i;

  // Record check results in order
  assign chk_pass = chk_rsp_i.allow &&
      (queue_req_q[check_slot].kind != MEM_PTE_AMO || chk_rsp_i.atomic_ok);

  always_ff @(posedge clk_i) begin
    if (chk_rsp_valid_i) queue_pass_q[check_slot] <= chk_pass;
  end

  // Issue the queue head
  assign head_valid = head_q != check_q;
  assign head_src = queue_req_q[head_slot].src;
  assign head_paddr = queue_req_q[head_slot].paddr;
  assign head_compare = queue_req_q[head_slot].compare;
  assign head_swap = queue_req_q[head_slot].swap;
  assign head_tag = queue_tag_q[head_slot];
  assign head_pass = queue_pass_q[head_slot];
  assign head_amo = queue_req_q[head_slot].kind == MEM_PTE_AMO;
  assign ar_free = !ar_valid_q || axi_ar_ready_i;
  assign aw_free = !aw_valid_q || axi_aw_ready_i;
  assign w_free = !w_valid_q || axi_w_ready_i;
  assign issue_read = head_valid && head_pass && !head_amo && id_avail && ar_free;
  assign issue_amo = head_valid && head_pass && head_amo && id_avail && amo_avail &&
      aw_free && w_free;
  assign issue_deny = head_valid && !head_pass && deny_room;
  assign head_pop = issue_read || issue_amo || issue_deny;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q  <= '0;
      send_q  <= '0;
      check_q <= '0;
      head_q  <= '0;
    end else begin
      if (accept) tail_q <= tail_q + ptr_t'(1);
      if (chk_send) send_q <= send_q + ptr_t'(1);
      if (chk_rsp_valid_i) check_q <= check_q + ptr_t'(1);
      if (head_pop) head_q <= head_q + ptr_t'(1);
    end
  end

  // Take IDs and atomic slots
  alp_mem_pool #(
      .Cfg     (Cfg),
      .Entries (Cfg.AxiIds),
      .Releases(2)
  ) u_id_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .avail_o        (id_avail),
      .index_o        (id_index),
      .take_i         (issue_read || issue_amo),
      .release_valid_i(id_release_valid),
      .release_index_i(id_release_index),
      .busy_o         (id_busy)
  );

  alp_mem_pool #(
      .Cfg     (Cfg),
      .Entries (AmoSlots),
      .Releases(2)
  ) u_amo_pool (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .avail_o        (amo_avail),
      .index_o        (amo_index),
      .take_i         (issue_amo),
      .release_valid_i(amo_release_valid),
      .release_index_i(amo_release_index),
      .busy_o         (amo_busy)
  );

  // Drive the read address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) ar_valid_q <= 1'b0;
    else if (issue_read) ar_valid_q <= 1'b1;
    else if (axi_ar_ready_i) ar_valid_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (issue_read) begin
      ar_q.id <= axi_id_t'(id_index);
      ar_q.addr <= {head_paddr[PaWidth-1:WordOffsetWidth], WordOffsetWidth'(0)};
      ar_q.len <= '0;
      ar_q.size <= AxiSizeWord;
      ar_q.burst <= AxiBurstIncr;
      ar_q.lock <= 1'b0;
      ar_q.cache <= AxiCacheModifiable;
      ar_q.prot <= AxiProtPrivileged;
      ar_q.qos <= '0;
    end
  end

  // Drive the AtomicCompare, address and data together
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      if (issue_amo) aw_valid_q <= 1'b1;
      else if (axi_aw_ready_i) aw_valid_q <= 1'b0;
      if (issue_amo) w_valid_q <= 1'b1;
      else if (axi_w_ready_i) w_valid_q <= 1'b0;
    end
  end

  // The compare value sits in the addressed half of the beat and the swap
  // value in the other. A compare in the upper half needs a WRAP burst.
  always_ff @(posedge clk_i) begin
    if (issue_amo) begin
      aw_q.id <= axi_id_t'(id_index);
      aw_q.addr <= {head_paddr[PaWidth-1:WordOffsetWidth], WordOffsetWidth'(0)};
      aw_q.len <= '0;
      aw_q.size <= AxiSizeCompare;
      aw_q.burst <= head_paddr[HalfSelect] ? AxiBurstWrap : AxiBurstIncr;
      aw_q.lock <= 1'b0;
      aw_q.cache <= AxiCacheModifiable;
      aw_q.prot <= AxiProtPrivileged;
      aw_q.qos <= '0;
      aw_q.atop <= AxiAtopCompare;
      w_q.data <= head_paddr[HalfSelect] ? {head_compare, head_swap} : {head_swap, head_compare};
      w_q.strb <= '1;
      w_q.last <= 1'b1;
    end
  end

  assign axi_ar_valid_o = ar_valid_q;
  assign axi_ar_o = ar_q;
  assign axi_aw_valid_o = aw_valid_q;
  assign axi_aw_o = aw_q;
  assign axi_w_valid_o = w_valid_q;
  assign axi_w_o = w_q;

  // Complete reads on R, atomics on the later of R and B
  assign r_take = axi_r_valid_i && axi_r_ready_o;
  assign r_id = id_index_t'(axi_r_i.id);
  assign r_error = axi_r_i.resp == AxiRespSlverr || axi_r_i.resp == AxiRespDecerr;
  assign r_word = id_upper_q[r_id] ? axi_r_i.data[2*XlenWidth-1:XlenWidth] :
      axi_r_i.data[XlenWidth-1:0];

  // A B of the same atomic in the same cycle never needs a response slot, so
  // it is always taken and the atomic completes on R.
  assign r_same_b = active_q && axi_r_valid_i && axi_b_valid_i &&
      id_index_t'(axi_b_i.id) == r_id && id_amo_q[r_id];
  assign r_complete = r_take && (!id_amo_q[r_id] || id_b_done_q[r_id] || r_same_b);
  assign r_fault = r_error || (id_amo_q[r_id] && (id_fault_q[r_id] || (r_same_b && b_error)));

  assign b_id = id_index_t'(axi_b_i.id);
  assign b_error = axi_b_i.resp == AxiRespSlverr || axi_b_i.resp == AxiRespDecerr;
  assign b_take = axi_b_valid_i && axi_b_ready_o;
  assign b_complete = b_take && id_r_done_q[b_id];
  assign b_fault = b_error || id_fault_q[b_id];

  assign axi_r_ready_o = active_q;

  // Hold B back only when its requester already takes two responses
  always_comb begin
    axi_b_ready_o = active_q;
    if (id_r_done_q[b_id] && hold_valid_q[id_tag_q[b_id]] && r_complete &&
        id_tag_q[r_id] == id_tag_q[b_id]) begin
      axi_b_ready_o = 1'b0;
    end
  end

  // Return IDs and slots
  assign id_release_valid[0]  = r_complete;
  assign id_release_index[0]  = r_id;
  assign id_release_valid[1]  = b_complete;
  assign id_release_index[1]  = b_id;
  assign amo_release_valid[0] = r_complete && id_amo_q[r_id];
  assign amo_release_index[0] = id_slot_q[r_id];
  assign amo_release_valid[1] = b_complete;
  assign amo_release_index[1] = id_slot_q[b_id];

  // Update the per-ID table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned id = 0; id < Cfg.AxiIds; id++) begin
        id_r_done_q[id] <= 1'b0;
        id_b_done_q[id] <= 1'b0;
        id_fault_q[id]  <= 1'b0;
      end
    end else begin
      if (r_take && !r_complete) begin
        id_r_done_q[r_id] <= 1'b1;
        id_fault_q[r_id]  <= id_fault_q[r_id] || r_error;
      end
      if (b_take && !b_complete && !r_same_b) begin
        id_b_done_q[b_id] <= 1'b1;
        id_fault_q[b_id]  <= id_fault_q[b_id] || b_error;
      end
      if (issue_read || issue_amo) begin
        id_r_done_q[id_index] <= 1'b0;
        id_b_done_q[id_index] <= 1'b0;
        id_fault_q[id_index]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_read || issue_amo) begin
      id_tag_q[id_index]   <= head_tag;
      id_src_q[id_index]   <= head_src;
      id_amo_q[id_index]   <= issue_amo;
      id_upper_q[id_index] <= head_paddr[HalfSelect];
      id_slot_q[id_index]  <= amo_index;
    end
    if (r_take && !r_complete) amo_data_q[id_slot_q[r_id]] <= r_word;
  end

  // Build the three kinds of response
  always_comb begin
    rsp_r = '0;
    rsp_r.src = id_src_q[r_id];
    rsp_r.data = r_word;
    rsp_r.fault = r_fault;
    rsp_b = '0;
    rsp_b.src = id_src_q[b_id];
    rsp_b.data = amo_data_q[id_slot_q[b_id]];
    rsp_b.fault = b_fault;
    rsp_deny = '0;
    rsp_deny.src = head_src;
    rsp_deny.fault = 1'b1;
  end

  // Deliver one response per requester and cycle, holding one more
  always_comb begin
    deny_room = 1'b0;
    for (int unsigned requester = 0; requester < Requesters; requester++) begin
      event_r[requester] = r_complete && id_tag_q[r_id] == (requester == RequesterTag);
      event_b[requester] = b_complete && id_tag_q[b_id] == (requester == RequesterTag);
      if (head_tag == (requester == RequesterTag)) begin
        deny_room = 32'(hold_valid_q[requester]) + 32'(event_r[requester]) +
            32'(event_b[requester]) < 2;
      end
      event_deny[requester] = issue_deny && head_tag == (requester == RequesterTag);
    end
  end

  for (genvar requester = 0; requester < Requesters; requester++) begin : gen_delivery
    logic     out_valid_d;
    mem_rsp_t out_d;
    logic     hold_valid_d;
    mem_rsp_t hold_d;

    // Oldest first: the held response, then R, B and a denial
    always_comb begin
      out_valid_d  = 1'b0;
      out_d        = hold_q[requester];
      hold_valid_d = 1'b0;
      hold_d       = hold_q[requester];
      if (hold_valid_q[requester]) begin
        out_valid_d = 1'b1;
      end
      if (event_r[requester]) begin
        if (out_valid_d) begin
          hold_valid_d = 1'b1;
          hold_d = rsp_r;
        end else begin
          out_valid_d = 1'b1;
          out_d = rsp_r;
        end
      end
      if (event_b[requester]) begin
        if (out_valid_d) begin
          hold_valid_d = 1'b1;
          hold_d = rsp_b;
        end else begin
          out_valid_d = 1'b1;
          out_d = rsp_b;
        end
      end
      if (event_deny[requester]) begin
        if (out_valid_d) begin
          hold_valid_d = 1'b1;
          hold_d = rsp_deny;
        end else begin
          out_valid_d = 1'b1;
          out_d = rsp_deny;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[requester]  <= 1'b0;
        hold_valid_q[requester] <= 1'b0;
      end else begin
        out_valid_q[requester]  <= out_valid_d;
        hold_valid_q[requester] <= hold_valid_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (out_valid_d) out_q[requester] <= out_d;
      if (hold_valid_d) hold_q[requester] <= hold_d;
    end
  end

  assign walk_rsp_valid_o = out_valid_q[RequesterWalk];
  assign walk_rsp_o = out_q[RequesterWalk];
  assign tag_rsp_valid_o = out_valid_q[RequesterTag];
  assign tag_rsp_o = out_q[RequesterTag];

`ifndef SYNTHESIS
  logic [PtrWidth:0] aw_ahead_q;

  // Count AW handshakes ahead of W handshakes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) aw_ahead_q <= '0;
    else
      aw_ahead_q <= aw_ahead_q + (PtrWidth + 1)'(axi_aw_valid_o && axi_aw_ready_i) -
          (PtrWidth + 1)'(axi_w_valid_o && axi_w_ready_i);
  end

  initial begin
    alp_mem_port_depth_pow2 : assert (CheckDepth >= 2 && (CheckDepth & (CheckDepth - 1)) == 0);
    alp_mem_port_ids_fit : assert (Cfg.AxiIds >= 1 && Cfg.AxiIds <= (1 << AxiIdWidth));
    alp_mem_port_slots_fit : assert (AmoSlots >= 1 && AmoSlots <= Cfg.AxiIds);
  end

  // Handshakes hold while stalled
  alp_mem_port_walk_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_valid_i && !walk_req_ready_o |=> walk_req_valid_i && $stable(
      walk_req_i
  ));
  alp_mem_port_tag_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_req_valid_i && !tag_req_ready_o |=> tag_req_valid_i && $stable(
      tag_req_i
  ));
  alp_mem_port_chk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chk_req_valid_o && !chk_req_ready_i |=> chk_req_valid_o && $stable(
      chk_req_o
  ));
  alp_mem_port_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(
      axi_ar_o
  ));
  alp_mem_port_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_aw_valid_o && !axi_aw_ready_i |=> axi_aw_valid_o && $stable(
      axi_aw_o
  ));
  alp_mem_port_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_w_valid_o && !axi_w_ready_i |=> axi_w_valid_o && $stable(
      axi_w_o
  ));

  // W never leads its AW
  alp_mem_port_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_w_valid_o && axi_w_ready_i |-> axi_aw_valid_o || aw_ahead_q != '0);

  // Check responses only for sent checks
  alp_mem_port_chk_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_rsp_valid_i |-> check_q != send_q);

  // Queue pointers stay ordered
  alp_mem_port_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tail_q - head_q) <= ptr_t'(CheckDepth) && (send_q - check_q) <= (tail_q - check_q) &&
      (check_q - head_q) <= (tail_q - head_q));

  // Every ID is taken once and answered once
  alp_mem_port_id_unique :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_read || issue_amo |-> !id_busy[id_index]);
  alp_mem_port_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_take |-> id_busy[r_id] && !id_r_done_q[r_id]);
  alp_mem_port_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_take |-> id_busy[b_id] && id_amo_q[b_id] && !id_b_done_q[b_id]);
  alp_mem_port_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take |-> axi_r_i.last);
  alp_mem_port_same_b_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_take && r_same_b |-> axi_b_ready_o);
  alp_mem_port_slot_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_take && id_amo_q[r_id] |-> amo_busy[id_slot_q[r_id]]);

  // At most two responses wait per requester
  for (genvar requester = 0; requester < Requesters; requester++) begin : gen_delivery_checks
    alp_mem_port_delivery_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(hold_valid_q[requester]) + 32'(event_r[requester]) + 32'(event_b[requester]) +
        32'(event_deny[requester]) <= 2);
  end

  alp_mem_port_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        walk_rsp_valid_o,
        tag_rsp_valid_o,
        chk_req_valid_o,
        axi_ar_valid_o,
        axi_aw_valid_o,
        axi_w_valid_o,
        axi_r_ready_o,
        axi_b_ready_o,
        walk_req_ready_o,
        tag_req_ready_o
      }
  ));
`endif

endmodule
