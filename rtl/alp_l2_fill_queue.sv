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

    output logic [FillQueueCountWidth-1:0] count_o,
    output logic                           walk_ready_o
);

  typedef logic [FillQueueCountWidth-1:0] count_t;

  // Slots behind the head hold hits only, which carry no fault or guest address
  typedef struct packed {
    l1_miss_mask_t waiters;
    entry_t entry;
    epoch_t epoch;
  } hit_t;

  function automatic hit_t hit_of(l1_fill_t fill);
    hit_t hit;
    hit.waiters = fill.waiters;
    hit.entry   = fill.fill.entry;
    hit.epoch   = fill.fill.epoch;
    return hit;
  endfunction

  function automatic l1_fill_t fill_of(hit_t hit);
    l1_fill_t fill;
    fill = '0;
    fill.waiters = hit.waiters;
    fill.fill.entry = hit.entry;
    fill.fill.epoch = hit.epoch;
    return fill;
  endfunction

  count_t count_q;
  l1_fill_t head_q;
  hit_t tail_q[FillQueueDepth-1];
  logic pop;
  count_t base;

  assign pop = valid_o && ready_i;
  assign base = count_q - count_t'(pop);

  // Take a walk fill only into an empty head, so that its fault fields need no tail slots
  assign walk_ready_o = base == '0;

  // Shift on pop, then append behind the kept entries
  always_ff @(posedge clk_i) begin
    if (pop) head_q <= fill_of(tail_q[0]);
    if (hit_push_i && base == '0) head_q <= hit_fill_i;
    if (walk_push_i) head_q <= walk_fill_i;
    for (int unsigned slot = 1; slot < FillQueueDepth; slot++) begin
      if (pop && slot + 1 < FillQueueDepth) tail_q[slot-1] <= tail_q[slot];
      if (hit_push_i && count_t'(slot) == base) tail_q[slot-1] <= hit_of(hit_fill_i);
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
  assign fill_o  = head_q;
  assign count_o = count_q;

`ifndef SYNTHESIS
  alp_l2_fill_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(base) + 32'(hit_push_i) + 32'(walk_push_i) <= FillQueueDepth);

  alp_l2_fill_queue_walk_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_push_i |-> walk_ready_o && !hit_push_i);

  alp_l2_fill_queue_hit_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hit_push_i |-> hit_fill_i == fill_of(
      hit_of(hit_fill_i)
  ));

  alp_l2_fill_queue_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i |=> valid_o);

  alp_l2_fill_queue_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && !ready_i |=> $stable(fill_o));
`endif

endmodule
// verilog_format: off
`pragma diagnostic pop
// verilog_format: on
