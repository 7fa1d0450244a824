// Walk cache invalidation properties
module alp_walk_cache_props
  import alp_pkg::*;
  import alp_walk_pkg::*;
#(
    parameter wc_kind_e Kind = WC_VS_NONLEAF,
    parameter int unsigned Entries = 32,
    parameter type inv_t = alp_pkg::inv_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Clear and installs
    input logic inv_start_i,
    input inv_t inv_i,
    input logic install_valid_i,

    // Valid flops; the keys are read from the bound cache
    input logic [Entries-1:0] valid_i
);

  // Low page-number bits inside the region an entry maps
  function automatic int unsigned offset_bits(level_t level, logic napot);
    case (level)
      2'd0: return napot ? 4 : 0;
      2'd1: return 9;
      2'd2: return 18;
      default: return 27;
    endcase
  endfunction

  // Functions read part of their structs
  /* verilator lint_off UNUSEDSIGNAL */

  // Entry an operation must remove: fences without an address take the matching pointers,
  // and a GVMA takes the guest-physical leaves it names
  function automatic logic covers(inv_t op, regime_e regime, logic global_page, asid_t asid,
                                  vmid_t vmid, level_t level, logic napot, entry_vpn_t vpn);
    logic asid_hit;
    logic vmid_hit;
    logic page_hit;
    asid_hit = !op.asid_valid || (!global_page && asid == op.asid);
    vmid_hit = !op.vmid_valid || vmid == op.vmid;
    page_hit = !op.addr_valid || (vpn >> offset_bits(level, napot)) ==
        (op.vpn[EntryVpnWidth-1:0] >> offset_bits(level, napot));
    if (Kind == WC_G_LEAF) return op.op == INV_HFENCE_GVMA && vmid_hit && page_hit;
    if (op.addr_valid) return 1'b0;
    if (Kind == WC_G_NONLEAF) return op.op == INV_HFENCE_GVMA && vmid_hit;
    case (op.op)
      INV_SFENCE_VMA: return regime == REGIME_SINGLE && asid_hit;
      INV_HFENCE_VVMA: return regime == REGIME_TWO && vmid_hit && asid_hit;
      INV_HFENCE_GVMA: return regime == REGIME_TWO && vmid_hit;
      default: return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // From the clear until the next install
  logic open_q;
  inv_t op_q;
  logic [Entries-1:0] remaining;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) open_q <= 1'b0;
    else if (inv_start_i) open_q <= 1'b1;
    else if (install_valid_i) open_q <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (inv_start_i) op_q <= inv_i;
  end

  always_comb begin
    for (int unsigned index = 0; index < Entries; index++) begin
      remaining[index] = valid_i[index] && covers(
        op_q,
        alp_walk_cache.keys_q[index].regime,
        alp_walk_cache.keys_q[index].global_page,
        alp_walk_cache.keys_q[index].asid,
        alp_walk_cache.keys_q[index].vmid,
        alp_walk_cache.keys_q[index].level,
        alp_walk_cache.keys_q[index].napot,
        alp_walk_cache.keys_q[index].vpn
      );
    end
  end

  // An install waiting for the data array is cancelled by the clear
  logic install_waiting;

  assign install_waiting = alp_walk_cache.install_valid_q;

`ifdef FORMAL
  walk_cache_cleared :
  assert property (@(posedge clk_i) !rst_ni || !open_q || remaining == '0);

  walk_cache_no_waiting_install :
  assert property (@(posedge clk_i) !rst_ni || !open_q || !install_waiting);
`else
  // Nothing the operation covers is valid from its clear until the next install
  alp_walk_cache_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> remaining == '0);

  alp_walk_cache_no_waiting_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q |-> !install_waiting);
`endif

endmodule
