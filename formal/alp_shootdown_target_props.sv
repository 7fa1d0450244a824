// Invalidation target acknowledgment properties
module alp_shootdown_target_props (
    input logic clk_i,
    input logic rst_ni,
    input logic inv_valid_i,
    input logic inv_ack_i
);

  logic valid_q;
  logic acked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      acked_q <= 1'b0;
    end else begin
      valid_q <= inv_valid_i;
      acked_q <= inv_valid_i && (acked_q || inv_ack_i);
    end
  end

  logic ack_stray;

  assign ack_stray = inv_ack_i && (!valid_q || !inv_valid_i || acked_q);

`ifdef FORMAL
  target_ack_once :
  assert property (@(posedge clk_i) !rst_ni || !ack_stray);
`else
  // Acknowledge once per operation, while it is shown and after its first cycle
  alp_target_ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ack_stray);
`endif

endmodule
