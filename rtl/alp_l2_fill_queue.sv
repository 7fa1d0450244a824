// L2 fill-link queue of one core
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-parameter"
// verilog_format: on
module alp_l2_fill_queue
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    // Taken for the common parameter list only
    /* verilator lint_off UNUSEDPARAM */
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter type l1_fill_t = alp_pkg::l1_fill_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Pushes, a hit from S3 ahead of a walk fill
    input logic     hit_push_i,
    input l1_fill_t hit_fill_i,
    input logic     walk_push_i,
    input l1_fill_t walk_fill_i,

    // Fill-link register
    output logic     valid_o,
    output l1_fill_t fill_o,
    input  logic     ready_i,

    output logic [FillQueueCountWidth-1:0] count_o
);

  typedef logic [FillQueueCountWidth-1:0] count_t;

  count_t count_q;
  l1_fill_t slot_q[FillQueueDepth];
  logic pop;
  count_t base;

  assign pop  = valid_o && ready_i;
  assign base = count_q - count_t'(pop);

  // Shift on pop, then append behind the kept entries
  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < FillQueueDepth; slot++) begin
      if (pop && slot + 1 < FillQueueDepth) slot_q[slot] <= slot_q[slot+1];
      if (hit_push_i && count_t'(slot) == base) slot_q[slot] <= hit_fill_i;
      if (walk_push_i && count_t'(slot) == base + count_t'(hit_push_i)) begin
        slot_q[slot] <= walk_fill_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= base + count_t'(hit_push_i) + count_t'(walk_push_i);
    end
  end

  assign valid_o = count_q != '0;
  assign fill_o  = slot_q[0];
  assign count_o = count_q;

`ifndef SYNTHESIS
  alp_l2_fill_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(base) + 32'(hit_push_i) + 32'(walk_push_i) <= FillQueueDepth);

  alp_l2_fill_queue_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i |=> valid_o);

  alp_l2_fill_queue_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i |=> $stable(fill_o));
`endif

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
