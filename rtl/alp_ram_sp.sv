// Single-port RAM wrapper
module alp_ram_sp #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 128,
    // Arrays over 4,096 bits map to the PDK's RAM macros, smaller ones stay in flops
    parameter bit FlopArray = Depth * Width <= 4096,
    // Without the output register the read data comes straight from the array in the cycle
    // after the request and is good in that cycle only, because a macro write leaves it unknown
    parameter bit RegisterOutput = 1'b1,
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

  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;

  logic [Width-1:0] array_rdata;
  logic             read_q;

  if (FlopArray) begin : gen_flops
    logic [Width-1:0] mem_q[Depth];

    // Read out of the array one cycle after the request
    always_ff @(posedge clk_i) begin
      if (req_i && we_i) mem_q[addr_i] <= wdata_i;
      if (req_i && !we_i) array_rdata <= mem_q[addr_i];
    end
  end else begin : gen_macros
    if (Depth != MacroDepth) begin : gen_shape_check
      $error("alp_ram_sp maps only %0d-word arrays to macros", MacroDepth);
    end

    logic [PaddedWidth-1:0] padded_wdata;
    // The padding bits of the last column are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PaddedWidth-1:0] padded_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign padded_wdata = PaddedWidth'(wdata_i);

    // One macro per 64-bit column
    for (genvar column = 0; column < Columns; column++) begin : gen_column
      fakeram7_128x64 u_macro (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (padded_wdata[column*MacroWidth+:MacroWidth]),
          .rd_out (padded_rdata[column*MacroWidth+:MacroWidth])
      );
    end

    assign array_rdata = padded_rdata[Width-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= 1'b0;
    else read_q <= req_i && !we_i;
  end

  if (RegisterOutput) begin : gen_output_register
    // Register the read data in the second stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) rvalid_o <= 1'b0;
      else rvalid_o <= read_q;
    end

    always_ff @(posedge clk_i) begin
      if (read_q) rdata_o <= array_rdata;
    end
  end else begin : gen_direct_output
    assign rvalid_o = read_q;
    assign rdata_o  = array_rdata;
  end

`ifndef SYNTHESIS
  alp_ram_sp_addr_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown(addr_i));

  alp_ram_sp_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown(we_i));
`endif

endmodule
