// L1 CAM proof harness
module alp_l1_cam_fv
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type entry_t = alp_pkg::entry_t,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type l1_answer_t = alp_l1_pkg::l1_answer_t,
    parameter int unsigned Entries = 17,
    parameter int unsigned Ports = DtlbLookupPorts
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input logic         lookup_valid_i  [Ports],
    input lookup_req_t  lookup_i        [Ports],
    input logic         fill_valid_i,
    input entry_t       fill_i,
    input logic         install_valid_i,
    input entry_t       install_i,
    input logic         install_cancel_i,
    input logic         inv_sweep_i,
    input cover_group_t inv_group_i,
    input inv_t         inv_i,
    input ppn_t         inv_block_i
);

  localparam int unsigned Lanes = (Entries < CoverLanes) ? Entries : CoverLanes;
  localparam int unsigned LastGroup = (Entries + Lanes - 1) / Lanes - 1;

  l1_answer_t answer[Ports];

  alp_l1_cam #(
      .Cfg    (Cfg),
      .Entries(Entries),
      .Ports  (Ports)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_valid_i  (lookup_valid_i),
      .lookup_i        (lookup_i),
      .answer_o        (answer),
      .fill_valid_i    (fill_valid_i),
      .fill_i          (fill_i),
      .install_valid_i (install_valid_i),
      .install_i       (install_i),
      .install_cancel_i(install_cancel_i),
      .inv_sweep_i     (inv_sweep_i),
      .inv_group_i     (inv_group_i),
      .inv_i           (inv_i),
      .inv_block_i     (inv_block_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Groups checked in order from zero, one operation with its block mask held throughout
  logic         sweep_q;
  cover_group_t group_q;
  inv_t         op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sweep_q <= 1'b0;
    else sweep_q <= inv_sweep_i && int'(inv_group_i) != LastGroup;
  end

  always_ff @(posedge clk_i) begin
    group_q <= inv_group_i;
    op_q    <= inv_i;
  end

  assume_sweep_next :
  assume property (@(posedge clk_i) !sweep_q || (inv_sweep_i && inv_group_i == group_q + 1'b1));
  assume_sweep_start :
  assume property (@(posedge clk_i) sweep_q || !inv_sweep_i || inv_group_i == '0);
  assume_sweep_op :
  assume property (@(posedge clk_i) !sweep_q || inv_i == op_q);
  assume_sweep_block :
  assume property (@(posedge clk_i) !inv_sweep_i || inv_block_i == alp_l1_block_mask(
      inv_i.hpa_first, inv_i.hpa_last
  ));

  // Helper invariant for induction: a translated entry keys on a zero-extended VPN
  logic keys_extended;

  always_comb begin
    keys_extended = 1'b1;
    for (int unsigned index = 0; index < Entries; index++) begin
      if (dut.valid_q[index] && dut.entry_q[index].regime != REGIME_BARE &&
          dut.entry_q[index].key_page[PpnWidth-1:EntryVpnWidth] != '0) begin
        keys_extended = 1'b0;
      end
    end
  end

  // Helper invariant for induction: checked groups hold nothing the operation covers,
  // apart from entries written since
  logic checked_clear;

  always_comb begin
    checked_clear = 1'b1;
    for (int unsigned index = 0; index < Entries; index++) begin
      if (inv_sweep_i && index / Lanes < int'(inv_group_i) && dut.u_l1_cam_props.pending[index]) begin
        checked_clear = 1'b0;
      end
    end
  end

  helper_keys :
  assert property (@(posedge clk_i) !rst_ni || keys_extended);
  helper_checked :
  assert property (@(posedge clk_i) !rst_ni || checked_clear);

endmodule
