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
    parameter int unsigned Entries = 4,
    parameter int unsigned Ports = DtlbLookupPorts
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input logic        lookup_valid_i [Ports],
    input lookup_req_t lookup_i       [Ports],
    input logic        fill_valid_i,
    input entry_t      fill_i,
    input logic        install_valid_i,
    input entry_t      install_i,
    input logic        inv_apply_i,
    input inv_t        inv_i
);

  l1_answer_t answer[Ports];

  alp_l1_cam #(
      .Cfg    (Cfg),
      .Entries(Entries),
      .Ports  (Ports)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .lookup_valid_i (lookup_valid_i),
      .lookup_i       (lookup_i),
      .answer_o       (answer),
      .fill_valid_i   (fill_valid_i),
      .fill_i         (fill_i),
      .install_valid_i(install_valid_i),
      .install_i      (install_i),
      .inv_apply_i    (inv_apply_i),
      .inv_i          (inv_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // The TLB drops an install in the cycle an operation is applied
  assume_no_install_in_clear :
  assume property (@(posedge clk_i) !(install_valid_i && inv_apply_i));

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

  helper_keys :
  assert property (@(posedge clk_i) !rst_ni || keys_extended);

endmodule
