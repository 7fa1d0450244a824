// Walk scheduler invalidation properties
module alp_walk_inv_props
  import alp_pkg::*;
#(
    parameter type inv_t = alp_pkg::inv_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Invalidation channel
    input logic inv_valid_i,
    input logic inv_ack_i,

    // Clears and installs of the three walk caches
    input logic [2:0] cache_clear_i,
    input logic [2:0] cache_install_i,

    // Walk that installs, and whether an operation marked it
    input logic install_marked_i
);

  // An operation is open from its first cycle through its acknowledgment
  logic valid_q;
  logic open_q;
  logic first;
  logic open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      open_q  <= 1'b0;
    end else begin
      valid_q <= inv_valid_i;
      open_q  <= open && !inv_ack_i;
    end
  end

  assign first = inv_valid_i && !valid_q;
  assign open  = inv_valid_i && (first || open_q);

  logic clear_missed;
  logic install_open;
  logic install_stale;

  assign clear_missed  = first && cache_clear_i != '1;
  assign install_open  = open && cache_install_i != '0;
  assign install_stale = cache_install_i != '0 && install_marked_i;

`ifdef FORMAL
  // Helper invariants for induction, tying the port view to the scheduler's own flags
  logic flags_match;
  assign flags_match = alp_walk_sched.inv_seen_q == valid_q &&
      (valid_q || !alp_walk_sched.inv_acked_q) && (!open_q || !alp_walk_sched.inv_acked_q);

  helper_walk_flags :
  assert property (@(posedge clk_i) !rst_ni || flags_match);

  walk_caches_cleared_first :
  assert property (@(posedge clk_i) !rst_ni || !clear_missed);
  walk_caches_closed :
  assert property (@(posedge clk_i) !rst_ni || !install_open);
  walk_marked_no_install :
  assert property (@(posedge clk_i) !rst_ni || !install_stale);
`else
  // Every cache clears in the first cycle and takes no install until the acknowledgment
  alp_walk_caches_cleared_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first |-> cache_clear_i == '1);
  alp_walk_caches_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open |-> cache_install_i == '0);

  // A walk that an operation marked installs nothing before it restarts
  alp_walk_marked_no_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cache_install_i != '0 |-> !install_marked_i);
`endif

endmodule
