// Superpage array invalidation properties
module alp_l2_super_props
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter int unsigned Entries = 32,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type entry_t = alp_pkg::entry_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Flash clear and fills
    input logic         flash_i,
    input inv_t         inv_i,
    input logic         fill_i,
    input entry_t       fill_entry_i,
    input guest_region_t fill_guest_region_i,

    // Valid flops; the entries are read from the bound array
    input logic [Entries-1:0] valid_i
);

  // Low page-number bits inside a page of a size
  function automatic int unsigned offset_bits(page_size_e size);
    case (size)
      SIZE_64K:  return 4;
      SIZE_2M:   return 9;
      SIZE_1G:   return 18;
      SIZE_512G: return 27;
      default:   return 0;
    endcase
  endfunction

  // Entry that an operation must remove: address fences name the leaf, a GVMA with an
  // address the entries whose guest region hash it names, and a tag-policy range the
  // entries whose pages it overlaps
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic covers(inv_t op, entry_t entry, guest_region_t guest_region);
    logic asid_hit;
    logic vmid_hit;
    logic leaf_hit;
    logic guest_hit;
    ppn_t first;
    ppn_t last;
    asid_hit = !op.asid_valid || (!entry.global_page && entry.asid == op.asid);
    vmid_hit = !op.vmid_valid || entry.vmid == op.vmid;
    leaf_hit = !op.addr_valid || (entry.vpn >> offset_bits(entry.leaf_size)) ==
        (op.vpn[EntryVpnWidth-1:0] >> offset_bits(entry.leaf_size));
    guest_hit = !op.addr_valid || guest_region_hit(guest_region, op.vpn) ||
        (entry.regime == REGIME_GONLY && leaf_hit);
    first = (entry.ppn >> offset_bits(entry.size)) << offset_bits(entry.size);
    last = first | ((ppn_t'(1) << offset_bits(entry.size)) - 1'b1);
    case (op.op)
      INV_SFENCE_VMA: return entry.regime == REGIME_SINGLE && asid_hit && leaf_hit;
      INV_HFENCE_VVMA: return entry.regime == REGIME_TWO && vmid_hit && asid_hit && leaf_hit;
      INV_HFENCE_GVMA:
      return (entry.regime == REGIME_TWO || entry.regime == REGIME_GONLY) && vmid_hit && guest_hit;
      default: return first <= op.hpa_last && last >= op.hpa_first;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic flashed_q;
  inv_t op_q;
  logic [Entries-1:0] remaining;
  logic fill_covered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flashed_q <= 1'b0;
    else flashed_q <= flash_i;
  end

  always_ff @(posedge clk_i) op_q <= inv_i;

  always_comb begin
    for (int unsigned slot = 0; slot < Entries; slot++) begin
      remaining[slot] = valid_i[slot] && covers(
          op_q, alp_l2_super.entry_q[slot], alp_l2_super.guest_region_q[slot]);
    end
  end

  assign fill_covered = flash_i && fill_i && covers(inv_i, fill_entry_i, fill_guest_region_i);

`ifdef FORMAL
  // The slice aborts an install that the operation in progress overlaps
  assume_no_covered_fill_in_flash :
  assume property (@(posedge clk_i) !rst_ni || !fill_covered);

  l2_super_cleared :
  assert property (@(posedge clk_i) !rst_ni || !flashed_q || remaining == '0);
`else
  // The slice installs nothing in the flash cycle that the operation covers
  alp_l2_super_no_covered_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_covered);

  // Nothing the operation covers is left in the cycle after the flash clear
  alp_l2_super_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flashed_q |-> remaining == '0);
`endif

endmodule
