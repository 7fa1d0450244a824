// Shootdown hold properties
module alp_shootdown_hold_props (
    input logic clk_i,
    input logic rst_ni,

    // Controller's starving input, published hold and operation on its output
    input logic starving_i,
    input logic hold_i,
    input logic running_i
);

  // Follow the last cycle
  logic starving_q;
  logic hold_q;
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      starving_q <= 1'b0;
      hold_q <= 1'b0;
      running_q <= 1'b0;
    end else begin
      starving_q <= starving_i;
      hold_q <= hold_i;
      running_q <= running_i;
    end
  end

  // Hold rules
  logic started_starving;
  logic hold_unfounded;
  logic hold_dropped;
  logic hold_overstayed;

  assign started_starving = running_i && !running_q && starving_q;
  assign hold_unfounded = hold_i && (!starving_q || running_q);
  assign hold_dropped = hold_q && !hold_i && !running_i;
  assign hold_overstayed = hold_q && !starving_q && !running_i;

`ifdef FORMAL
  shootdown_start_not_starving :
  assert property (@(posedge clk_i) !rst_ni || !started_starving);
  shootdown_hold_founded :
  assert property (@(posedge clk_i) !rst_ni || !hold_unfounded);
  shootdown_hold_ends_in_start :
  assert property (@(posedge clk_i) !rst_ni || !hold_dropped);
  shootdown_hold_ends_at_once :
  assert property (@(posedge clk_i) !rst_ni || !hold_overstayed);
`else
  // An operation starts only while nothing starves
  alp_shootdown_start_not_starving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !running_i ##1 running_i |-> !$past(
      starving_i
  ));

  // A hold is published only for a waiting operation and a starving waiter
  alp_shootdown_hold_founded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |-> $past(
      starving_i
  ) && !$past(
      running_i
  ));

  // A hold ends only with the start of its operation, in the first cycle nothing starves
  alp_shootdown_hold_ends_in_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i |=> hold_i || running_i);
  alp_shootdown_hold_ends_at_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_i && !starving_i |=> running_i);
`endif

endmodule
