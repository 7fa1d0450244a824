// Tag engine round-robin arbiter
module alp_tag_arb #(
    // Taken for the common parameter list only
    /* verilator lint_off UNUSEDPARAM */
    parameter alp_pkg::alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Width = 8,
    localparam int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [     Width-1:0] request_i,
    input  logic                  take_i,
    output logic                  valid_o,
    output logic [IndexWidth-1:0] index_o
);

  logic [Width-1:0] priority_q;
  logic [Width-1:0] ahead;
  logic [Width-1:0] candidates;
  logic [Width-1:0] grant;

  // Requests at or past the priority mark go first
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int unsigned index = 0; index < Width; index++) begin
      seen = seen || priority_q[index];
      ahead[index] = seen;
    end
    candidates = ((request_i & ahead) != '0) ? (request_i & ahead) : request_i;
  end

  // Grant the lowest candidate
  always_comb begin
    logic taken;
    taken   = 1'b0;
    grant   = '0;
    index_o = '0;
    for (int unsigned index = 0; index < Width; index++) begin
      if (candidates[index] && !taken) begin
        taken = 1'b1;
        grant[index] = 1'b1;
        index_o = IndexWidth'(index);
      end
    end
  end

  assign valid_o = request_i != '0;

  // Move the mark just past a taken grant
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= Width'(1);
    end else if (take_i && valid_o) begin
      priority_q <= (grant << 1) | (grant >> (Width - 1));
    end
  end

`ifndef SYNTHESIS
  alp_tag_arb_mark_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(priority_q));

  alp_tag_arb_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant & ~request_i) == '0);
`endif

endmodule
