// PMP and PMA check-port model
module alp_chk_port_model
  import alp_pkg::*;
  import alp_mem_tb_pkg::*;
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

  typedef struct {
    longint unsigned due;
    chk_rsp_t rsp;
  } pending_t;

  alp_mem_rules rules;
  alp_chk_knobs knobs;

  // Statistics
  int unsigned checks;
  int unsigned denials;
  int unsigned atomic_refusals;

  pending_t pending[$];
  longint unsigned cycle;
  longint unsigned last_due;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending.delete();
      last_due = 0;
      req_ready_o <= 1'b0;
      rsp_valid_o <= 1'b0;
      rsp_o <= '0;
    end else begin
      cycle++;

      // Decide a check, answer in order one or more cycles later
      if (req_valid_i && req_ready_o) begin
        pending_t entry;
        entry.due = cycle + urange(knobs.latency_min, knobs.latency_max) - 1;
        if (entry.due <= last_due) entry.due = last_due + 1;
        last_due = entry.due;
        entry.rsp = '0;
        entry.rsp.allow = rules.allow(req_i.paddr, req_i.core, req_i.kind);
        entry.rsp.atomic_ok = rules.atomic_ok(req_i.paddr);
        pending.push_back(entry);
        checks++;
        if (!entry.rsp.allow) denials++;
        else if (req_i.kind == CHK_PTE_UPDATE && !entry.rsp.atomic_ok) atomic_refusals++;
      end

      if (pending.size() > 0 && pending[0].due <= cycle) begin
        rsp_valid_o <= 1'b1;
        rsp_o <= pending.pop_front().rsp;
      end else begin
        rsp_valid_o <= 1'b0;
      end
      req_ready_o <= chance(knobs.ready_percent) && pending.size() < knobs.max_pending;
    end
  end

endmodule
