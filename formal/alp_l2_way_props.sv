// Slice way array and receipt properties
module alp_l2_way_props
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type entry_t = alp_pkg::entry_t,
    localparam int unsigned Sets = Cfg.L2Sets,
    localparam int unsigned Ways = Cfg.L2Ways,
    localparam int unsigned SetBits = $clog2(Sets),
    localparam int unsigned WayIndexWidth = $clog2(Ways)
) (
    input logic clk_i,
    input logic rst_ni,

    // Invalidation channel and control
    input logic inv_valid_i,
    input inv_t inv_i,
    input logic inv_ack_i,
    input logic flash_i,
    input logic busy_i,
    input logic acked_i,

    // Install in S3
    input logic                           write_slot_i,
    input logic                           abort_i,
    input logic                           super_i,
    input set_index_t                     set_i,
    input logic       [WayIndexWidth-1:0] way_i,
    input entry_t                         entry_i,
    input vpn_t                           gpa_vpn_i,
    input logic                           g_leaf_512g_i,
    input epoch_t                         item_epoch_i,

    // Valid flops of the way array
    input logic [Ways-1:0] valid_i[Sets]
);

  typedef logic [SetBits-1:0] row_t;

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

  // Entry that an operation must remove. Address fences name the leaf, a GVMA with an
  // address names the guest region of the entry's G-stage leaf (1 GiB, or 512 GiB for a
  // leaf of that size) and a tag-policy range names host pages.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic covers(inv_t op, entry_t entry, vpn_t gpa_vpn, logic wide);
    logic asid_hit;
    logic vmid_hit;
    logic leaf_hit;
    logic guest_hit;
    int unsigned guest_low;
    ppn_t first;
    ppn_t last;
    asid_hit = !op.asid_valid || (!entry.global_page && entry.asid == op.asid);
    vmid_hit = !op.vmid_valid || entry.vmid == op.vmid;
    leaf_hit = !op.addr_valid || (entry.vpn >> offset_bits(entry.leaf_size)) ==
        (op.vpn[EntryVpnWidth-1:0] >> offset_bits(entry.leaf_size));
    guest_low = wide ? 27 : 18;
    guest_hit = !op.addr_valid || (gpa_vpn >> guest_low) == (op.vpn >> guest_low) ||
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

  // Operation window, from the flash clear while the operation is on the channel
  logic window;
  logic commit;
  logic item_older;
  logic install_covered;

  assign window = inv_valid_i && (busy_i || acked_i);
  assign commit = write_slot_i && !abort_i;
  assign item_older = alp_epoch_after(inv_i.epoch, item_epoch_i);
  assign install_covered = covers(inv_i, entry_i, gpa_vpn_i, g_leaf_512g_i);

  // Record every way install, and whether it came in the window from an item at least as
  // new as the operation
  row_t   row;
  entry_t shadow_q[Sets][Ways];
  vpn_t   gpa_q   [Sets][Ways];
  logic   wide_q  [Sets][Ways];
  logic   fresh_q [Sets][Ways];

  assign row = set_i[SetBits-1:0];

  always_ff @(posedge clk_i) begin
    if (commit && !super_i) begin
      shadow_q[row][way_i] <= entry_i;
      gpa_q[row][way_i] <= gpa_vpn_i;
      wide_q[row][way_i] <= g_leaf_512g_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned set = 0; set < Sets; set++) begin
        for (int unsigned way = 0; way < Ways; way++) fresh_q[set][way] <= 1'b0;
      end
    end else begin
      if (flash_i) begin
        for (int unsigned set = 0; set < Sets; set++) begin
          for (int unsigned way = 0; way < Ways; way++) fresh_q[set][way] <= 1'b0;
        end
      end
      if (commit && !super_i) fresh_q[row][way_i] <= window && !item_older;
    end
  end

  // Valid entries that the operation covers and that came before it
  logic pending[Sets][Ways];
  logic any_pending;

  always_comb begin
    any_pending = 1'b0;
    for (int unsigned set = 0; set < Sets; set++) begin
      for (int unsigned way = 0; way < Ways; way++) begin
        pending[set][way] = valid_i[set][way] && !fresh_q[set][way] &&
            covers(inv_i, shadow_q[set][way], gpa_q[set][way], wide_q[set][way]);
        if (pending[set][way]) any_pending = 1'b1;
      end
    end
  end

  logic done;
  logic old_install;

  assign done = inv_ack_i || (acked_i && inv_valid_i);
  assign old_install = window && commit && item_older && install_covered;

