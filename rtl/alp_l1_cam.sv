// L1 translation CAM
module alp_l1_cam
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter int unsigned Entries = Cfg.DtlbEntries,
    parameter int unsigned Ports = DtlbLookupPorts,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type entry_t = alp_pkg::entry_t,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type l1_answer_t = alp_l1_pkg::l1_answer_t,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 1 compare
    input logic        lookup_valid_i[Ports],
    input lookup_req_t lookup_i      [Ports],

    // Stage 2 hit select
    output l1_answer_t answer_o[Ports],

    // Fill taken this cycle, installed in the next one if current
    input logic   fill_valid_i,
    // The L1 belongs to one core, so the core field is not kept
    /* verilator lint_off UNUSEDSIGNAL */
    input entry_t fill_i,

    // Fill install, cancelled in the first cycle of an operation
    input logic   install_valid_i,
    input entry_t install_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   install_cancel_i,

    // Invalidation, registered in its first cycle, and the group of entries to check
    input logic         inv_sweep_i,
    input cover_group_t inv_group_i,
    input inv_t         inv_i,
    input ppn_t         inv_block_i
);

  localparam int unsigned Touches = Ports + 1;
  localparam int unsigned Lanes = (Entries < CoverLanes) ? Entries : CoverLanes;
  localparam int unsigned Groups = (Entries + Lanes - 1) / Lanes;

  typedef struct packed {
    regime_e regime;
    logic global_page;
    asid_t asid;
    vmid_t vmid;
    ppn_t key_page;
    page_size_e size;
    page_size_e leaf_size;
    ppn_t ppn;
    vs_perm_t vs_perm;
    g_perm_t g_perm;
    pbmt_e pbmt;
    tag_attr_t tag_attr;
  } cam_entry_t;

  logic [Entries-1:0] valid_q;
  cam_entry_t entry_q[Entries];

  logic [Entries-1:0] match[Ports];
  logic [Entries-1:0] match_q[Ports];
  logic [Entries-1:0] hit_vec[Ports];
  logic lookup_q[Ports];
  logic early_q[Ports];

  logic [Entries-1:0] cover_vec;
  logic [Entries-1:0] duplicate;
  logic [Entries-1:0] duplicate_next;
  logic [Entries-1:0] duplicate_q;
  logic [Entries-1:0] free_q;
  logic [Entries-1:0] write_vec;
  logic [IndexWidth-1:0] write_index;
  logic [IndexWidth-1:0] victim;
  cam_entry_t install_entry;
  cam_entry_t fill_entry;
  logic install_write;

  logic touch_valid[Touches];
  logic [IndexWidth-1:0] touch_index[Touches];

  // Key and cover functions look at part of their structs
  /* verilator lint_off UNUSEDSIGNAL */

  // Stored form of a fill, a Bare entry keyed by its PA page
  function automatic cam_entry_t stored(entry_t entry);
    cam_entry_t result;
    result.regime = entry.regime;
    result.global_page = entry.global_page;
    result.asid = entry.asid;
    result.vmid = entry.vmid;
    result.key_page = (entry.regime == REGIME_BARE) ? entry.ppn : ppn_t'(entry.vpn);
    result.size = entry.size;
    result.leaf_size = entry.leaf_size;
    result.ppn = entry.ppn;
    result.vs_perm = entry.vs_perm;
    result.g_perm = entry.g_perm;
    result.pbmt = entry.pbmt;
    result.tag_attr = entry.tag_attr;
    return result;
  endfunction

  // Page bits an entry compares, VA[49:12] when translated and PA[55:12] when Bare. The
  // lookup presents VA[55:12] unchanged, so its path into the CAM has no regime mux.
  function automatic ppn_t key_mask(cam_entry_t entry);
    ppn_t mask;
    mask = alp_l1_ppn_mask(entry.size);
    if (entry.regime != REGIME_BARE) mask[PpnWidth-1:EntryVpnWidth] = '0;
    return mask;
  endfunction

  // Entry matches a lookup key
  function automatic logic key_match(cam_entry_t entry, regime_e regime, ppn_t page, asid_t asid,
                                     vmid_t vmid);
    logic page_match;
    logic asid_match;
    logic vmid_match;
    page_match = ((entry.key_page ^ page) & key_mask(entry)) == '0;
    asid_match = !alp_l1_has_asid(entry.regime) || entry.global_page || entry.asid == asid;
    vmid_match = !alp_l1_has_vmid(entry.regime) || entry.vmid == vmid;
    return entry.regime == regime && page_match && asid_match && vmid_match;
  endfunction

  // Entry could match a lookup that the installed entry matches
  function automatic logic same_page(cam_entry_t entry, cam_entry_t fresh);
    ppn_t mask;
    logic asid_match;
    logic vmid_match;
    mask = alp_l1_ppn_mask(entry.size) & alp_l1_ppn_mask(fresh.size);
    asid_match = !alp_l1_has_asid(fresh.regime) || fresh.global_page || entry.global_page ||
        entry.asid == fresh.asid;
    vmid_match = !alp_l1_has_vmid(fresh.regime) || entry.vmid == fresh.vmid;
    return entry.regime == fresh.regime && ((entry.key_page ^ fresh.key_page) & mask) == '0 &&
        asid_match && vmid_match;
  endfunction

  // Entry is covered by an operation, addresses at leaf size and host ranges by block
  function automatic logic covered(cam_entry_t entry, inv_t op, ppn_t block_mask);
    logic asid_match;
    logic vmid_match;
    logic addr_match;
    asid_match = !op.asid_valid || (!entry.global_page && entry.asid == op.asid);
    vmid_match = !op.vmid_valid || entry.vmid == op.vmid;
    addr_match = !op.addr_valid ||
        ((entry.key_page ^ ppn_t'(op.vpn[EntryVpnWidth-1:0])) &
         alp_l1_ppn_mask(entry.leaf_size)) == '0;
    case (op.op)
      INV_SFENCE_VMA: return entry.regime == REGIME_SINGLE && asid_match && addr_match;
      INV_HFENCE_VVMA: return entry.regime == REGIME_TWO && vmid_match && asid_match && addr_match;
      INV_HFENCE_GVMA: return alp_l1_has_vmid(entry.regime) && vmid_match;
      default:
      return alp_l1_block_hit(
          entry.ppn, alp_l1_ppn_mask(entry.size), op.hpa_first, op.hpa_last, block_mask
      );
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Compare every entry, stage 1
  for (genvar port = 0; port < Ports; port++) begin : gen_compare
    regime_e regime;
    ppn_t page;
    asid_t asid;
    vmid_t vmid;
    assign regime = alp_regime(lookup_i[port].ctx);
    assign page   = lookup_i[port].vaddr[PaWidth-1:PageOffsetWidth];
    assign asid   = alp_asid(lookup_i[port].ctx);
    assign vmid   = lookup_i[port].ctx.hgatp_vmid;

    for (genvar index = 0; index < Entries; index++) begin : gen_entry
      logic entry_match;
      assign entry_match = key_match(entry_q[index], regime, page, asid, vmid);
      assign match[port][index] = valid_q[index] && entry_match;
    end

    // Compare the fills of this cycle and the last, which the entries do not show yet
    logic fill_match;
    logic install_match;
    assign fill_match = key_match(fill_entry, regime, page, asid, vmid);
    assign install_match = key_match(install_entry, regime, page, asid, vmid);

    // Point a match at the install slot, and drop matches on rewritten entries. The
    // lookup valid joins in stage 2 to keep it off the compare fan-out.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lookup_q[port] <= 1'b0;
        match_q[port]  <= '0;
        early_q[port]  <= 1'b0;
      end else begin
        lookup_q[port] <= lookup_valid_i[port];
        match_q[port]  <= (match[port] & ~write_vec) | (install_match ? write_vec : '0);
        early_q[port]  <= fill_valid_i && fill_match;
      end
    end
  end

  // Select the hit with the valid flops as they are now, stage 2; a lookup that met
  // the fill now being installed takes it from the install register. A cancelled install
  // still answers it, because the operation that cancels it is not yet acknowledged.
  for (genvar port = 0; port < Ports; port++) begin : gen_select
    cam_entry_t selected;
    logic [IndexWidth-1:0] hit_index;
    logic early_hit;

    assign hit_vec[port] = match_q[port] & valid_q;
    assign early_hit = early_q[port] && install_valid_i;

    always_comb begin
      selected  = '0;
      hit_index = '0;
      for (int unsigned index = 0; index < Entries; index++) begin
        if (hit_vec[port][index]) begin
          selected  = selected | entry_q[index];
          hit_index = hit_index | IndexWidth'(index);
        end
      end
      if (early_hit) selected = install_entry;
    end

    always_comb begin
      answer_o[port] = '0;
      answer_o[port].hit = lookup_q[port] && (hit_vec[port] != '0 || early_hit);
      answer_o[port].ppn = selected.ppn;
      answer_o[port].size = selected.size;
      answer_o[port].vs_perm = selected.vs_perm;
      answer_o[port].g_perm = selected.g_perm;
      answer_o[port].pbmt = selected.pbmt;
      answer_o[port].tag_attr = selected.tag_attr;
      answer_o[port].fault.kind = FAULT_NONE;
      answer_o[port].store_fault.kind = FAULT_NONE;
    end

    assign touch_valid[port] = lookup_q[port] && hit_vec[port] != '0 && !early_hit;
    assign touch_index[port] = hit_index;
  end

  assign install_entry = stored(install_i);
  assign fill_entry = stored(fill_i);

  // Find covered entries, and the duplicates of the fill taken this cycle. The fill
  // installs in the next cycle, so the duplicates are compared a cycle early and the
  // entry written at this edge is checked on its own.
  logic install_twin;
  assign install_twin = same_page(install_entry, fill_entry);

  // Check one group of entries a cycle against the operation. Operations are serialized
  // and rare, so the lanes are shared instead of giving every entry its own compares.
  logic [Lanes-1:0] lane_covered;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_lane
    cam_entry_t lane_entry;
    always_comb begin
      lane_entry = entry_q[lane];
      for (int unsigned group = 1; group < Groups; group++) begin
        if (int'(inv_group_i) == int'(group) && group * Lanes + lane < Entries) begin
          lane_entry = entry_q[group*Lanes+lane];
        end
      end
    end
    assign lane_covered[lane] = covered(lane_entry, inv_i, inv_block_i);
  end

  for (genvar index = 0; index < Entries; index++) begin : gen_maintain
    logic entry_duplicate;
    assign entry_duplicate = same_page(entry_q[index], fill_entry);
    assign cover_vec[index] = inv_sweep_i && int'(inv_group_i) == index / Lanes &&
        valid_q[index] && lane_covered[index%Lanes];
    assign duplicate_next[index] = write_vec[index] ? install_twin :
        valid_q[index] && entry_duplicate;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      duplicate_q <= '0;
      free_q <= '0;
    end else begin
      duplicate_q <= duplicate_next;
      free_q <= ~valid_q & ~write_vec;
    end
  end

  assign install_write = install_valid_i && !install_cancel_i;
  assign duplicate = install_write ? duplicate_q : '0;

  // Lowest set bit of an entry vector, one-hot, through prefix ORs
  function automatic logic [Entries-1:0] lowest_of(logic [Entries-1:0] vector);
    logic [Entries-1:0] below;
    below = vector;
    for (int unsigned step = 1; step < Entries; step = step * 2) below = below | (below << step);
    return vector & ~(below << 1);
  endfunction

  // Reuse a duplicate, else a free entry, else the PLRU victim
  always_comb begin
    logic [Entries-1:0] pick;
    for (int unsigned index = 0; index < Entries; index++) begin
      pick[index] = victim == IndexWidth'(index);
    end
    if (duplicate_q != '0) pick = lowest_of(duplicate_q);
    else if (free_q != '0) pick = lowest_of(free_q);
    write_vec   = install_write ? pick : '0;
    write_index = '0;
    for (int unsigned index = 0; index < Entries; index++) begin
      if (pick[index]) write_index = write_index | IndexWidth'(index);
    end
  end

  assign touch_valid[Ports] = install_write;
  assign touch_index[Ports] = write_index;

  alp_l1_plru #(
      .Cfg(Cfg),
      .Entries(Entries),
      .Touches(Touches)
  ) u_plru (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .touch_valid_i(touch_valid),
      .touch_index_i(touch_index),
      .victim_o(victim)
  );

  // Clear, then write the fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~cover_vec & ~duplicate) | write_vec;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Entries; index++) begin
      if (write_vec[index]) entry_q[index] <= install_entry;
    end
  end

`ifndef SYNTHESIS
  // Two entries never match one lookup
  for (genvar port = 0; port < Ports; port++) begin : gen_unique
    assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i[port] |-> $onehot0(
        match[port]
    ));
    assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_q[port] |-> $onehot0(
        hit_vec[port]
    ));
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(write_vec));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   install_write |-> int'(write_index) < Entries);
`endif

endmodule
