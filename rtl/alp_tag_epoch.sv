// Tag engine invalidation target
module alp_tag_epoch
  import alp_pkg::*;
  import alp_tag_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    localparam int unsigned HistoryDepth = Cfg.InvHistory + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Invalidation channel
    input  logic   inv_valid_i,
    input  inv_t   inv_i,
    output logic   inv_ack_o,
    input  epoch_t epoch_i,

    // Operation state for the holders
    output logic          first_o,
    output logic          apply_o,
    output fence_record_t record_o,
    output epoch_t        done_o,

    // Receipt check of an arriving item
    input  item_key_t check_key_i,
    input  epoch_t    check_epoch_i,
    output logic      check_current_o
);

  logic seen_q;
  logic ack_q;
  logic history_valid_q[HistoryDepth];
  fence_record_t history_q[HistoryDepth];
  logic [HistoryDepth:0] history_hit;
  logic too_old;

  // Apply in the first cycle and acknowledge in the next
  assign first_o = inv_valid_i && !seen_q;
  assign apply_o = ack_q;
  assign inv_ack_o = ack_q;
  assign record_o = fence_record_of(inv_i);
  assign done_o = (inv_valid_i && seen_q) ? inv_i.epoch : epoch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      ack_q  <= 1'b0;
    end else begin
      seen_q <= inv_valid_i;
      ack_q  <= first_o;
    end
  end

  // Record every operation from its first cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < HistoryDepth; index++) begin
        history_valid_q[index] <= 1'b0;
      end
    end else if (first_o) begin
      history_valid_q[0] <= 1'b1;
      for (int unsigned index = 1; index < HistoryDepth; index++) begin
        history_valid_q[index] <= history_valid_q[index-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (first_o) begin
      history_q[0] <= record_o;
      for (int unsigned index = 1; index < HistoryDepth; index++) begin
        history_q[index] <= history_q[index-1];
      end
    end
  end

  // Drop an item that a newer overlapping operation may have missed
  // The operation in its first cycle is not recorded yet, so it is compared
  // straight from the channel.
  always_comb begin
    for (int unsigned index = 0; index < HistoryDepth; index++) begin
      history_hit[index] = history_valid_q[index] && alp_epoch_after(
          history_q[index].epoch, check_epoch_i) && fence_overlaps(history_q[index], check_key_i);
    end
    history_hit[HistoryDepth] = first_o && alp_epoch_after(record_o.epoch, check_epoch_i) &&
        fence_overlaps(record_o, check_key_i);
    too_old = done_o - check_epoch_i > epoch_t'(Cfg.InvHistory) && done_o - check_epoch_i != '1;
    check_current_o = history_hit == '0 && !too_old;
  end

  // Fields the target has no use for
  logic unused_inv;
  assign unused_inv = ^{inv_i.global_op, inv_i.core, inv_i.hpa_first, inv_i.hpa_last,
                        inv_i.vpn[FenceRegionShift-1:0]};

`ifndef SYNTHESIS
  alp_tag_epoch_ack_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ack_o |=> !inv_ack_o);

  alp_tag_epoch_ack_in_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ack_o |-> inv_valid_i);

  alp_tag_epoch_operation_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_valid_i && seen_q |-> $stable(inv_i));

  alp_tag_epoch_operation_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_o |-> inv_i.epoch == epoch_i + 1'b1);
`endif

endmodule