`ifdef FORMAL
  // Induction helpers, read from the slice by name
  localparam set_index_t SetMask = set_index_t'(Sets - 1);
  localparam int unsigned RamWidth = $bits(way_entry_t) + L2SetIndexWidth - SetBits;

  // States of the fill unit, which keeps its type local
  typedef enum logic [2:0] {
    HoldIdle,
    HoldCheck,
    HoldRead,
    HoldFlight,
    HoldClose,
    HoldSend
  } hold_state_e;

  hold_state_e hold;
  logic holding;
  logic install_s2;
  logic install_s3;
  logic inv_s2;
  logic inv_s3;
  set_index_t install_row;

  assign hold = hold_state_e'(alp_l2_slice.u_fill.state_q);
  assign holding = hold inside {HoldRead, HoldFlight};
  assign install_s2 = alp_l2_slice.s2_valid_q && alp_l2_slice.s2_op_q == OP_INSTALL;
  assign install_s3 = alp_l2_slice.s3_valid_q && alp_l2_slice.s3_op_q == OP_INSTALL;
  assign inv_s2 = alp_l2_slice.s2_valid_q && alp_l2_slice.s2_op_q == OP_INV;
  assign inv_s3 = alp_l2_slice.s3_valid_q && alp_l2_slice.s3_op_q == OP_INV;
  assign install_row = alp_l2_slice.install_set & SetMask;

  logic busy_q;
  assign busy_q = alp_l2_slice.u_inv.busy_q;

  // Held walk result and its miss entry's key
  entry_t held_entry;
  lookup_key_t held_key;
  logic held_leaf;
  logic held_older;
  logic held_covered;

  assign held_entry = alp_l2_slice.u_fill.rsp_q.fill.entry;
  assign held_key = alp_l2_slice.u_fill.key_q;
  assign held_leaf = alp_l2_slice.u_fill.rsp_q.fill.fault.kind == FAULT_NONE;
  assign held_older = alp_epoch_after(inv_i.epoch, item_epoch_i);
  assign held_covered = held_leaf && covers(inv_i, held_entry, gpa_vpn_i, g_leaf_512g_i);

  l2_receipt_helper_key :
  assert property (@(posedge clk_i) !rst_ni || hold == HoldIdle || !held_leaf ||
      (held_key.vpn == vpn_t'(held_entry.vpn) && held_key.vmid == held_entry.vmid &&
       held_key.asid == held_entry.asid && held_key.regime == held_entry.regime &&
       (regime_virtual(
      held_key.regime
  ) || held_key.vmid == '0) &&
      (held_key.regime != REGIME_GONLY ||
       (gpa_vpn_i == held_key.vpn && g_leaf_512g_i == (held_entry.leaf_size == SIZE_512G)))));

  l2_receipt_helper_sizes :
  assert property (@(posedge clk_i) !rst_ni || hold == HoldIdle || !held_leaf ||
      (held_entry.size <= SIZE_1G && held_entry.leaf_size >= held_entry.size &&
       held_entry.leaf_size <= SIZE_512G));

  l2_receipt_helper_state :
  assert property (@(posedge clk_i) !rst_ni || hold inside {HoldIdle, HoldCheck, HoldRead,
      HoldFlight, HoldClose, HoldSend});

  l2_receipt_helper_flight :
  assert property (@(posedge clk_i) !rst_ni ||
      ((hold == HoldFlight) == (install_s2 || install_s3) && !(install_s2 && install_s3)));

  l2_receipt_helper_install_set :
  assert property (@(posedge clk_i) !rst_ni ||
      ((!install_s2 || alp_l2_slice.s2_set_q == install_row) &&
       (!install_s3 || alp_l2_slice.s3_set_q == install_row)));

  l2_receipt_helper_leaf :
  assert property (@(posedge clk_i) !rst_ni || !holding || held_leaf);

  // A held result that an operation covers, and that is older than it, is marked
  l2_receipt_helper_stale :
  assert property (@(posedge clk_i) !rst_ni || !holding || !inv_valid_i || !held_older ||
      !held_covered || alp_l2_slice.u_fill.stale);

  // The held epoch trails the counter by at most one unless the operation was applied
  epoch_t held_behind;
  assign held_behind = alp_l2_slice.epoch_i - alp_l2_slice.u_fill.epoch_q;

  l2_receipt_helper_epoch :
  assert property (@(posedge clk_i) !rst_ni || hold inside {HoldIdle, HoldCheck} ||
      alp_l2_slice.u_fill.stale_q || ((acked_i && inv_valid_i) ?
      (held_behind == 0 || alp_l2_slice.u_fill.epoch_q == inv_i.epoch) :
      (held_behind inside {0, 1} || (inv_valid_i && alp_l2_slice.u_fill.epoch_q == inv_i.epoch))));

  l2_receipt_helper_arrival :
  assert property (@(posedge clk_i) !rst_ni || hold == HoldIdle || !alp_epoch_after(
      item_epoch_i, alp_l2_slice.epoch_i
  ) || (inv_valid_i && item_epoch_i == inv_i.epoch));

  l2_receipt_helper_history :
  assert property (@(posedge clk_i) !rst_ni || !acked_i || !inv_valid_i ||
      (alp_l2_slice.u_inv.hist_valid_q[0] && alp_l2_slice.u_inv.hist_q[0] == inv_i));

  l2_receipt_helper_idle :
  assert property (@(posedge clk_i) !rst_ni || busy_q || (!inv_s2 && !inv_s3 &&
      !alp_l2_slice.u_inv.reads_left_q));

  // Way entries match their record, live in their own set, and reads return the RAM
  for (genvar way = 0; way < Ways; way++) begin : gen_way_helpers
    logic [RamWidth-1:0] stored[Sets];

    for (genvar set = 0; set < Sets; set++) begin : gen_set
      entry_t shadow;
      vpn_t gpa;
      logic wide;
      way_filter_t filter;
      set_index_t home;
      logic forwarded;

      assign shadow = shadow_q[set][way];
      assign gpa = gpa_q[set][way];
      assign wide = wide_q[set][way];
      assign filter = filter_of(shadow, gpa, wide);
      assign home = set_of(vpn_t'(shadow.vpn), shadow.vmid) & SetMask;
      assign stored[set] = alp_l2_slice.u_ways.gen_way[way].u_ram.gen_flops.mem_q[set];

      l2_way_helper_stored :
      assert property (@(posedge clk_i) !rst_ni || !valid_i[set][way] ||
          (stored[set] == {shadow.vpn[L2SetIndexWidth-1:SetBits], way_of(
          shadow
      )} && alp_l2_slice.u_ways.filter_q[set][way] == filter && home == set_index_t'(set) &&
          (regime_virtual(
          shadow.regime
      ) || shadow.vmid == '0) &&
          (shadow.regime != REGIME_GONLY || (gpa == vpn_t'(shadow.vpn) && wide ==
                                             (shadow.leaf_size == SIZE_512G))) && shadow.size inside
          {SIZE_4K, SIZE_64K} && shadow.leaf_size >= shadow.size && shadow.leaf_size <= SIZE_512G));

      // Set reads of an operation reach every covered entry that the flash clear left
      logic unread;
      assign unread = alp_l2_slice.u_inv.reads_left_q && (alp_l2_slice.u_inv.sweep_q ?
          alp_l2_slice.u_inv.sweep_set_q <= set_index_t'(set) :
          (inv_set_of(
          inv_i
      ) & SetMask) == set_index_t'(set));

      l2_way_helper_sweep :
      assert property (@(posedge clk_i) !rst_ni || !busy_q || !pending[set][way] ||
          unread || (inv_s2 && alp_l2_slice.s2_set_q == set_index_t'(set)) ||
          (inv_s3 && alp_l2_slice.s3_set_q == set_index_t'(set)));

      assign forwarded = alp_l2_slice.s3_forward_valid_q && !alp_l2_slice.s3_forward_super_q &&
          alp_l2_slice.s3_forward_way_q == way;

      l2_way_helper_forward :
      assert property (@(posedge clk_i) !rst_ni || !busy_q || !forwarded ||
          alp_l2_slice.s3_set_q != set_index_t'(set) || !pending[set][way]);

      l2_way_helper_s3_data :
      assert property (@(posedge clk_i) !rst_ni || !alp_l2_slice.s3_valid_q ||
          alp_l2_slice.s3_set_q != set_index_t'(set) || !valid_i[set][way] || forwarded ||
          alp_l2_slice.u_ways.gen_way[way].u_ram.rdata_o == stored[set]);

      l2_way_helper_s2_data :
      assert property (@(posedge clk_i) !rst_ni || !alp_l2_slice.s2_valid_q ||
          alp_l2_slice.s2_set_q != set_index_t'(set) ||
          alp_l2_slice.u_ways.gen_way[way].u_ram.array_rdata == stored[set]);
    end

    l2_way_helper_read_pipe :
    assert property (@(posedge clk_i) !rst_ni ||
        (alp_l2_slice.u_ways.gen_way[way].u_ram.read_q == alp_l2_slice.s2_valid_q &&
         alp_l2_slice.u_ways.gen_way[way].u_ram.rvalid_o == alp_l2_slice.s3_valid_q));
  end

  l2_way_helper_rows :
  assert property (@(posedge clk_i) !rst_ni ||
      ((alp_l2_slice.s2_set_q & ~SetMask) == '0 && (alp_l2_slice.s3_set_q & ~SetMask) == '0));

  l2_way_helper_sweep_range :
  assert property (@(posedge clk_i) !rst_ni || !busy_q ||
      (alp_l2_slice.u_inv.sweep_q == (inv_read_of(
      inv_i
  ) == INV_READ_SWEEP) && (!alp_l2_slice.u_inv.reads_left_q || !alp_l2_slice.u_inv.sweep_q ||
                           alp_l2_slice.u_inv.sweep_set_q < set_index_t'(Sets))));

  // Follow one operation, picked by the harness at its flash clear, through the next
  // acknowledgments. Items older than it are too old for the receipt check by the fifth.
  localparam int unsigned History = Cfg.InvHistory + 1;
  localparam logic [3:0] SinceLimit = 4'd15;

  logic       followed_q;
  logic       followed_acked_q;
  inv_t       followed_op_q;
  logic [3:0] since_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      followed_q <= 1'b0;
      followed_acked_q <= 1'b0;
      since_q <= '0;
    end else begin
      if (flash_i && !followed_q && alp_l2_way_fv.follow_i) followed_q <= 1'b1;
      if (followed_q && inv_ack_i) begin
        if (!followed_acked_q) followed_acked_q <= 1'b1;
        else if (since_q != SinceLimit) since_q <= since_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (flash_i && !followed_q) followed_op_q <= inv_i;
  end

  logic   followed_live;
  logic   followed_older;
  logic   followed_covers_install;
  logic   followed_covers_held;
  epoch_t followed_gap;

  assign followed_live = followed_q && since_q != SinceLimit;
  assign followed_older = alp_epoch_after(followed_op_q.epoch, item_epoch_i);
  assign followed_covers_install = covers(followed_op_q, entry_i, gpa_vpn_i, g_leaf_512g_i);
  assign followed_covers_held = held_leaf && covers(
      followed_op_q, held_entry, gpa_vpn_i, g_leaf_512g_i
  );
  assign followed_gap = alp_l2_slice.epoch_i + epoch_t'(acked_i && inv_valid_i) -
      followed_op_q.epoch;

  l2_receipt_after_no_old_install :
  assert property (@(posedge clk_i) !rst_ni || !followed_live || since_q > 4'd8 || !commit ||
      !followed_older || !followed_covers_install);

  l2_receipt_after_helper_live :
  assert property (@(posedge clk_i) !rst_ni || (followed_acked_q ? followed_q :
      (since_q == '0 && (!followed_q || (busy_q && inv_valid_i && inv_i == followed_op_q)))));

  l2_receipt_after_helper_history :
  assert property (@(posedge clk_i) !rst_ni || !followed_acked_q || since_q >= 4'(History) ||
      (alp_l2_slice.u_inv.hist_valid_q[since_q] &&
       alp_l2_slice.u_inv.hist_q[since_q] == followed_op_q));

  l2_receipt_after_helper_gap :
  assert property (@(posedge clk_i) !rst_ni || !followed_acked_q || !followed_live ||
      (followed_gap == epoch_t'(since_q) && !(busy_q && inv_i == followed_op_q)));

  l2_receipt_after_helper_stale :
  assert property (@(posedge clk_i) !rst_ni || !followed_live || !holding || !followed_older ||
      !followed_covers_held || alp_l2_slice.u_fill.stale);

  l2_receipt_no_old_install :
  assert property (@(posedge clk_i) !rst_ni || !old_install);

  l2_receipt_no_install_in_flash :
  assert property (@(posedge clk_i) !rst_ni || !(flash_i && commit));

  l2_way_cleared :
  assert property (@(posedge clk_i) !rst_ni || !done || !any_pending);
`else
  // No item older than an operation that covers it installs once the operation has started
  alp_l2_receipt_no_old_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni) window && commit |->
      !(item_older && install_covered));

  // Keep the last operations that started, newest first
  localparam int unsigned Followed = 8;

  logic started_valid_q [Followed];
  inv_t started_q       [Followed];
  logic old_for_started;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < Followed; slot++) started_valid_q[slot] <= 1'b0;
    end else if (flash_i) begin
      started_valid_q[0] <= 1'b1;
      for (int unsigned slot = 1; slot < Followed; slot++) begin
        started_valid_q[slot] <= started_valid_q[slot-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (flash_i) begin
      started_q[0] <= inv_i;
      for (int unsigned slot = 1; slot < Followed; slot++) started_q[slot] <= started_q[slot-1];
    end
  end

  always_comb begin
    old_for_started = 1'b0;
    for (int unsigned slot = 0; slot < Followed; slot++) begin
      if (started_valid_q[slot] && alp_epoch_after(
              started_q[slot].epoch, item_epoch_i
          ) && covers(
              started_q[slot], entry_i, gpa_vpn_i, g_leaf_512g_i
          )) begin
        old_for_started = 1'b1;
      end
    end
  end

  // No item older than one of the last operations that covers it installs, after they leave
  alp_l2_receipt_after_no_old_install :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commit |-> !old_for_started);

  // Nothing installs in the flash cycle
  alp_l2_receipt_no_install_in_flash :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flash_i |-> !commit);

  // Nothing the operation covers is left from before it at the acknowledgment
  alp_l2_way_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> !any_pending);
`endif

endmodule
