// L1 CAM invalidation properties
module alp_l1_cam_props
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter int unsigned Entries = 16,
    parameter type inv_t = alp_pkg::inv_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Operation checked one group of entries a cycle, acknowledged after the last group
    input logic         inv_sweep_i,
    input cover_group_t inv_group_i,
    input inv_t         inv_i,

    // Valid flops; the entries are read from the bound CAM, whose entry type is its own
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

  // Functions read part of their structs
  /* verilator lint_off UNUSEDSIGNAL */

  // Same page at a size, comparing the translated page numbers from the top down
  function automatic logic same_page(entry_vpn_t held, entry_vpn_t named, page_size_e size);
    return (held >> offset_bits(size)) == (named >> offset_bits(size));
  endfunction

  // Entry that an operation must remove: address fences name the leaf, GVMA every entry of
  // its VMID, and a tag-policy range every entry whose pages it overlaps
  function automatic logic covers(inv_t op, regime_e regime, logic global_page, asid_t asid,
                                  vmid_t vmid, ppn_t key_page, page_size_e size,
                                  page_size_e leaf_size, ppn_t ppn);
    logic asid_hit;
    logic vmid_hit;
    logic leaf_hit;
    ppn_t first;
    ppn_t last;
    asid_hit = !op.asid_valid || (!global_page && asid == op.asid);
    vmid_hit = !op.vmid_valid || vmid == op.vmid;
    leaf_hit = !op.addr_valid ||
        same_page(entry_vpn_t'(key_page), op.vpn[EntryVpnWidth-1:0], leaf_size);
    first = (ppn >> offset_bits(size)) << offset_bits(size);
    last = first | ((ppn_t'(1) << offset_bits(size)) - 1'b1);
    case (op.op)
      INV_SFENCE_VMA: return regime == REGIME_SINGLE && asid_hit && leaf_hit;
      INV_HFENCE_VVMA: return regime == REGIME_TWO && vmid_hit && asid_hit && leaf_hit;
      INV_HFENCE_GVMA: return (regime == REGIME_TWO || regime == REGIME_GONLY) && vmid_hit;
      default: return first <= op.hpa_last && last >= op.hpa_first;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned Lanes = (Entries < CoverLanes) ? Entries : CoverLanes;
  localparam int unsigned LastGroup = (Entries + Lanes - 1) / Lanes - 1;

  logic applied_q;
  inv_t op_q;
  logic [Entries-1:0] remaining;
  logic [Entries-1:0] pending;
  logic [Entries-1:0] fresh_q;

  // Mark the cycle after the last group of this CAM is checked
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) applied_q <= 1'b0;
    else applied_q <= inv_sweep_i && int'(inv_group_i) == LastGroup;
  end

  // Mark entries written since the first group was checked. A fill at least as new as
  // the operation may install a covered entry during the check, and it is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_q <= '0;
    else if (inv_sweep_i && inv_group_i == '0) fresh_q <= alp_l1_cam.write_vec;
    else fresh_q <= fresh_q | alp_l1_cam.write_vec;
  end

  always_ff @(posedge clk_i) op_q <= inv_i;

  always_comb begin
    for (int unsigned index = 0; index < Entries; index++) begin
      remaining[index] = valid_i[index] && !fresh_q[index] && covers(
        op_q,
        alp_l1_cam.entry_q[index].regime,
        alp_l1_cam.entry_q[index].global_page,
        alp_l1_cam.entry_q[index].asid,
        alp_l1_cam.entry_q[index].vmid,
        alp_l1_cam.entry_q[index].key_page,
        alp_l1_cam.entry_q[index].size,
        alp_l1_cam.entry_q[index].leaf_size,
        alp_l1_cam.entry_q[index].ppn
      );
      pending[index] = valid_i[index] && !fresh_q[index] && covers(
        inv_i,
        alp_l1_cam.entry_q[index].regime,
        alp_l1_cam.entry_q[index].global_page,
        alp_l1_cam.entry_q[index].asid,
        alp_l1_cam.entry_q[index].vmid,
        alp_l1_cam.entry_q[index].key_page,
        alp_l1_cam.entry_q[index].size,
        alp_l1_cam.entry_q[index].leaf_size,
        alp_l1_cam.entry_q[index].ppn
      );
    end
  end

`ifdef FORMAL
  l1_cam_cleared :
  assert property (@(posedge clk_i) !rst_ni || !applied_q || remaining == '0);
`else
  // Nothing a checked operation covers is left once its last group is done, apart from
  // entries written during the check
  alp_l1_cam_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) applied_q |-> remaining == '0);

`endif

endmodule
