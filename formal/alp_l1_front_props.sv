// L1 fill, clear and merge properties
module alp_l1_front_props
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter core_id_t CoreId = '0,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Fill receive buffers
    input logic     fill_valid_i[Cfg.NumSlices],
    input l1_fill_t fill_i      [Cfg.NumSlices],
    input logic     fill_pop_i  [Cfg.NumSlices],

    // Invalidation channel
    input logic inv_valid_i,
    input inv_t inv_i,
    input logic inv_ack_i
);

  localparam int unsigned Slices = Cfg.NumSlices;
  localparam int unsigned Waits = Cfg.RespWaitEntries;

  // Waiter states, in the order the response unit declares them
  localparam logic [2:0] WaitPark = 3'd1;
  localparam logic [2:0] WaitMiss = 3'd3;
  localparam logic [2:0] WaitCopy = 3'd4;
  localparam logic [2:0] WaitPipe = 3'd5;
  localparam logic [2:0] WaitFill = 3'd6;

  // Last group of entries each TLB checks
  localparam int unsigned DtlbLast = (Cfg.DtlbEntries + CoverLanes - 1) / CoverLanes - 1;
  localparam int unsigned ItlbLast = (Cfg.ItlbEntries + CoverLanes - 1) / CoverLanes - 1;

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

  function automatic logic reaches(inv_t op);
    return op.op == INV_TAG_POLICY || op.global_op || op.core == CoreId;
  endfunction

  // Entry that an operation must remove once installed
  function automatic logic covers(inv_t op, entry_t entry);
    logic asid_hit;
    logic vmid_hit;
    logic leaf_hit;
    ppn_t first;
    ppn_t last;
    asid_hit = !op.asid_valid || (!entry.global_page && entry.asid == op.asid);
    vmid_hit = !op.vmid_valid || entry.vmid == op.vmid;
    leaf_hit = !op.addr_valid || (entry.vpn >> offset_bits(entry.leaf_size)) ==
        (op.vpn[EntryVpnWidth-1:0] >> offset_bits(entry.leaf_size));
    first = (entry.ppn >> offset_bits(entry.size)) << offset_bits(entry.size);
    last = first | ((ppn_t'(1) << offset_bits(entry.size)) - 1'b1);
    case (op.op)
      INV_SFENCE_VMA: return entry.regime == REGIME_SINGLE && asid_hit && leaf_hit;
      INV_HFENCE_VVMA: return entry.regime == REGIME_TWO && vmid_hit && asid_hit && leaf_hit;
      INV_HFENCE_GVMA:
      return (entry.regime == REGIME_TWO || entry.regime == REGIME_GONLY) && vmid_hit;
      default: return first <= op.hpa_last && last >= op.hpa_first;
    endcase
  endfunction

  // Item in transit that the receipt check compares with the same operation
  function automatic logic touches(inv_t op, l1_item_key_t item);
    logic same_asid;
    logic same_vmid;
    logic same_region;
    same_asid   = !op.asid_valid || item.global_page || item.asid == op.asid;
    same_vmid   = !op.vmid_valid || item.vmid == op.vmid;
    same_region = !op.addr_valid ||
        ((item.region ^ op.vpn[VpnWidth-1:RegionLsb]) >> (item.wide_leaf ? 9 : 0)) == '0;
    case (op.op)
      INV_SFENCE_VMA: return item.regime == REGIME_SINGLE && same_asid && same_region;
      INV_HFENCE_VVMA: return item.regime == REGIME_TWO && same_vmid && same_asid && same_region;
      INV_HFENCE_GVMA:
      return (item.regime == REGIME_TWO || item.regime == REGIME_GONLY) && same_vmid;
      default:
      return !item.has_leaf || !((item.ppn | ~alp_l1_ppn_mask(item.size)) < op.hpa_first ||
          (item.ppn & alp_l1_ppn_mask(item.size)) > op.hpa_last);
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Operation state seen at the port
  logic valid_q;
  logic first;
  logic first_q;
  logic acked_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      first_q <= 1'b0;
      acked_q <= 1'b0;
    end else begin
      valid_q <= inv_valid_i;
      first_q <= first;
      acked_q <= inv_valid_i && !first && (acked_q || inv_ack_i);
    end
  end

  assign first = inv_valid_i && !valid_q;

  // Fill taken this cycle
  logic popped;
  l1_fill_t taken;
  logic accepted;
  logic installs;

  always_comb begin
    popped = 1'b0;
    taken  = fill_i[0];
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      if (fill_pop_i[slice]) begin
        popped = 1'b1;
        taken  = fill_i[slice];
      end
    end
  end

  assign accepted = popped && alp_core_front.fill_accept;
  assign installs = accepted && taken.waiters != '0 && taken.fill.fault.kind == FAULT_NONE;

  logic accepted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) accepted_q <= 1'b0;
    else accepted_q <= accepted;
  end

  // Clear and install timing in both TLBs
  logic dtlb_install;
  logic itlb_install;
  logic dtlb_write;
  logic itlb_write;
  logic dtlb_last;
  logic itlb_last;
  logic [NumTlbs-1:0] swept_q;
  logic running;
  logic install_in_clear;
  logic install_covered;
  logic clear_missed;
  logic ack_out_of_step;
  logic install_unchecked;
  logic install_q;

  assign dtlb_install = alp_core_front.u_dtlb.u_cam.install_valid_i;
  assign itlb_install = alp_core_front.u_itlb.u_cam.install_valid_i;
  assign dtlb_write = alp_core_front.u_dtlb.u_cam.install_write;
  assign itlb_write = alp_core_front.u_itlb.u_cam.install_write;
  assign dtlb_last = alp_core_front.u_dtlb.u_cam.inv_sweep_i &&
      int'(alp_core_front.u_dtlb.u_cam.inv_group_i) == DtlbLast;
  assign itlb_last = alp_core_front.u_itlb.u_cam.inv_sweep_i &&
      int'(alp_core_front.u_itlb.u_cam.inv_group_i) == ItlbLast;

  // Note the last group of each TLB checked since the operation started
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_q <= 1'b0;
      swept_q   <= '0;
    end else begin
      install_q <= installs;
      if (first) swept_q <= '0;
      else swept_q <= swept_q | {itlb_last, dtlb_last};
    end
  end

  assign running = inv_valid_i && !acked_q && reaches(inv_i);
  assign install_in_clear = (dtlb_write || itlb_write) && inv_valid_i && reaches(
      inv_i
  ) && (first || first_q);
  assign install_covered = installs && running && covers(
      inv_i, taken.fill.entry
  ) && alp_epoch_after(
      inv_i.epoch, alp_core_front.u_epoch.check_epoch_i
  );
  assign clear_missed = inv_ack_i && reaches(inv_i) && swept_q != '1;
  assign ack_out_of_step = inv_ack_i && (!valid_q || first);
  assign install_unchecked = (dtlb_install || itlb_install) && !install_q;

  // Fills taken in the first two cycles of an operation, before its record is complete
  logic fill_in_first;
  assign fill_in_first = popped && (first || (first_q && inv_valid_i));

  // Every operation that covers the installed entry also touches the item checked for it
