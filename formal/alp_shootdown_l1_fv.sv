// L1 invalidation target proof harness
module alp_shootdown_l1_fv
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter int unsigned TlbEntries = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input logic         inv_valid_i,
    input inv_t         inv_i,
    input epoch_t       epoch_i,
    input l1_item_key_t check_item_i,
    input epoch_t       check_epoch_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.DtlbEntries = TlbEntries;
    cfg.ItlbEntries = TlbEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();

  logic         inv_ack;
  logic         hold;
  logic         cancel;
  logic         apply;
  logic         sweep;
  cover_group_t group;
  inv_t         op;
  ppn_t         block;
  epoch_t       stamp;
  logic         check_current;

  alp_l1_epoch #(
      .Cfg   (FvCfg),
      .CoreId(core_id_t'(1))
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .inv_valid_i    (inv_valid_i),
      .inv_i          (inv_i),
      .inv_ack_o      (inv_ack),
      .epoch_i        (epoch_i),
      .inv_hold_o     (hold),
      .inv_cancel_o   (cancel),
      .inv_apply_o    (apply),
      .inv_sweep_o    (sweep),
      .inv_group_o    (group),
      .inv_op_o       (op),
      .inv_block_o    (block),
      .stamp_o        (stamp),
      .check_item_i   (check_item_i),
      .check_epoch_i  (check_epoch_i),
      .check_current_o(check_current)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Channel: stable while valid and held at least through the acknowledgment
  logic valid_q;
  logic acked_q;
  inv_t inv_q;

  assign valid_q = dut.u_l1_target_props.valid_q;
  assign acked_q = dut.u_l1_target_props.acked_q;

  always_ff @(posedge clk_i) inv_q <= inv_i;

  assume_inv_stable :
  assume property (@(posedge clk_i) !(valid_q && inv_valid_i) || inv_i == inv_q);
  assume_inv_held :
  assume property (@(posedge clk_i) !valid_q || acked_q || inv_valid_i);

  // Helper invariants for induction, tying the sweep to the port view
  logic pending;
  logic helper_flags;

  assign pending = dut.second_q || dut.sweep_q || dut.ack_q;
  assign helper_flags = dut.seen_q == valid_q &&
      (32'(dut.second_q) + 32'(dut.sweep_q) + 32'(dut.ack_q)) <= 1 &&
      (!pending || (valid_q && !acked_q)) && (!(valid_q && !acked_q) || pending);

  helper_l1_flags :
  assert property (@(posedge clk_i) !rst_ni || helper_flags);

endmodule
