// L1 receipt check proof harness
module alp_l1_epoch_fv
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type l1_item_key_t = alp_l1_pkg::l1_item_key_t,
    parameter int unsigned ItemWindow = 127
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input logic         inv_valid_i,
    input inv_t         inv_i,
    input epoch_t       epoch_i,
    input l1_item_key_t check_item_i,
    input epoch_t       check_epoch_i,
    input logic         track_i
);

  localparam alp_cfg_t FvCfg = alp_fv_pkg::proof_cfg(Cfg, 2);
  localparam core_id_t CoreId = core_id_t'(1);
  localparam int unsigned HistoryDepth = FvCfg.InvHistory + 1;
  localparam int unsigned LargestTlb =
      (FvCfg.DtlbEntries > FvCfg.ItlbEntries) ? FvCfg.DtlbEntries : FvCfg.ItlbEntries;
  localparam int unsigned SweepCycles = (LargestTlb + CoverLanes - 1) / CoverLanes;
  localparam int unsigned AckPhase = SweepCycles + 2;
  localparam int unsigned PhaseLimit = 15;

  logic         inv_ack;
  logic         inv_hold;
  logic         inv_cancel;
  logic         inv_apply;
  logic         inv_sweep;
  cover_group_t inv_group;
  inv_t         inv_op;
  ppn_t         inv_block;
  epoch_t       stamp;
  logic         check_current;

  alp_l1_epoch #(
      .Cfg   (FvCfg),
      .CoreId(CoreId)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .inv_valid_i    (inv_valid_i),
      .inv_i          (inv_i),
      .inv_ack_o      (inv_ack),
      .epoch_i        (epoch_i),
      .inv_hold_o     (inv_hold),
      .inv_cancel_o   (inv_cancel),
      .inv_apply_o    (inv_apply),
      .inv_sweep_o    (inv_sweep),
      .inv_group_o    (inv_group),
      .inv_op_o       (inv_op),
      .inv_block_o    (inv_block),
      .stamp_o        (stamp),
      .check_item_i   (check_item_i),
      .check_epoch_i  (check_epoch_i),
      .check_current_o(check_current)
  );

  alp_l1_epoch_props #(
      .Cfg   (FvCfg),
      .CoreId(CoreId)
  ) u_props (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .inv_valid_i    (inv_valid_i),
      .inv_i          (inv_i),
      .epoch_i        (epoch_i),
      .check_item_i   (check_item_i),
      .check_epoch_i  (check_epoch_i),
      .check_current_i(check_current),
      .track_i        (track_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Channel: one operation at a time, stable until it leaves, numbered one past the
  // epoch counter, which moves in the cycle the operation leaves
  logic   valid_q;
  inv_t   inv_q;
  epoch_t epoch_q;
  logic   acked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      acked_q <= 1'b0;
    end else begin
      valid_q <= inv_valid_i;
      acked_q <= inv_valid_i && (acked_q || inv_ack);
    end
    inv_q   <= inv_i;
    epoch_q <= epoch_i;
  end

  assume_inv_stable :
  assume property (@(posedge clk_i) !(valid_q && inv_valid_i) || inv_i == inv_q);
  assume_inv_held :
  assume property (@(posedge clk_i) !valid_q || acked_q || inv_valid_i);
  assume_inv_number :
  assume property (@(posedge clk_i) !inv_valid_i || valid_q || inv_i.epoch == epoch_i + 1'b1);
  assume_epoch_step :
  assume property (@(posedge clk_i)
      !started_q || !rst_ni || epoch_i == epoch_q + epoch_t'(valid_q && !inv_valid_i));

  // Items trail the counter by at most the window, or lead it by one
  epoch_t item_lag;
  assign item_lag = epoch_i - check_epoch_i + 1'b1;

  assume_item_window :
  assume property (@(posedge clk_i) item_lag <= epoch_t'(ItemWindow + 1));

  // Count the cycles since the last operation started
  logic [3:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) phase_q <= 4'(PhaseLimit);
    else if (inv_valid_i && !valid_q) phase_q <= 4'd1;
    else if (phase_q != 4'(PhaseLimit)) phase_q <= phase_q + 1'b1;
  end

  // Helper invariants for induction
  logic seen_matches;
  logic sweep_matches;
  logic block_holds;
  logic history_holds;
  logic epoch_matches;
  logic count_matches;

  assign seen_matches = dut.seen_q == valid_q && u_props.valid_q == valid_q;
  assign sweep_matches = phase_q != '0 && dut.second_q == (phase_q == 4'd1) &&
      dut.sweep_q == (phase_q >= 4'd2 && phase_q < 4'(AckPhase)) &&
      (!dut.sweep_q || int'(dut.group_q) == int'(phase_q) - 2) &&
      dut.ack_q == (phase_q == 4'(AckPhase)) &&
      (int'(phase_q) > AckPhase || (valid_q && !acked_q));
  always_comb begin
    block_holds = 1'b1;
    for (int unsigned index = 0; index < HistoryDepth; index++) begin
      if (dut.history_q[index].block != '0 && dut.history_q[index].block != alp_l1_block_mask(
              dut.history_q[index].op.hpa_first, dut.history_q[index].op.hpa_last
          )) begin
        block_holds = 1'b0;
      end
    end
  end

  always_comb begin
    history_holds = 1'b1;
    for (int unsigned index = 0; index < HistoryDepth; index++) begin
      if (u_props.tracked_q && int'(u_props.starts_q) == index + 1) begin
        history_holds = dut.history_q[index].valid && dut.history_q[index].op == u_props.op_q &&
            dut.history_q[index].applies == u_props.reaches(u_props.op_q);
      end
    end
  end

  assign epoch_matches = !u_props.tracked_q ||
      u_props.completed == epoch_t'(1 << (EpochWidth - 1)) ||
      epoch_i == u_props.op_q.epoch - 1'b1 + u_props.completed;
  always_comb begin
    if (!u_props.tracked_q) begin
      count_matches = 1'b1;
    end else if (u_props.starts_q == '1) begin
      count_matches = int'(u_props.completed) + 1 >= int'(u_props.starts_q) &&
          int'(u_props.completed_q) <= (1 << (EpochWidth - 1));
    end else begin
      count_matches = u_props.starts_q != '0 &&
          int'(u_props.completed) + ((inv_valid_i && valid_q) ? 1 : 0) == int'(u_props.starts_q);
    end
  end

  helper_seen :
  assert property (@(posedge clk_i) !rst_ni || !started_q || seen_matches);
  helper_sweep :
  assert property (@(posedge clk_i) !rst_ni || !started_q || sweep_matches);
  helper_block :
  assert property (@(posedge clk_i) !rst_ni || block_holds);
  helper_history :
  assert property (@(posedge clk_i) !rst_ni || history_holds);
  helper_epoch :
  assert property (@(posedge clk_i) !rst_ni || epoch_matches);
  helper_count :
  assert property (@(posedge clk_i) !rst_ni || count_matches);

endmodule
