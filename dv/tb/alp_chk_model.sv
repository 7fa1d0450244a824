// PMP and PMA check-port model
module alp_chk_model
  import alp_pkg::*;
  import alp_tb_pkg::*;
#(
    parameter type chk_req_t = alp_pkg::chk_req_t,
    parameter type chk_rsp_t = alp_pkg::chk_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     req_valid_i,
    input  chk_req_t req_i,
    output logic     req_ready_o,
    output logic     rsp_valid_o,
    output chk_rsp_t rsp_o
);

  // Handles set by the testbench
  alp_chk_knobs knobs;

  // Accepted checks waiting for their answer
  chk_rsp_t answer_queue[$];
  longint due_queue[$];
  chk_record_t records[$];
  longint cycle;
  longint last_due;
  int check_count;
  int deny_count;

  initial begin
    if (knobs == null) knobs = new();
    check_count = 0;
    deny_count = 0;
  end

  // Answer one check
  function automatic chk_rsp_t answer(chk_req_t req);
    chk_rsp_t rsp;
    rsp = knobs.decide(paddr_t'(req.paddr), int'(req.core), int'(req.kind));
    if (knobs.deny_permille > 0 && $urandom_range(999, 0) < knobs.deny_permille) rsp.allow = 1'b0;
    return rsp;
  endfunction

  // Checks accepted and not yet answered
  function automatic int outstanding();
    return answer_queue.size();
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      answer_queue.delete();
      due_queue.delete();
      cycle <= 0;
      last_due = 0;
      req_ready_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
    end else begin
      cycle <= cycle + 1;

      // Take a check and fix its answer and due cycle, in order
      if (req_valid_i && req_ready_o) begin
        chk_rsp_t rsp;
        chk_record_t record;
        longint due;
        int latency;
        latency = (knobs.latency_max <= knobs.latency_min) ? knobs.latency_min :
            int'($urandom_range(knobs.latency_max, knobs.latency_min));
        if (latency < 1) latency = 1;
        due = cycle + latency;
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        rsp = answer(req_i);
        answer_queue.push_back(rsp);
        due_queue.push_back(due);
        record.cycle = cycle;
        record.paddr = paddr_t'(req_i.paddr);
        record.core = core_id_t'(req_i.core);
        record.kind = chk_kind_e'(req_i.kind);
        record.allow = rsp.allow;
        record.atomic_ok = rsp.atomic_ok;
        records.push_back(record);
        check_count++;
        if (!rsp.allow) deny_count++;
      end

      // Answer the oldest check when due, one per cycle
      if (due_queue.size() > 0 && due_queue[0] <= cycle + 1) begin
        void'(due_queue.pop_front());
        rsp_valid_o <= 1'b1;
        rsp_o <= answer_queue.pop_front();
      end else begin
        rsp_valid_o <= 1'b0;
      end

      req_ready_o <= ($urandom_range(99, 0) < knobs.ready_percent);
    end
  end

`ifndef SYNTHESIS
  int accepted;
  int answered;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted = 0;
      answered = 0;
    end else begin
      if (req_valid_i && req_ready_o) accepted++;
      if (rsp_valid_o) begin
        answered++;
        assert (answered <= accepted)
        else $error("chk model: answer without a check");
      end
    end
  end

  req_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(req_i))
  else $error("chk model: check request dropped or changed before ready");
  req_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(req_valid_i) && !(req_valid_i && $isunknown(req_i)))
  else $error("chk model: unknown check request");
`endif

endmodule
