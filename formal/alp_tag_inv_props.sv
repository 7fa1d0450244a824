// Tag engine invalidation properties
module alp_tag_inv_props
  import alp_pkg::*;
#(
    parameter type inv_t = alp_pkg::inv_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Invalidation channel
    input logic inv_valid_i,
    input inv_t inv_i,
    input logic inv_ack_i,

    // Tag cache clear and write
    input logic cache_clear_i,
    input ppn_t cache_clear_first_i,
    input ppn_t cache_clear_last_i,
    input logic cache_write_i
);

  logic valid_q;
  logic first;
  logic first_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      first_q <= 1'b0;
    end else begin
      valid_q <= inv_valid_i;
      first_q <= first;
    end
  end

  assign first = inv_valid_i && !valid_q;

  logic clear_missed;
  logic write_in_clear;
  logic ack_out_of_step;

  assign clear_missed = first && inv_i.op == INV_TAG_POLICY && !(cache_clear_i &&
      cache_clear_first_i == inv_i.hpa_first && cache_clear_last_i == inv_i.hpa_last);
  assign write_in_clear = cache_write_i && cache_clear_i;
  assign ack_out_of_step = inv_ack_i != first_q;

`ifdef FORMAL
  helper_tag_seen :
  assert property (@(posedge clk_i) !rst_ni || alp_tag_engine.u_epoch.seen_q == valid_q);

  tag_cache_cleared_first :
  assert property (@(posedge clk_i) !rst_ni || !clear_missed);
  tag_no_write_in_clear :
  assert property (@(posedge clk_i) !rst_ni || !write_in_clear);
  tag_ack_after_clear :
  assert property (@(posedge clk_i) !rst_ni || !ack_out_of_step);
`else
  // A tag-policy operation clears its range in its first cycle, with no write beside it,
  // and is acknowledged in the next
  alp_tag_cache_cleared_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_missed);
  alp_tag_no_write_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_in_clear);
  alp_tag_ack_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ack_i == $past(first));
`endif

endmodule