`ifdef FORMAL
  // Any operation the proof harness chooses, cycle by cycle
  inv_t probe;
  assign probe = alp_l1_front_fv.probe_i;
`else
  inv_t probe;
  assign probe = inv_i;
`endif
  logic item_narrow;
  assign item_narrow = installs && covers(
      probe, taken.fill.entry
  ) && !touches(
      probe, alp_core_front.u_epoch.check_item_i
  );

  // Waiters: moved on by the fill of their entry, answered only by a current fill, and
  // reading the copy written for that fill
  logic [Waits-1:0] waiter_left;
  logic [Waits-1:0] copy_unchecked;
  logic [Waits-1:0] copy_elsewhere;
  logic [NumTlbs-1:0] copy_overwritten;
  logic [NumTlbs-1:0] copy_write;
  copy_index_t copy_slot[NumTlbs];
  logic [CopySlots-1:0] copy_busy[NumTlbs];

  assign copy_write[0] = alp_core_front.u_dtlb.u_miss.copy_write;
  assign copy_write[ItlbIndex] = alp_core_front.u_itlb.u_miss.copy_write;
  assign copy_slot[0] = alp_core_front.u_dtlb.u_miss.fill_copy_o;
  assign copy_slot[ItlbIndex] = alp_core_front.u_itlb.u_miss.fill_copy_o;
  assign copy_busy[0] = alp_core_front.u_dtlb.u_miss.copy_busy_i;
  assign copy_busy[ItlbIndex] = alp_core_front.u_itlb.u_miss.copy_busy_i;

  always_comb begin
    for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
      copy_overwritten[tlb] = copy_write[tlb] && copy_busy[tlb][copy_slot[tlb]];
    end
    for (int unsigned index = 0; index < Waits; index++) begin
      logic [2:0] now;
      logic [2:0] next;
      logic tlb;
      logic tlb_next;
      logic holds_now;
      logic holds_next;
      logic takes_copy;
      now = 3'(alp_core_front.u_resp.state_q[index]);
      next = 3'(alp_core_front.u_resp.state_d[index]);
      tlb = int'(alp_core_front.u_resp.waiter_q[index].port) >= ItlbPortIndex;
      tlb_next = int'(alp_core_front.u_resp.waiter_d[index].port) >= ItlbPortIndex;
      holds_now = now == WaitCopy || now == WaitPipe || now == WaitFill;
      holds_next = next == WaitCopy || next == WaitPipe || next == WaitFill;
      takes_copy = holds_next && (!holds_now ||
          alp_core_front.u_resp.waiter_d[index].copy != alp_core_front.u_resp.waiter_q[index].copy);
      waiter_left[index] = now == WaitMiss && popped &&
          alp_core_front.fill_mask[tlb][alp_core_front.u_resp.waiter_q[index].miss] &&
          next != WaitFill;
      copy_unchecked[index] = now == WaitFill && (next == WaitCopy || next == WaitPipe) &&
          !accepted_q;
      copy_elsewhere[index] = takes_copy && !(next == WaitFill && copy_write[tlb_next] &&
          alp_core_front.u_resp.waiter_d[index].copy == copy_slot[tlb_next]);
    end
  end

  // Copies written before an operation that touches their item are marked stale by its
  // acknowledgment, so a replay from them misses again
  logic [CopySlots-1:0] older_q[NumTlbs];
  logic [CopySlots-1:0] copy_stale[NumTlbs];
  logic [NumTlbs-1:0] copy_unmarked;

  assign copy_stale[0] = alp_core_front.u_dtlb.u_miss.copy_stale_q;
  assign copy_stale[ItlbIndex] = alp_core_front.u_itlb.u_miss.copy_stale_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) older_q[tlb] <= '0;
    end else begin
      for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
        if (first) older_q[tlb] <= '1;
        if (copy_write[tlb]) older_q[tlb][copy_slot[tlb]] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned tlb = 0; tlb < NumTlbs; tlb++) begin
      copy_unmarked[tlb] = 1'b0;
      for (int unsigned slot = 0; slot < CopySlots; slot++) begin
        l1_item_key_t item;
        item = (tlb == 0) ? alp_core_front.u_dtlb.u_miss.copy_item_q[slot] :
            alp_core_front.u_itlb.u_miss.copy_item_q[slot];
        if (inv_ack_i && reaches(
                inv_i
            ) && copy_busy[tlb][slot] && older_q[tlb][slot] && touches(
                inv_i, item
            ) && !copy_stale[tlb][slot]) begin
          copy_unmarked[tlb] = 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  l1_no_fill_in_first :
  assert property (@(posedge clk_i) !rst_ni || !fill_in_first);
  l1_no_install_in_clear :
  assert property (@(posedge clk_i) !rst_ni || !install_in_clear);
  l1_no_covered_install :
  assert property (@(posedge clk_i) !rst_ni || !install_covered);
  l1_clear_applied :
  assert property (@(posedge clk_i) !rst_ni || !clear_missed);
  l1_ack_after_clear :
  assert property (@(posedge clk_i) !rst_ni || !ack_out_of_step);
  l1_install_checked :
  assert property (@(posedge clk_i) !rst_ni || !install_unchecked);
  l1_item_wide_enough :
  assert property (@(posedge clk_i) !rst_ni || !item_narrow);
  l1_waiters_follow_fill :
  assert property (@(posedge clk_i) !rst_ni || waiter_left == '0);
  l1_stale_fill_answers_none :
  assert property (@(posedge clk_i) !rst_ni || copy_unchecked == '0);
  l1_waiters_share_copy :
  assert property (@(posedge clk_i) !rst_ni || copy_elsewhere == '0);
  l1_copy_not_overwritten :
  assert property (@(posedge clk_i) !rst_ni || copy_overwritten == '0);
  l1_copy_marked :
  assert property (@(posedge clk_i) !rst_ni || copy_unmarked == '0);
`else
  // The receipt check counts an operation from its first cycle
  alp_l1_no_fill_in_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fill_in_first);
  alp_l1_no_install_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !install_in_clear);
  alp_l1_no_covered_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !install_covered);

  // Every operation that reaches the core is checked over both TLBs before it is acknowledged
  alp_l1_clear_applied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !clear_missed);
  alp_l1_ack_after_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ack_out_of_step);

  // Only a fill that passed the receipt check installs, and the check is at least as wide
  // as the clear of the running operation
  alp_l1_install_checked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dtlb_install || itlb_install |-> $past(
      installs
  ));
  alp_l1_item_wide_enough :
  assert property (@(posedge clk_i) disable iff (!rst_ni) installs && inv_valid_i && covers(
      inv_i, taken.fill.entry
  ) |-> touches(
      inv_i, alp_core_front.u_epoch.check_item_i
  ));

  // Merged waiters move on with their entry's fill and read one unchanged copy of it
  alp_l1_waiters_follow_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni) waiter_left == '0);
  alp_l1_stale_fill_answers_none :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_unchecked == '0);
  alp_l1_waiters_share_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_elsewhere == '0);
  alp_l1_copy_not_overwritten :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_overwritten == '0);
  alp_l1_copy_marked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_unmarked == '0);
`endif

endmodule
