// Reset check of a unit's outputs
module alp_reset_check #(
    parameter string Name = "dut"
) (
    input logic clk_i,
    input logic rst_ni,
    input logic quiet_i,
    input logic known_i
);

  // The valid check starts at the first rising edge that finds reset already
  // asserted. That skips the edge on which the testbench asserts it, and under
  // a random start state the reset held from time zero gives the flops no
  // falling edge, so they clear only at the first clock edge.
  bit clock_seen;
  bit reset_seen;
  int reset_checks;

  initial begin
    clock_seen = 1'b0;
    reset_seen = 1'b0;
    reset_checks = 0;
  end

  // Every valid low in reset, every control output known from the first edge on
  always @(posedge clk_i) begin
    clock_seen <= 1'b1;
    reset_seen <= clock_seen && rst_ni === 1'b0;
    if (reset_seen && rst_ni === 1'b0) begin
      reset_checks++;
      if (quiet_i !== 1'b1) $error("%s: a valid output is not low in reset", Name);
    end
    if (clock_seen && known_i !== 1'b1) $error("%s: a control output is unknown", Name);
  end

  always @(negedge clk_i) begin
    if (reset_seen && rst_ni === 1'b0 && quiet_i !== 1'b1) begin
      $error("%s: a valid output is not low in reset", Name);
    end
  end

endmodule
