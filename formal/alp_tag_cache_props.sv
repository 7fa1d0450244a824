// Tag cache invalidation properties
module alp_tag_cache_props
  import alp_pkg::*;
  import alp_tag_pkg::*;
#(
    parameter int unsigned Entries = 64
) (
    input logic clk_i,
    input logic rst_ni,

    // Clear of a page range, acknowledged in the next cycle
    input logic clear_i,
    input ppn_t clear_first_i,
    input ppn_t clear_last_i,

    // Valid flops; the keys are read from the bound cache
    input logic [Entries-1:0] valid_i
);

  localparam int unsigned RegionPages = 1 << RegionShift;

  // A region's pages overlap the cleared range
  function automatic logic overlaps(region_t region, ppn_t first, ppn_t last);
    ppn_t region_first;
    ppn_t region_last;
    region_first = ppn_t'(region) * ppn_t'(RegionPages);
    region_last  = region_first + ppn_t'(RegionPages - 1);
    return region_first <= last && region_last >= first;
  endfunction

  logic cleared_q;
  ppn_t first_q;
  ppn_t last_q;
  logic [Entries-1:0] remaining;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) cleared_q <= 1'b0;
    else cleared_q <= clear_i;
  end

  always_ff @(posedge clk_i) begin
    first_q <= clear_first_i;
    last_q  <= clear_last_i;
  end

  always_comb begin
    for (int unsigned index = 0; index < Entries; index++) begin
      remaining[index] = valid_i[index] &&
          overlaps(alp_tag_cache.key_q[index].region, first_q, last_q);
    end
  end

`ifdef FORMAL
  tag_cache_cleared :
  assert property (@(posedge clk_i) !rst_ni || !cleared_q || remaining == '0);
`else
  // Nothing in the cleared range is valid in the cycle after the clear
  alp_tag_cache_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cleared_q |-> remaining == '0);
`endif

endmodule
