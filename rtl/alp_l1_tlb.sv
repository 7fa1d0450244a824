// L1 TLB
module alp_l1_tlb
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter int unsigned Entries = Cfg.DtlbEntries,
    parameter int unsigned Ports = DtlbLookupPorts,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type entry_t = alp_pkg::entry_t,
    parameter type fill_t = alp_pkg::fill_t,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type l1_miss_key_t = alp_l1_pkg::l1_miss_key_t,
    parameter type l1_item_key_t = alp_l1_pkg::l1_item_key_t,
    parameter type l1_answer_t = alp_l1_pkg::l1_answer_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Stage 1 lookups
    input logic        lookup_valid_i[Ports],
    input lookup_req_t lookup_i      [Ports],

    // Stage 2 translations, from the CAM or a fill copy
    input  logic        replay_i[Ports],
    input  copy_index_t copy_i  [Ports],
    output l1_answer_t  answer_o[Ports],

    // Stage 2 merges
    input  logic         merge_valid_i  [Ports],
    input  l1_miss_key_t merge_key_i    [Ports],
    output logic         merge_hit_o    [Ports],
    output logic         merge_leaving_o[Ports],
    output miss_index_t  merge_index_o  [Ports],

    // Parked miss
    input  logic         park_valid_i,
    input  l1_miss_key_t park_key_i,
    output logic         park_done_o,
    output logic         park_leaving_o,
    output miss_index_t  park_index_o,

    // Request link
    output logic         send_valid_o[L1MissPerTlb],
    output l1_miss_key_t send_key_o  [L1MissPerTlb],
    input  logic         send_take_i [L1MissPerTlb],

    // Fills
    input  logic         [L1MissPerTlb-1:0] fill_mask_i,
    output l1_miss_key_t                    fill_key_o,
    input  logic                            fill_pop_i,
    input  logic                            fill_accept_i,
    input  fill_t                           fill_i,
    input  l1_item_key_t                    fill_item_i,
    output logic                            copy_ready_o,
    output copy_index_t                     fill_copy_o,
    input  logic         [   CopySlots-1:0] copy_busy_i,

    // Invalidation, qualified by this core
    input logic         inv_cancel_i,
    input logic         inv_apply_i,
    input logic         inv_sweep_i,
    input cover_group_t inv_group_i,
    input inv_t         inv_i,
    input ppn_t         inv_block_i,

    // A miss entry has waited StarveWaitCycles, and the hold that keeps new marks back
    output logic starving_o,
    input  logic starve_hold_i
);

  l1_answer_t cam_answer[Ports];
  l1_answer_t copy_answer[Ports];

  logic install_q;
  entry_t install_entry_q;
  logic install_cancel;

  alp_l1_cam #(
      .Cfg(Cfg),
      .Entries(Entries),
      .Ports(Ports),
      .lookup_req_t(lookup_req_t),
      .entry_t(entry_t),
      .inv_t(inv_t),
      .l1_answer_t(l1_answer_t)
  ) u_cam (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lookup_valid_i(lookup_valid_i),
      .lookup_i(lookup_i),
      .answer_o(cam_answer),
      .fill_valid_i(fill_pop_i && fill_mask_i != '0 && fill_i.fault.kind == FAULT_NONE),
      .fill_i(fill_i.entry),
      .install_valid_i(install_q),
      .install_i(install_entry_q),
      .install_cancel_i(install_cancel),
      .inv_sweep_i(inv_sweep_i),
      .inv_group_i(inv_group_i),
      .inv_i(inv_i),
      .inv_block_i(inv_block_i)
  );

  alp_l1_miss #(
      .Cfg(Cfg),
      .Ports(Ports),
      .fill_t(fill_t),
      .inv_t(inv_t),
      .l1_miss_key_t(l1_miss_key_t),
      .l1_item_key_t(l1_item_key_t),
      .l1_answer_t(l1_answer_t)
  ) u_miss (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .merge_valid_i(merge_valid_i),
      .merge_key_i(merge_key_i),
      .merge_hit_o(merge_hit_o),
      .merge_leaving_o(merge_leaving_o),
      .merge_index_o(merge_index_o),
      .park_valid_i(park_valid_i),
      .park_key_i(park_key_i),
      .park_done_o(park_done_o),
      .park_leaving_o(park_leaving_o),
      .park_index_o(park_index_o),
      .send_valid_o(send_valid_o),
      .send_key_o(send_key_o),
      .send_take_i(send_take_i),
      .fill_mask_i(fill_mask_i),
      .fill_key_o(fill_key_o),
      .fill_pop_i(fill_pop_i),
      .fill_accept_i(fill_accept_i),
      .fill_i(fill_i),
      .fill_item_i(fill_item_i),
      .copy_ready_o(copy_ready_o),
      .fill_copy_o(fill_copy_o),
      .copy_busy_i(copy_busy_i),
      .read_copy_i(copy_i),
      .read_answer_o(copy_answer),
      .inv_apply_i(inv_apply_i),
      .inv_i(inv_i),
      .inv_block_i(inv_block_i),
      .starving_o(starving_o),
      .starve_hold_i(starve_hold_i)
  );

  for (genvar port = 0; port < Ports; port++) begin : gen_answer
    assign answer_o[port] = replay_i[port] ? copy_answer[port] : cam_answer[port];
  end

  // Install a current fill one cycle after its receipt check
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      install_q <= 1'b0;
    end else begin
      install_q <= fill_pop_i && fill_accept_i && fill_mask_i != '0 &&
          fill_i.fault.kind == FAULT_NONE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fill_pop_i) install_entry_q <= fill_i.entry;
  end

  // Drop an install in the first cycle of an operation, which has not seen it
  assign install_cancel = inv_cancel_i;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_pop_i && fill_accept_i && fill_mask_i != '0 |-> copy_ready_o);
`endif

endmodule
