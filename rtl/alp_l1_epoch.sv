// L1 invalidation target and epoch history
module alp_l1_epoch
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter core_id_t CoreId = '0,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type l1_item_key_t = alp_l1_pkg::l1_item_key_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Invalidation channel
    input  logic   inv_valid_i,
    input  inv_t   inv_i,
    output logic   inv_ack_o,
    input  epoch_t epoch_i,

    // Operation state for the TLBs
    output logic         inv_hold_o,
    output logic         inv_cancel_o,
    output logic         inv_apply_o,
    output logic         inv_sweep_o,
    output cover_group_t inv_group_o,
    output inv_t         inv_op_o,
    output ppn_t         inv_block_o,
    output epoch_t       stamp_o,

    // Receipt check of an arriving fill
    input  l1_item_key_t check_item_i,
    input  epoch_t       check_epoch_i,
    output logic         check_current_o
);

  localparam int unsigned HistoryDepth = Cfg.InvHistory + 1;
  localparam int unsigned LargestTlb =
      (Cfg.DtlbEntries > Cfg.ItlbEntries) ? Cfg.DtlbEntries : Cfg.ItlbEntries;
  localparam int unsigned SweepCycles = (LargestTlb + CoverLanes - 1) / CoverLanes;

  typedef struct packed {
    logic valid;
    logic applies;
    inv_t op;
    ppn_t block;
  } history_t;

  logic seen_q;
  logic second_q;
  logic sweep_q;
  cover_group_t group_q;
  logic ack_q;
  logic first_cycle;
  logic applies;
  history_t history_q[HistoryDepth];
  logic [HistoryDepth-1:0] history_hit;
  epoch_t behind;
  logic too_old;

  assign applies = alp_l1_op_applies(inv_i, CoreId);
  assign first_cycle = inv_valid_i && !seen_q;

  // Record the operation in the first cycle and its block mask in the second, then clear
  // one group of CAM entries a cycle and acknowledge after the last. Installs are cancelled
  // in the first cycle and fills held back in the first two, so every fill is checked
  // against a complete history. A fill taken during the sweep does not overlap the
  // operation, so it may be installed over an entry that is not yet checked.
  assign inv_hold_o = first_cycle || second_q;
  assign inv_cancel_o = first_cycle && applies;
  assign inv_sweep_o = sweep_q && history_q[0].applies;
  assign inv_group_o = group_q;
  assign inv_apply_o = inv_sweep_o && group_q == '0;
  assign inv_op_o = history_q[0].op;
  assign inv_block_o = history_q[0].block;
  assign inv_ack_o = ack_q;
  assign stamp_o = (inv_valid_i && seen_q) ? inv_i.epoch : epoch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q   <= 1'b0;
      second_q <= 1'b0;
      sweep_q  <= 1'b0;
      group_q  <= '0;
      ack_q    <= 1'b0;
    end else begin
      seen_q   <= inv_valid_i;
      second_q <= first_cycle;
      ack_q    <= sweep_q && int'(group_q) == SweepCycles - 1;
      if (second_q) begin
        sweep_q <= 1'b1;
        group_q <= '0;
      end else if (sweep_q && int'(group_q) == SweepCycles - 1) begin
        sweep_q <= 1'b0;
      end else if (sweep_q) begin
        group_q <= group_q + 1'b1;
      end
    end
  end

  // Record every operation from its first cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < HistoryDepth; index++) begin
        history_q[index].valid <= 1'b0;
        history_q[index].applies <= 1'b0;
        history_q[index].op <= '0;
        history_q[index].block <= '0;
      end
    end else if (first_cycle) begin
      history_q[0].valid <= 1'b1;
      history_q[0].applies <= applies;
      history_q[0].op <= inv_i;
      history_q[0].block <= '0;
      for (int unsigned index = 1; index < HistoryDepth; index++) begin
        history_q[index] <= history_q[index-1];
      end
    end else if (second_q) begin
      history_q[0].block <= alp_l1_block_mask(history_q[0].op.hpa_first, history_q[0].op.hpa_last);
    end
  end

  // Drop an item that a newer overlapping operation may have missed. Fills are not
  // taken in the first two cycles of an operation, so the history alone holds it.
  always_comb begin
    for (int unsigned index = 0; index < HistoryDepth; index++) begin
      history_hit[index] = history_q[index].valid && history_q[index].applies &&
          alp_epoch_after(history_q[index].op.epoch, check_epoch_i) &&
          alp_l1_overlaps(history_q[index].op, check_item_i, history_q[index].block);
    end
    check_current_o = history_hit == '0 && !too_old;
  end

  // Drop anything further behind than the history, except an item one ahead
  // of the count, which a target finished before the controller did
  assign behind  = epoch_i - check_epoch_i;
  assign too_old = behind > epoch_t'(Cfg.InvHistory) && behind != '1;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ack_o |=> !inv_ack_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_valid_i && seen_q |-> $stable(inv_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ack_o |-> $past(inv_valid_i));
`endif

endmodule
