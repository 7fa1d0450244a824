// Tag-attribute engine cover points
module alp_cover_tag
  import alp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input ctrl_t ctrl_i,
    input logic walk_valid_i,
    input walk_rsp_t walk_i,
    input logic walk_ready_i,
    input logic fill_valid_i,
    input walk_rsp_t fill_i,
    input logic fill_ready_i,
    input logic mem_req_valid_i,
    input mem_req_t mem_req_i,
    input logic mem_req_ready_i,
    input logic inv_valid_i,
    input inv_t inv_i
);

  logic policy;
  logic fill;
  paddr_t summary_end;

  assign policy = inv_valid_i && inv_i.op == INV_TAG_POLICY;
  assign fill = fill_valid_i && fill_ready_i;
  assign summary_end = ctrl_i.tag_base + (paddr_t'(ctrl_i.tag_regions) << 3);

  cp_tag_uniform_fill : cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill && ctrl_i.tag_enable && fill_i.fill.fault.kind == FAULT_NONE &&
    fill_i.fill.entry.size != SIZE_4K);
  cp_tag_descriptor_read : cover property (@(posedge clk_i) disable iff (!rst_ni)
    mem_req_valid_i && mem_req_ready_i && mem_req_i.kind == MEM_TAG_READ &&
    (mem_req_i.paddr < ctrl_i.tag_base || mem_req_i.paddr >= summary_end));
  cp_tag_table_fault : cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill && fill_i.fill.fault.kind == FAULT_ACCESS &&
    fill_i.fill.fault.stage == FAULT_AFTER_LEAF);
  cp_inv_between_leaf_and_join : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && walk_valid_i && walk_ready_i);
  cp_policy_part_of_region : cover property (@(posedge clk_i) disable iff (!rst_ni)
    policy && inv_i.hpa_last - inv_i.hpa_first < ppn_t'(511));
  cp_s1_policy_during_read : cover property (@(posedge clk_i) disable iff (!rst_ni)
    policy && mem_req_valid_i);
  cp_r7_1g_as_2m : cover property (@(posedge clk_i) disable iff (!rst_ni)
    fill && ctrl_i.tag_enable && fill_i.fill.entry.leaf_size == SIZE_1G &&
    fill_i.fill.entry.size == SIZE_2M);

endmodule

bind alp_tag_engine alp_cover_tag u_cover_tag (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ctrl_i         (ctrl_i),
    .walk_valid_i   (walk_valid_i),
    .walk_i         (walk_i),
    .walk_ready_i   (walk_ready_o),
    .fill_valid_i   (fill_valid_o),
    .fill_i         (fill_o),
    .fill_ready_i   (fill_ready_i),
    .mem_req_valid_i(mem_req_valid_o),
    .mem_req_i      (mem_req_o),
    .mem_req_ready_i(mem_req_ready_i),
    .inv_valid_i    (inv_valid_i),
    .inv_i          (inv_i)
);
