// Walk context age matrix
module alp_walk_age
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter int unsigned Entries = Cfg.NumWalkers,
    localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  alloc_valid_i,
    input  logic [IndexWidth-1:0] alloc_index_i,
    input  logic [   Entries-1:0] request_i,
    output logic [   Entries-1:0] grant_o
);

  // older_q[row][column] is set when row was allocated before column
  logic [Entries-1:0] older_q[Entries];

  // Grant the request with no older request
  always_comb begin
    for (int unsigned row = 0; row < Entries; row++) begin
      grant_o[row] = request_i[row];
      for (int unsigned column = 0; column < Entries; column++) begin
        if (column != row && request_i[column] && older_q[column][row]) grant_o[row] = 1'b0;
      end
    end
  end

  // A new allocation is younger than every other entry
  // Every bit is written under the one allocation enable so that synthesis can
  // gate the clock of the whole matrix.
  logic [Entries-1:0] older_next[Entries];

  always_comb begin
    for (int unsigned row = 0; row < Entries; row++) begin
      older_next[row] = older_q[row];
      for (int unsigned column = 0; column < Entries; column++) begin
        if (row != column && row == int'(alloc_index_i)) older_next[row][column] = 1'b0;
        if (row != column && column == int'(alloc_index_i)) older_next[row][column] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned row = 0; row < Entries; row++) begin
        for (int unsigned column = 0; column < Entries; column++) begin
          older_q[row][column] <= row < column;
        end
      end
    end else if (alloc_valid_i) begin
      older_q <= older_next;
    end
  end

`ifndef SYNTHESIS
  alp_walk_age_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  alp_walk_age_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0);

  alp_walk_age_grant_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni) request_i != '0 |-> grant_o != '0);

  for (genvar row = 0; row < Entries; row++) begin : gen_order
    for (genvar column = row + 1; column < Entries; column++) begin : gen_pair
      alp_walk_age_antisymmetric :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          older_q[row][column] != older_q[column][row]);
    end
  end
`endif

endmodule
