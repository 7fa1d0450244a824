// L1 round-robin arbiter
module alp_l1_rr_arb #(
    // Taken for the common parameter list only
    /* verilator lint_off UNUSEDPARAM */
    parameter alp_pkg::alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Width = 4,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Width-1:0] request_i,
    input  logic                  take_i,
    output logic                  valid_o,
    output logic [     Width-1:0] grant_o,
    output logic [IndexWidth-1:0] grant_index_o
);

  logic [IndexWidth-1:0] pointer_q;
  logic [Width-1:0] upper_mask;
  logic [Width-1:0] upper_request;
  logic [Width-1:0] pick_from;

  // Prefer requests at or above the pointer
  always_comb begin
    for (int unsigned index = 0; index < Width; index++) begin
      upper_mask[index] = index >= pointer_q;
    end
    upper_request = request_i & upper_mask;
    pick_from = (upper_request != '0) ? upper_request : request_i;
  end

  // Take the lowest remaining request through a prefix OR, log depth
  always_comb begin
    logic [Width-1:0] below;
    below = pick_from;
    for (int unsigned step = 1; step < Width; step = step * 2) begin
      below = below | (below << step);
    end
    grant_o = pick_from & ~(below << 1);
    grant_index_o = '0;
    for (int unsigned index = 0; index < Width; index++) begin
      if (grant_o[index]) grant_index_o = grant_index_o | IndexWidth'(index);
    end
  end

  assign valid_o = request_i != '0;

  // Move the pointer past a taken grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else if (take_i && valid_o) begin
      pointer_q <= (grant_index_o == IndexWidth'(Width - 1)) ? '0 : grant_index_o + 1'b1;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Width >= 1)
    else $fatal(1, "alp_l1_rr_arb needs at least one request");
  end

  assert property (@(posedge clk_i) $onehot0(grant_o));
  assert property (@(posedge clk_i) valid_o == (grant_o != '0));
  assert property (@(posedge clk_i) (grant_o & ~request_i) == '0);
`endif

endmodule
