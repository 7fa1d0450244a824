// Single-port RAM wrapper
module alp_ram_sp #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 128,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic                 rvalid_o,
    output logic [    Width-1:0] rdata_o
);

  logic [Width-1:0] macro_rdata;
  logic             read_q;

  // Storage array, read data out of the array one cycle after the request
  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i && we_i) mem_q[addr_i] <= wdata_i;
    if (req_i && !we_i) macro_rdata <= mem_q[addr_i];
  end

  // Register the read data in the second stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q   <= 1'b0;
      rvalid_o <= 1'b0;
    end else begin
      read_q   <= req_i && !we_i;
      rvalid_o <= read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) rdata_o <= macro_rdata;
  end

`ifndef SYNTHESIS
  alp_ram_sp_addr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown(addr_i));
`endif

endmodule
