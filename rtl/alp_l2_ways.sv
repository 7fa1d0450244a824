// L2 way arrays
module alp_l2_ways
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type way_entry_t = alp_pkg::way_entry_t,
    localparam int unsigned Ways = Cfg.L2Ways,
    localparam int unsigned WayIndexWidth = $clog2(Ways)
) (
    input logic clk_i,
    input logic rst_ni,

    // RAM access in S1
    input logic                           ram_read_i,
    input logic                           ram_write_i,
    input set_index_t                     ram_set_i,
    input logic       [WayIndexWidth-1:0] ram_way_i,
    input way_entry_t                     ram_wdata_i,
    // Read only below 128 sets
    /* verilator lint_off UNUSEDSIGNAL */
    input set_index_t                     ram_low_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Read data in S3
    output logic       rvalid_o   [Ways],
    output way_entry_t rdata_o    [Ways],
    output set_index_t rdata_low_o[Ways],

    // Flops of the S3 set
    input  set_index_t                      s3_set_i,
    output logic                            s3_valid_o      [Ways],
    output way_filter_t                     s3_filter_o     [Ways],
    output logic        [WayIndexWidth-1:0] s3_victim_o,
    input  logic                            s3_clear_i      [Ways],
    input  logic                            s3_fill_i,
    input  logic        [WayIndexWidth-1:0] s3_fill_way_i,
    input  way_filter_t                     s3_fill_filter_i,
    input  logic                            s3_touch_i,
    input  logic        [WayIndexWidth-1:0] s3_touch_way_i,

    // Flash clear
    input logic flash_i,
    input inv_t inv_i,

    // Pieces under a superpage install
    input logic        leaf_clear_i,
    input way_filter_t leaf_filter_i,
    input entry_vpn_t  leaf_vpn_i
);

  localparam int unsigned Sets = Cfg.L2Sets;
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned LowBits = L2SetIndexWidth - SetBits;
  localparam int unsigned EntryWidth = $bits(way_entry_t);
  localparam int unsigned RamWidth = EntryWidth + LowBits;

  if (Ways != MaxL2Ways || Sets < 2 || Sets > (1 << L2SetIndexWidth) || Sets != (1 << SetBits))
  begin : gen_shape_check
    $error(
        "alp_l2_ways supports %0d ways of 2 to %0d sets, a power of two",
        MaxL2Ways,
        1 << L2SetIndexWidth
    );
  end

  typedef logic [SetBits-1:0] row_t;

  logic [Ways-1:0] valid_q[Sets];
  way_filter_t filter_q[Sets][Ways];
  logic [2:0] plru_q[Sets];

  row_t ram_row;
  row_t s3_row;
  assign ram_row = ram_set_i[SetBits-1:0];
  assign s3_row  = s3_set_i[SetBits-1:0];

  // Keep the page bits that a reduced set index leaves out
  logic [RamWidth-1:0] ram_wdata;

  if (LowBits == 0) begin : gen_full_index
    assign ram_wdata = ram_wdata_i;
  end else begin : gen_reduced_index
    assign ram_wdata = {ram_low_i[L2SetIndexWidth-1:SetBits], ram_wdata_i};
  end

  // Way RAMs
  for (genvar way = 0; way < Ways; way++) begin : gen_way
    logic [RamWidth-1:0] rdata;

    alp_ram_sp #(
        .Depth(Sets),
        .Width(RamWidth)
    ) u_ram (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (ram_read_i || (ram_write_i && int'(ram_way_i) == way)),
        .we_i    (ram_write_i),
        .addr_i  (ram_row),
        .wdata_i (ram_wdata),
        .rvalid_o(rvalid_o[way]),
        .rdata_o (rdata)
    );

    assign rdata_o[way] = way_entry_t'(rdata[EntryWidth-1:0]);

    if (LowBits == 0) begin : gen_low_implied
      assign rdata_low_o[way] = '0;
    end else begin : gen_low_stored
      assign rdata_low_o[way] = {rdata[RamWidth-1:EntryWidth], SetBits'(0)};
    end
  end

  // Read the flops of the S3 set
  for (genvar way = 0; way < Ways; way++) begin : gen_s3_read
    assign s3_valid_o[way]  = valid_q[s3_row][way];
    assign s3_filter_o[way] = filter_q[s3_row][way];
  end

  assign s3_victim_o = plru4_victim(plru_q[s3_row]);

  // Share one leaf-region and VMID-hash compare per entry between the flash clear and the
  // install clear. The slice never starts an operation in an install's write cycle.
  entry_vpn_t match_vpn;
  filter_hash_t match_vmid_hash;
  logic region_match[Sets][Ways];
  logic vmid_hash_match[Sets][Ways];

  assign match_vpn = flash_i ? inv_i.vpn[EntryVpnWidth-1:0] : leaf_vpn_i;
  assign match_vmid_hash = flash_i ? vmid_hash_of(inv_i.vmid) : leaf_filter_i.vmid_hash;

  always_comb begin
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        region_match[set][way] = leaf_region_match(filter_q[set][way], match_vpn);
        vmid_hash_match[set][way] = filter_q[set][way].vmid_hash == match_vmid_hash;
      end
    end
  end

  // Update valid bits, a fill winning over clears decided on older data
  // Write each set under one enable so that synthesis can gate its clock.
  logic s3_clear_any;

  always_comb begin
    s3_clear_any = 1'b0;
    for (int unsigned way = 0; way < Ways; way++) s3_clear_any = s3_clear_any || s3_clear_i[way];
  end

  for (genvar set = 0; set < Sets; set++) begin : gen_set
    logic s3_here;
    logic write;
    logic [Ways-1:0] valid_next;

    assign s3_here = s3_row == row_t'(set);
    assign write   = flash_i || leaf_clear_i || (s3_here && (s3_clear_any || s3_fill_i));

    always_comb begin
      valid_next = valid_q[set];
      for (int unsigned way = 0; way < Ways; way++) begin
        if (flash_i && inv_flash_way(
                inv_i, filter_q[set][way], region_match[set][way], vmid_hash_match[set][way]
            )) begin
          valid_next[way] = 1'b0;
        end
        if (leaf_clear_i && leaf_piece_of(
                filter_q[set][way], leaf_filter_i, region_match[set][way], vmid_hash_match[set][way]
            )) begin
          valid_next[way] = 1'b0;
        end
      end
      if (s3_here) begin
        for (int unsigned way = 0; way < Ways; way++) begin
          if (s3_clear_i[way]) valid_next[way] = 1'b0;
        end
        if (s3_fill_i) valid_next[s3_fill_way_i] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[set] <= '0;
      end else if (write) begin
        valid_q[set] <= valid_next;
      end
    end
  end

  // Store filter bits, reset so that they stay flops rather than a memory
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < Sets; set++) begin
        for (int unsigned way = 0; way < Ways; way++) filter_q[set][way] <= '0;
      end
    end else if (s3_fill_i) begin
      filter_q[s3_row][s3_fill_way_i] <= s3_fill_filter_i;
    end
  end

  // Update replacement state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < Sets; set++) plru_q[set] <= '0;
    end else if (s3_touch_i) begin
      plru_q[s3_row] <= plru4_touch(plru_q[s3_row], s3_touch_way_i);
    end
  end

`ifndef SYNTHESIS
  alp_l2_ways_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ram_read_i && ram_write_i));

  alp_l2_ways_fill_same_set :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_fill_i |-> ram_write_i && ram_set_i == s3_set_i && ram_way_i == s3_fill_way_i);

  alp_l2_ways_leaf_clear_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_clear_i |-> !s3_fill_i && !flash_i);

  alp_l2_ways_fill_not_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_fill_i |-> !s3_clear_i[s3_fill_way_i]);

  logic ram_access;
  assign ram_access = ram_read_i || ram_write_i;

  alp_l2_ways_set_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_access |-> !$isunknown(ram_set_i));
`endif

endmodule
