// Memory port property binding
`ifdef ALP_MEM_PORT_WALK_REFUSAL
`define ALP_MEM_PORT_CHECK_REFUSAL 1'b1
`else
`define ALP_MEM_PORT_CHECK_REFUSAL 1'b0
`define ALP_MEM_PORT_WALK_REFUSAL 6
`endif

bind alp_mem_port alp_mem_port_props #(
    .Cfg             (Cfg),
    .CheckWalkRefusal(`ALP_MEM_PORT_CHECK_REFUSAL),
    .WalkRefusal     (`ALP_MEM_PORT_WALK_REFUSAL)
) u_mem_port_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .walk_req_valid_i(walk_req_valid_i),
    .walk_req_i      (walk_req_i),
    .walk_req_ready_i(walk_req_ready_o),
    .walk_rsp_valid_i(walk_rsp_valid_o),
    .walk_rsp_i      (walk_rsp_o),
    .tag_req_valid_i (tag_req_valid_i),
    .tag_req_i       (tag_req_i),
    .tag_req_ready_i (tag_req_ready_o),
    .tag_rsp_valid_i (tag_rsp_valid_o),
    .tag_rsp_i       (tag_rsp_o),
    .axi_aw_valid_i  (axi_aw_valid_o),
    .axi_aw_i        (axi_aw_o),
    .axi_aw_ready_i  (axi_aw_ready_i),
    .axi_b_valid_i   (axi_b_valid_i),
    .axi_b_i         (axi_b_i),
    .axi_b_ready_i   (axi_b_ready_o),
    .axi_ar_valid_i  (axi_ar_valid_o),
    .axi_ar_i        (axi_ar_o),
    .axi_ar_ready_i  (axi_ar_ready_i),
    .axi_r_valid_i   (axi_r_valid_i),
    .axi_r_i         (axi_r_i),
    .axi_r_ready_i   (axi_r_ready_o)
);
