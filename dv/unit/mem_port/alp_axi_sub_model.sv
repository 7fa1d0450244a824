// AXI5 subordinate model
module alp_axi_sub_model
  import alp_pkg::*;
  import alp_mem_tb_pkg::*;
#(
    parameter type axi_aw_t = alp_pkg::axi_aw_t,
    parameter type axi_w_t  = alp_pkg::axi_w_t,
    parameter type axi_b_t  = alp_pkg::axi_b_t,
    parameter type axi_ar_t = alp_pkg::axi_ar_t,
    parameter type axi_r_t  = alp_pkg::axi_r_t
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    aw_valid_i,
    input  axi_aw_t aw_i,
    output logic    aw_ready_o,
    input  logic    w_valid_i,
    input  axi_w_t  w_i,
    output logic    w_ready_o,
    output logic    b_valid_o,
    output axi_b_t  b_o,
    input  logic    b_ready_i,
    input  logic    ar_valid_i,
    input  axi_ar_t ar_i,
    output logic    ar_ready_o,
    output logic    r_valid_o,
    output axi_r_t  r_o,
    input  logic    r_ready_i
);

  alp_word_store store;
  alp_mem_rules rules;
  alp_axi_knobs knobs;

  // Statistics
  int unsigned reads;
  int unsigned atomics;
  int unsigned swaps;
  int unsigned errors;
  int unsigned outstanding;
  int unsigned max_outstanding;
  int unsigned same_cycle_rb;
  int unsigned read_traffic[paddr_t];
  int unsigned atomic_traffic[paddr_t];

  alp_axi_txn open_txns[$];
  axi_aw_t aw_wait[$];
  axi_w_t w_wait[$];
  alp_axi_txn r_txn;
  alp_axi_txn b_txn;
  longint unsigned cycle;
  longint unsigned aw_count;
  longint unsigned w_count;

  // Reject an ID that an open transaction still holds
  function automatic void check_id_free(axi_id_t id, string channel);
    foreach (open_txns[i]) begin
      if (open_txns[i].id == id) $error("axi model: %s id %0d already outstanding", channel, id);
    end
  endfunction

  function automatic void accept_read(axi_ar_t ar);
    alp_axi_txn txn = new();
    if (ar.len != 0 || ar.size != AxiSizeWord || ar.burst != AxiBurstIncr || ar.addr[2:0] != 0)
      $error(
          "axi model: read id %0d addr %h len %0d size %0d burst %0d is not one 8-byte beat",
          ar.id,
          ar.addr,
          ar.len,
          ar.size,
          ar.burst
      );
    check_id_free(ar.id, "AR");
    txn.id = ar.id;
    txn.addr = ar.addr;
    txn.atomic = 1'b0;
    txn.due = cycle + urange(knobs.latency_min, knobs.latency_max);
    open_txns.push_back(txn);
    reads++;
    if (read_traffic.exists(ar.addr)) read_traffic[ar.addr]++;
    else read_traffic[ar.addr] = 1;
  endfunction

  function automatic void accept_atomic(axi_aw_t aw, axi_w_t w);
    alp_axi_txn txn = new();
    if (aw.atop != AxiAtopCompare) $error("axi model: write id %0d is not an AtomicCompare", aw.id);
    if (aw.len != 0 || aw.size != AxiSizeCompare || aw.addr[2:0] != 0)
      $error(
          "axi model: AtomicCompare id %0d addr %h len %0d size %0d",
          aw.id,
          aw.addr,
          aw.len,
          aw.size
      );
    if (aw.burst != (aw.addr[3] ? AxiBurstWrap : AxiBurstIncr))
      $error("axi model: AtomicCompare addr %h with burst %0d", aw.addr, aw.burst);
    if (w.strb != '1 || !w.last)
      $error("axi model: AtomicCompare id %0d with strobes %h last %0d", aw.id, w.strb, w.last);
    check_id_free(aw.id, "AW");
    txn.id = aw.id;
    txn.addr = aw.addr;
    txn.atomic = 1'b1;
    txn.compare = aw.addr[3] ? w.data[127:64] : w.data[63:0];
    txn.swap = aw.addr[3] ? w.data[63:0] : w.data[127:64];
    txn.due = cycle + urange(knobs.latency_min, knobs.latency_max);
    txn.b_due = txn.due + urange(knobs.b_delay_min, knobs.b_delay_max);
    open_txns.push_back(txn);
    atomics++;
    if (atomic_traffic.exists(aw.addr)) atomic_traffic[aw.addr]++;
    else atomic_traffic[aw.addr] = 1;
  endfunction

  // Perform the access when its first response is chosen
  function automatic void execute(alp_axi_txn txn);
    paddr_t line = {txn.addr[PaWidth-1:4], 4'b0000};
    word_t  old_value;
    txn.executed = 1'b1;
    if (!txn.atomic) begin
      txn.r_resp = rules.read_resp(txn.addr);
      txn.r_data = {store.read64(line + 8), store.read64(line)};
      if (txn.r_resp != AxiRespOkay) begin
        txn.r_data = {$urandom, $urandom, $urandom, $urandom};
        errors++;
      end
      return;
    end
    rules.atomic_resp(txn.addr, txn.r_resp, txn.b_resp);
    txn.r_data = {$urandom, $urandom, $urandom, $urandom};
    if (txn.r_resp == AxiRespOkay && txn.b_resp == AxiRespOkay) begin
      store.before_atomic(txn.addr);
      old_value = store.read64(txn.addr);
      if (old_value == txn.compare) begin
        store.write64(txn.addr, txn.swap);
        swaps++;
      end
      if (txn.addr[3]) txn.r_data[127:64] = old_value;
      else txn.r_data[63:0] = old_value;
    end else begin
      errors++;
    end
  endfunction

  // Choose a due response, the oldest of each ID first
  function automatic alp_axi_txn pick(bit read_channel);
    alp_axi_txn candidates[$];
    bit older_same_id;
    if (knobs.hold_responses || !chance(knobs.rsp_percent)) return null;
    foreach (open_txns[i]) begin
      alp_axi_txn txn = open_txns[i];
      if (txn.due > cycle || (!read_channel && txn.b_due > cycle)) continue;
      if (read_channel && (txn.r_busy || txn.r_done)) continue;
      if (!read_channel && (!txn.atomic || txn.b_busy || txn.b_done)) continue;
      older_same_id = 1'b0;
      for (int j = 0; j < i; j++) begin
        if (open_txns[j].id == txn.id) older_same_id = 1'b1;
      end
      if (!older_same_id) candidates.push_back(txn);
    end
    if (candidates.size() == 0) return null;
    pick = candidates[$urandom%candidates.size()];
    if (!pick.executed) execute(pick);
  endfunction

  function automatic void retire(alp_axi_txn txn);
    if (!txn.r_done || (txn.atomic && !txn.b_done)) return;
    foreach (open_txns[i]) begin
      if (open_txns[i] == txn) begin
        open_txns.delete(i);
        return;
      end
    end
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_txns.delete();
      aw_wait.delete();
      w_wait.delete();
      r_txn = null;
      b_txn = null;
      aw_count = 0;
      w_count = 0;
      outstanding = 0;
      ar_ready_o <= 1'b0;
      aw_ready_o <= 1'b0;
      w_ready_o <= 1'b0;
      r_valid_o <= 1'b0;
      b_valid_o <= 1'b0;
      r_o <= '0;
      b_o <= '0;
    end else begin
      cycle++;

      // Finish the handshakes of this cycle
      if (r_valid_o && b_valid_o && r_ready_i && b_ready_i && r_o.id == b_o.id) same_cycle_rb++;
      if (r_valid_o && r_ready_i) begin
        r_txn.r_done = 1'b1;
        retire(r_txn);
        r_txn = null;
      end
      if (b_valid_o && b_ready_i) begin
        b_txn.b_done = 1'b1;
        retire(b_txn);
        b_txn = null;
      end
      if (ar_valid_i && ar_ready_o) accept_read(ar_i);
      if (aw_valid_i && aw_ready_o) begin
        foreach (aw_wait[i]) begin
          if (aw_wait[i].id == aw_i.id) $error("axi model: AW id %0d already outstanding", aw_i.id);
        end
        aw_wait.push_back(aw_i);
        aw_count++;
      end
      if (w_valid_i && w_ready_o) begin
        if (aw_count <= w_count && !aw_valid_i) $error("axi model: W before its AW");
        w_wait.push_back(w_i);
        w_count++;
      end
      while (aw_wait.size() > 0 && w_wait.size() > 0) begin
        accept_atomic(aw_wait.pop_front(), w_wait.pop_front());
      end
      outstanding = open_txns.size() + aw_wait.size();
      if (outstanding > max_outstanding) max_outstanding = outstanding;

      // Present the next responses
      if (r_txn == null) begin
        r_txn = pick(1'b1);
        if (r_txn != null) begin
          r_txn.r_busy = 1'b1;
          r_o.id   <= r_txn.id;
          r_o.data <= r_txn.r_data;
          r_o.resp <= r_txn.r_resp;
          r_o.last <= 1'b1;
        end
      end
      if (b_txn == null) begin
        b_txn = pick(1'b0);
        if (b_txn != null) begin
          b_txn.b_busy = 1'b1;
          b_o.id   <= b_txn.id;
          b_o.resp <= b_txn.b_resp;
        end
      end
      r_valid_o  <= r_txn != null;
      b_valid_o  <= b_txn != null;
      ar_ready_o <= chance(knobs.ar_ready_percent);
      aw_ready_o <= chance(knobs.aw_ready_percent);
      w_ready_o  <= chance(knobs.w_ready_percent);
    end
  end

  // Responses hold until taken
  alp_axi_sub_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_o
  ));
  alp_axi_sub_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_o
  ));

endmodule
