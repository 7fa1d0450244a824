// Slice invalidation control proof harness
module alp_shootdown_l2_inv_fv
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input logic   inv_valid_i,
    input inv_t   inv_i,
    input epoch_t epoch_i,
    input logic   start_hold_i,
    input logic   read_grant_i,
    input logic   others_waiting_i,
    input logic   reads_in_flight_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.L2Sets = 4;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam int unsigned History = FvCfg.InvHistory + 1;

  logic       inv_ack;
  logic       flash;
  logic       read_valid;
  set_index_t read_set;
  logic       busy;
  epoch_t     applied_epoch;
  logic       hist_valid    [History];
  inv_t       hist          [History];

  alp_l2_inv #(
      .Cfg  (FvCfg),
      .inv_t(inv_t)
  ) dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .inv_valid_i      (inv_valid_i),
      .inv_i            (inv_i),
      .inv_ack_o        (inv_ack),
      .epoch_i          (epoch_i),
      .flash_o          (flash),
      .start_hold_i     (start_hold_i),
      .read_valid_o     (read_valid),
      .read_set_o       (read_set),
      .read_grant_i     (read_grant_i),
      .others_waiting_i (others_waiting_i),
      .reads_in_flight_i(reads_in_flight_i),
      .busy_o           (busy),
      .applied_epoch_o  (applied_epoch),
      .hist_valid_o     (hist_valid),
      .hist_o           (hist)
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

  assign valid_q = dut.u_slice_target_props.valid_q;
  assign acked_q = dut.u_slice_target_props.acked_q;

  always_ff @(posedge clk_i) inv_q <= inv_i;

  assume_inv_stable :
  assume property (@(posedge clk_i) !(valid_q && inv_valid_i) || inv_i == inv_q);
  assume_inv_held :
  assume property (@(posedge clk_i) !valid_q || acked_q || inv_valid_i);

  // Grants only for a presented read
  assume_grant :
  assume property (@(posedge clk_i) !read_grant_i || read_valid);

  // Helper invariants for induction, tying the unit's flags to the port view
  logic helper_flags;

  assign helper_flags = dut.u_slice_target_props.acked_q == dut.acked_q &&
      (!dut.busy_q || (dut.u_slice_target_props.valid_q && !dut.acked_q));

  helper_slice_flags :
  assert property (@(posedge clk_i) !rst_ni || helper_flags);

endmodule
