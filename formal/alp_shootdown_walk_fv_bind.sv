// Walk scheduler acknowledgment helpers for proofs
module alp_shootdown_walk_helpers (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       seen_i,
    input logic [1:0] drain_i,
    input logic       ack_i,
    input logic       acked_i
);

  logic valid_q;
  logic acked_q;
  logic pending;
  logic flags_match;

  assign valid_q = alp_walk_sched.u_walk_target_props.valid_q;
  assign acked_q = alp_walk_sched.u_walk_target_props.acked_q;
  assign pending = drain_i[0] || drain_i[1] || ack_i;

  // Tie the scheduler's flags and the harness's channel view to the port view
  assign flags_match = seen_i == valid_q && acked_i == acked_q &&
      alp_walk_sched_fv.inv_valid_q == valid_q && alp_walk_sched_fv.inv_acked_q == acked_q &&
      (32'(drain_i[0]) + 32'(drain_i[1]) + 32'(ack_i)) <= 1 && (!pending || (valid_q && !acked_q)) &&
      (!(valid_q && !acked_q) || pending);

  helper_walk_ack_flags :
  assert property (@(posedge clk_i) !rst_ni || flags_match);

endmodule

bind alp_walk_sched alp_shootdown_walk_helpers u_walk_ack_helpers (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .seen_i (inv_seen_q),
    .drain_i(inv_drain_q),
    .ack_i  (inv_ack_q),
    .acked_i(inv_acked_q)
);
