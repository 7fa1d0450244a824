// L2 slice fill epoch binding and helpers for proofs
module alp_l2_slice_epoch_helpers
  import alp_pkg::*;
#(
    parameter int unsigned MissEntries = 2,
    parameter int unsigned QueueDepth  = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Channel as the harness drives it
    input logic   inv_valid_i,
    input logic   inv_acked_i,
    input logic   inv_ack_i,
    input epoch_t inv_epoch_i,
    input epoch_t epoch_i,

    // Walk result at the slice's port
    input logic   result_valid_i,
    input epoch_t result_epoch_i,

    // Walk fill
    input logic                 hold_busy_i,
    input logic           [2:0] hold_state_i,
    input slice_miss_id_t       hold_index_i,
    input epoch_t               held_epoch_i,
    input epoch_t               send_epoch_i,
    input logic                 stale_i,
    input logic                 ahead_i,
    input logic                 install_in_s2_i,
    input logic                 install_in_s3_i,

    // Watched miss and the fills queued for its core
    input logic                     watch_fresh_i,
    input logic                     at_s2_i,
    input logic                     at_s3_i,
    input logic                     at_s4_i,
    input logic   [MissEntries-1:0] at_entry_i,
    input logic                     watch_core_i,
    input logic                     at_head_i,
    input logic   [ QueueDepth-2:0] at_tail_i,
    input epoch_t                   head_epoch_i
);

  localparam logic [2:0] HoldCheck = 3'd1;
  localparam logic [2:0] HoldRead = 3'd2;
  localparam logic [2:0] HoldFlight = 3'd3;
  localparam logic [2:0] HoldSend = 3'd5;

  logic calm;
  assign calm = !inv_valid_i;

  // Walk results trail the counter by at most 126 epochs or carry the operation in progress.
  // The 8-bit epochs compare modulo 256, and the design relies on no older result.
  logic result_in_window;

  always_comb begin
    epoch_t behind;
    behind = epoch_i - result_epoch_i;
    result_in_window = behind <= 8'd126 || (inv_valid_i && result_epoch_i == inv_epoch_i);
  end

  assume_result_epoch :
  assume property (@(posedge clk_i) !rst_ni || !result_valid_i || result_in_window);

  // Count the cycles since the channel was last busy
  logic [3:0] quiet_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || inv_valid_i) quiet_q <= '0;
    else if (quiet_q != '1) quiet_q <= quiet_q + 1'b1;
  end

  // Mark a result checked in the cycle of an acknowledgment. It keeps the epoch from before
  // the operation until the next acknowledgment refreshes it.
  logic late_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !hold_busy_i) late_q <= 1'b0;
    else if (hold_state_i == HoldCheck) late_q <= inv_ack_i && !ahead_i;
    else if (inv_ack_i) late_q <= 1'b0;
  end

  // A result under check is ahead of the counter only with the operation in progress
  helper_epoch_check :
  assert property (@(posedge clk_i) !rst_ni || hold_state_i != HoldCheck || !alp_epoch_after(
      held_epoch_i, epoch_i
  ) || (inv_valid_i && held_epoch_i == inv_epoch_i));

  // A checked result carries the counter, or the operation once acknowledged
  logic checked;
  logic epoch_ok;
  logic late_ok;

  assign checked = hold_busy_i && hold_state_i != HoldCheck && !stale_i;
  assign epoch_ok = calm ? send_epoch_i == epoch_i :
      inv_acked_i ? send_epoch_i == inv_epoch_i :
      (send_epoch_i == epoch_i || send_epoch_i == inv_epoch_i);
  assign late_ok = send_epoch_i == (inv_acked_i ? epoch_i : epoch_i - 1'b1) &&
      (hold_state_i != HoldRead || (inv_valid_i && inv_acked_i && !install_in_s2_i &&
                                    !install_in_s3_i)) &&
      (hold_state_i != HoldFlight ||
       (install_in_s2_i && (inv_valid_i || quiet_q == '0)) ||
       (install_in_s3_i && (inv_valid_i || quiet_q <= 4'd1)));

  helper_epoch_held :
  assert property (@(posedge clk_i) !rst_ni || !checked || (late_q ? late_ok : epoch_ok));

  helper_epoch_late :
  assert property (@(posedge clk_i) !rst_ni || !late_q || hold_state_i != HoldCheck);

  // The watched miss reaches each stage some cycles after it was popped
  helper_epoch_stage :
  assert property (@(posedge clk_i)
      !rst_ni || !calm || !watch_fresh_i ||
      ((!at_s2_i || quiet_q >= 4'd2) && (!at_s3_i || quiet_q >= 4'd3) &&
       (!at_s4_i || quiet_q >= 4'd4)));

  // A fresh watched miss waits only on a result that carries the counter or will walk again
  for (genvar entry = 0; entry < MissEntries; entry++) begin : gen_entry
    logic held;
    assign held = hold_busy_i && hold_index_i == slice_miss_id_t'(entry) &&
        hold_state_i != HoldCheck;

    helper_epoch_joined :
    assert property (@(posedge clk_i)
        !rst_ni || !calm || !watch_fresh_i || !at_entry_i[entry] || !held ||
        (!late_q && (!stale_i || hold_state_i inside {HoldRead, HoldFlight})));
  end

  // Reachability of a walk fill sent to a fresh watched miss after an operation
  logic [MissEntries-1:0] sending;

  for (genvar entry = 0; entry < MissEntries; entry++) begin : gen_sending
    assign sending[entry] = at_entry_i[entry] && hold_busy_i &&
        hold_index_i == slice_miss_id_t'(entry) && hold_state_i == HoldSend;
  end

  cover_fresh_walk_fill :
  cover property (@(posedge clk_i)
      rst_ni && calm && watch_fresh_i && sending != '0 && epoch_i != '0);

  // Fills queued for a fresh watched miss carry the counter
  logic [QueueDepth-2:0] tail_ok;

  for (genvar slot = 0; slot < QueueDepth - 1; slot++) begin : gen_tail
    epoch_t tail_epoch;
    assign tail_epoch = watch_core_i ? alp_l2_slice_fv.dut.gen_queue[1].u_queue.tail_q[slot].epoch :
        alp_l2_slice_fv.dut.gen_queue[0].u_queue.tail_q[slot].epoch;
    assign tail_ok[slot] = !at_tail_i[slot] || tail_epoch == epoch_i;
  end

  helper_epoch_queue :
  assert property (@(posedge clk_i)
      !rst_ni || !calm || !watch_fresh_i ||
      ((!at_head_i || head_epoch_i == epoch_i) && tail_ok == '1));

endmodule

bind alp_l2_slice alp_l2_slice_epoch_props #(
    .Cfg(Cfg)
) u_l2_slice_epoch_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_valid_i (req_valid_i),
    .req_i       (req_i),
    .req_pop_i   (req_pop_o),
    .fill_valid_i(fill_valid_o),
    .fill_i      (fill_o),
    .fill_ready_i(fill_ready_i),
    .inv_valid_i (inv_valid_i),
    .epoch_i     (epoch_i),
    .watch_core_i(alp_l2_slice_fv.watch_core_i),
    .watch_miss_i(alp_l2_slice_fv.watch_miss_i)
);

bind alp_l2_slice_fv alp_l2_slice_epoch_helpers #(
    .MissEntries(MissEntries),
    .QueueDepth (QueueDepth)
) u_epoch_helpers (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .inv_valid_i    (inv_valid_q),
    .inv_acked_i    (inv_acked_q),
    .inv_ack_i      (inv_ack),
    .inv_epoch_i    (inv_q.epoch),
    .epoch_i        (epoch_q),
    .result_valid_i (result_valid_q),
    .result_epoch_i (result_q.fill.epoch),
    .hold_busy_i    (hold_busy),
    .hold_state_i   (hold_state),
    .hold_index_i   (hold_index),
    .held_epoch_i   (dut.u_fill.rsp_q.fill.epoch),
    .send_epoch_i   (dut.u_fill.epoch_q),
    .stale_i        (dut.u_fill.stale_q),
    .ahead_i        (dut.u_fill.arrival_ahead),
    .install_in_s2_i(install_in_s2),
    .install_in_s3_i(install_in_s3),
    .watch_fresh_i  (dut.u_l2_slice_epoch_props.watch_fresh),
    .at_s2_i        (gen_watch_helpers[0].at_s2),
    .at_s3_i        (gen_watch_helpers[0].at_s3),
    .at_s4_i        (gen_watch_helpers[0].at_s4),
    .at_entry_i     (gen_watch_helpers[0].at_entry),
    .watch_core_i   (watch_core_i),
    .at_head_i      (gen_watch_helpers[0].at_head),
    .at_tail_i      (gen_watch_helpers[0].at_tail),
    .head_epoch_i   (gen_watch_helpers[0].head.fill.epoch)
);
