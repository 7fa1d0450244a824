// L2 walk fill install and answer
module alp_l2_fill
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type entry_t = alp_pkg::entry_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type way_entry_t = alp_pkg::way_entry_t,
    localparam int unsigned Entries = Cfg.SliceMissEntries,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned History = Cfg.InvHistory + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk result
    input  logic      wfill_valid_i,
    input  walk_rsp_t wfill_i,
    output logic      wfill_ready_o,

    // Miss entries
    input  logic           entry_valid_i [Entries],
    input  lookup_key_t    entry_key_i   [Entries],
    input  l1_miss_mask_t  waiters_i     [Entries][NumCores],
    output logic           close_o,
    output slice_miss_id_t close_index_o,
    output logic           rewalk_o,
    output slice_miss_id_t rewalk_index_o,
    output logic           free_o,
    output slice_miss_id_t free_index_o,

    // Invalidation state
    input logic   inv_valid_i,
    input inv_t   inv_i,
    input logic   inv_ack_i,
    input epoch_t epoch_i,
    input epoch_t applied_epoch_i,
    input logic   hist_valid_i   [History],
    input inv_t   hist_i         [History],

    // Install through the pipeline
    output logic          install_req_o,
    input  logic          install_grant_i,
    input  logic          install_s3_i,
    output logic          install_abort_o,
    output lookup_key_t   install_key_o,
    output logic          install_global_o,
    output set_index_t    install_set_o,
    output logic          install_super_o,
    output entry_t        install_entry_o,
    output way_entry_t    install_way_o,
    output way_filter_t   install_filter_o,
    output guest_region_t install_guest_region_o,

    // Answer on the fill links
    output logic     send_want_o[NumCores],
    input  logic     send_push_i[NumCores],
    output l1_fill_t send_fill_o[NumCores]
);

  typedef enum logic [2:0] {
    HoldIdle,
    HoldCheck,
    HoldRead,
    HoldFlight,
    HoldClose,
    HoldSend
  } hold_state_e;

  hold_state_e state_q;
  // The walker's copy of the page and slice are checked only
  /* verilator lint_off UNUSEDSIGNAL */
  walk_rsp_t rsp_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stale_q;
  epoch_t epoch_q;
  logic [NumCores-1:0] sent_q;

  slice_miss_id_t index;
  lookup_key_t key_q;
  lookup_key_t key;
  logic fault;
  transit_item_t item;

  assign index = rsp_q.miss_id;
  assign key = key_q;
  assign fault = rsp_q.fill.fault.kind != FAULT_NONE;
  assign item.key = key;
  assign item.global_page = fault || rsp_q.fill.entry.global_page;
  assign item.has_leaf = !fault;
  assign item.ppn = rsp_q.fill.entry.ppn;
  assign item.size = rsp_q.fill.entry.size;
  assign item.leaf_size = rsp_q.fill.entry.leaf_size;

  // Check receipt against the history and the operation in progress
  logic drop;

  always_comb begin
    logic newer;
    drop = epoch_too_old(epoch_i, rsp_q.fill.epoch, Cfg.InvHistory);
    for (int unsigned slot = 0; slot < History; slot++) begin
      newer = hist_valid_i[slot] && alp_epoch_after(hist_i[slot].epoch, rsp_q.fill.epoch);
      if (newer && inv_overlaps_item(hist_i[slot], item)) drop = 1'b1;
    end
    newer = inv_valid_i && alp_epoch_after(inv_i.epoch, rsp_q.fill.epoch);
    if (newer && inv_overlaps_item(inv_i, item)) drop = 1'b1;
  end

  // Mark the held fill stale under an overlapping operation
  logic newer_now;
  logic hit_now;
  logic stale;

  assign newer_now = inv_valid_i && alp_epoch_after(inv_i.epoch, epoch_q);
  assign hit_now = newer_now && inv_overlaps_item(inv_i, item);
  assign stale = stale_q || hit_now;

  // An arrival one ahead has met the operation in progress at its last holder
  logic arrival_ahead;
  assign arrival_ahead = alp_epoch_after(rsp_q.fill.epoch, applied_epoch_i);

  // Build the answer of each core
  logic all_sent;

  always_comb begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      send_want_o[core] = state_q == HoldSend && waiters_i[index][core] != '0 && !sent_q[core];
      send_fill_o[core].waiters = waiters_i[index][core];
      send_fill_o[core].fill = rsp_q.fill;
      send_fill_o[core].fill.epoch = epoch_q;
    end
  end

  always_comb begin
    all_sent = 1'b1;
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (send_want_o[core] && !send_push_i[core]) all_sent = 1'b0;
    end
  end

  // Step through check, install and answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HoldIdle;
      stale_q <= 1'b0;
      epoch_q <= '0;
      sent_q  <= '0;
    end else begin
      case (state_q)
        HoldIdle: begin
          if (wfill_valid_i) state_q <= HoldCheck;
          stale_q <= 1'b0;
          sent_q  <= '0;
        end
        HoldCheck: begin
          epoch_q <= arrival_ahead ? rsp_q.fill.epoch : applied_epoch_i;
          if (drop) state_q <= HoldIdle;
          else if (fault) state_q <= HoldClose;
          else state_q <= HoldRead;
        end
        HoldRead: begin
          if (install_grant_i) state_q <= HoldFlight;
        end
        HoldFlight: begin
          if (install_s3_i) state_q <= stale ? HoldIdle : HoldClose;
        end
        HoldClose: state_q <= HoldSend;
        HoldSend: begin
          for (int unsigned core = 0; core < NumCores; core++) begin
            if (send_push_i[core]) sent_q[core] <= 1'b1;
          end
          if (all_sent) state_q <= HoldIdle;
        end
        default:   state_q <= HoldIdle;
      endcase

      // Refresh at the acknowledgment, or mark stale
      if (!(state_q inside {HoldIdle, HoldCheck})) begin
        if (hit_now) stale_q <= 1'b1;
        else if (inv_ack_i && !stale && alp_epoch_after(inv_i.epoch, epoch_q)) begin
          epoch_q <= inv_i.epoch;
        end
      end
    end
  end

  // Take the result and its miss entry's key, which stays the same while the entry waits
  always_ff @(posedge clk_i) begin
    if (state_q == HoldIdle && wfill_valid_i) begin
      rsp_q <= wfill_i;
      key_q <= entry_key_i[wfill_i.miss_id];
    end
  end

  assign wfill_ready_o = rst_ni && state_q == HoldIdle;

  // Update the miss entry
  assign close_o = (state_q == HoldCheck && !drop && fault) ||
      (state_q == HoldFlight && install_s3_i && !stale);
  assign close_index_o = index;
  assign rewalk_o = (state_q == HoldCheck && drop) ||
      (state_q == HoldFlight && install_s3_i && stale);
  assign rewalk_index_o = index;
  assign free_o = state_q == HoldSend && all_sent;
  assign free_index_o = index;

  // Form the install data
  assign install_req_o = state_q == HoldRead;
  assign install_abort_o = stale;
  assign install_key_o = key;
  assign install_global_o = rsp_q.fill.entry.global_page;
  assign install_set_o = set_of(key.vpn, key.vmid);
  assign install_super_o = rsp_q.fill.entry.size inside {SIZE_2M, SIZE_1G};
  assign install_entry_o = rsp_q.fill.entry;
  assign install_way_o = way_of(rsp_q.fill.entry);
  assign install_filter_o = filter_of(rsp_q.fill.entry, rsp_q.fill.gpa_vpn, rsp_q.fill.g_leaf_512g);
  assign install_guest_region_o = guest_region_of(rsp_q.fill.gpa_vpn, rsp_q.fill.g_leaf_512g);

