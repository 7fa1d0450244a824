// L2 slice cover points
module alp_cover_slice
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter int unsigned NumCores = Cfg.NumCores
) (
    input logic clk_i,
    input logic rst_ni,
    input ctrl_t ctrl_i,
    input logic fill_valid_i[NumCores],
    input logic fill_ready_i[NumCores],
    input logic walk_valid_i,
    input logic walk_ready_i,
    input logic wfill_valid_i,
    input logic wfill_ready_i,
    input logic inv_valid_i,
    input inv_t inv_i,
    input logic hit_i,
    input logic s4_valid_i,
    input logic [Cfg.SliceMissEntries-1:0] s4_match_i,
    input logic entry_valid_i[Cfg.SliceMissEntries],
    input logic park_valid_i,
    input logic inv_busy_i,
    input logic inv_flash_i,
    input logic super_fill_i,
    input logic [Cfg.SuperEntries-1:0] super_valid_i
);

  logic fill_stalled;
  logic entries_full;

  always_comb begin
    fill_stalled = 1'b0;
    for (int core = 0; core < NumCores; core++) begin
      if (fill_valid_i[core] && !fill_ready_i[core]) fill_stalled = 1'b1;
    end
    entries_full = 1'b1;
    for (int entry = 0; entry < Cfg.SliceMissEntries; entry++) begin
      if (!entry_valid_i[entry]) entries_full = 1'b0;
    end
  end

  // Merges and resources
  cp_slice_merge : cover property (@(posedge clk_i) disable iff (!rst_ni)
    s4_valid_i && s4_match_i != '0);
  cp_slice_merge_private_ids : cover property (@(posedge clk_i) disable iff (!rst_ni)
    s4_valid_i && s4_match_i != '0 && !ctrl_i.shared_ids);
  cp_slice_miss_entries_full : cover property (@(posedge clk_i) disable iff (!rst_ni)
    entries_full);
  cp_slice_park : cover property (@(posedge clk_i) disable iff (!rst_ni) park_valid_i);
  cp_slice_fill_link_stalled : cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill_stalled);
  cp_slice_walk_port_stalled : cover property (@(posedge clk_i) disable iff (!rst_ni)
    walk_valid_i && !walk_ready_i);
  cp_slice_super_replace : cover property (@(posedge clk_i) disable iff (!rst_ni)
    super_fill_i && super_valid_i == '1);

  // Invalidations at the slice
  cp_slice_sfence : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && inv_i.op == INV_SFENCE_VMA);
  cp_slice_hfence_vvma : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && inv_i.op == INV_HFENCE_VVMA);
  cp_slice_hfence_gvma : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && inv_i.op == INV_HFENCE_GVMA);
  cp_slice_tag_policy : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && inv_i.op == INV_TAG_POLICY);
  cp_slice_flash_clear : cover property (@(posedge clk_i) disable iff (!rst_ni) inv_flash_i);

  // Review cases
  cp_r6_fill_during_operation : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_busy_i && wfill_valid_i && wfill_ready_i);
  cp_r8_l2_hit : cover property (@(posedge clk_i) disable iff (!rst_ni) hit_i);
  cp_r9_gvma_address : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && inv_i.op == INV_HFENCE_GVMA && inv_i.addr_valid);
  cp_r11_sweep_with_hits : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_busy_i && inv_i.op == INV_TAG_POLICY && hit_i);

endmodule

bind alp_l2_slice alp_cover_slice #(
    .Cfg     (Cfg),
    .NumCores(NumCores)
) u_cover_slice (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .ctrl_i       (ctrl_i),
    .fill_valid_i (fill_valid_o),
    .fill_ready_i (fill_ready_i),
    .walk_valid_i (walk_valid_o),
    .walk_ready_i (walk_ready_i),
    .wfill_valid_i(wfill_valid_i),
    .wfill_ready_i(wfill_ready_o),
    .inv_valid_i  (inv_valid_i),
    .inv_i        (inv_i),
    .hit_i        (hit_o),
    .s4_valid_i   (s4_valid_q),
    .s4_match_i   (s4_match_q),
    .entry_valid_i(entry_valid),
    .park_valid_i (park_valid),
    .inv_busy_i   (inv_busy),
    .inv_flash_i  (inv_flash),
    .super_fill_i (super_fill),
    .super_valid_i(super_valid)
);