`ifndef SYNTHESIS
  alp_l2_fill_for_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != HoldIdle |-> entry_valid_i[index] && 32'(index) < Entries);

  alp_l2_fill_key_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q != HoldIdle |-> key_q == entry_key_i[index]);

  alp_l2_fill_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == HoldCheck |-> rsp_q.vpn == key.vpn);

  alp_l2_fill_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == HoldCheck && !fault |->
      rsp_q.fill.entry.regime == key.regime &&
      (key.regime == REGIME_BARE || rsp_q.fill.entry.vpn == key.vpn[EntryVpnWidth-1:0]));

  alp_l2_fill_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_grant_i |-> install_req_o);

  alp_l2_fill_s3 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_s3_i |-> state_q == HoldFlight);

  // Each L1 miss waits on one entry, once. The bits of a core that the answered entry has
  // already served are left out, because that core may send the same miss again meanwhile.
  for (genvar core = 0; core < NumCores; core++) begin : gen_held_once
    for (genvar bit_index = 0; bit_index < L1MissMaskWidth; bit_index++) begin : gen_bit
      logic [Entries-1:0] holders;
      for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
        logic served;
        assign served = state_q == HoldSend && index == slice_miss_id_t'(entry) && sent_q[core];
        assign holders[entry] = entry_valid_i[entry] && waiters_i[entry][core][bit_index] &&
            !served;
      end
      alp_l2_fill_held_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(holders));
    end
  end

  for (genvar core = 0; core < NumCores; core++) begin : gen_push
    alp_l2_fill_push_wanted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        send_push_i[core] |-> send_want_o[core]);
  end
`endif

endmodule
