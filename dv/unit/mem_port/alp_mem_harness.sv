// Memory port harness
module alp_mem_harness
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter int unsigned CheckDepth = 8,
    parameter int unsigned AmoSlots = 4
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     walk_req_valid_i,
    input  mem_req_t walk_req_i,
    output logic     walk_req_ready_o,
    output logic     walk_rsp_valid_o,
    output mem_rsp_t walk_rsp_o,
    input  logic     tag_req_valid_i,
    input  mem_req_t tag_req_i,
    output logic     tag_req_ready_o,
    output logic     tag_rsp_valid_o,
    output mem_rsp_t tag_rsp_o
);

  // Check port
  logic chk_req_valid;
  chk_req_t chk_req;
  logic chk_req_ready;
  logic chk_rsp_valid;
  chk_rsp_t chk_rsp;

  // AXI
  logic axi_aw_valid;
  axi_aw_t axi_aw;
  logic axi_aw_ready;
  logic axi_w_valid;
  axi_w_t axi_w;
  logic axi_w_ready;
  logic axi_b_valid;
  axi_b_t axi_b;
  logic axi_b_ready;
  logic axi_ar_valid;
  axi_ar_t axi_ar;
  logic axi_ar_ready;
  logic axi_r_valid;
  axi_r_t axi_r;
  logic axi_r_ready;

  alp_mem_port #(
      .Cfg       (Cfg),
      .CheckDepth(CheckDepth),
      .AmoSlots  (AmoSlots)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .walk_req_valid_i(walk_req_valid_i),
      .walk_req_i      (walk_req_i),
      .walk_req_ready_o(walk_req_ready_o),
      .walk_rsp_valid_o(walk_rsp_valid_o),
      .walk_rsp_o      (walk_rsp_o),
      .tag_req_valid_i (tag_req_valid_i),
      .tag_req_i       (tag_req_i),
      .tag_req_ready_o (tag_req_ready_o),
      .tag_rsp_valid_o (tag_rsp_valid_o),
      .tag_rsp_o       (tag_rsp_o),
      .chk_req_valid_o (chk_req_valid),
      .chk_req_o       (chk_req),
      .chk_req_ready_i (chk_req_ready),
      .chk_rsp_valid_i (chk_rsp_valid),
      .chk_rsp_i       (chk_rsp),
      .axi_aw_valid_o  (axi_aw_valid),
      .axi_aw_o        (axi_aw),
      .axi_aw_ready_i  (axi_aw_ready),
      .axi_w_valid_o   (axi_w_valid),
      .axi_w_o         (axi_w),
      .axi_w_ready_i   (axi_w_ready),
      .axi_b_valid_i   (axi_b_valid),
      .axi_b_i         (axi_b),
      .axi_b_ready_o   (axi_b_ready),
      .axi_ar_valid_o  (axi_ar_valid),
      .axi_ar_o        (axi_ar),
      .axi_ar_ready_i  (axi_ar_ready),
      .axi_r_valid_i   (axi_r_valid),
      .axi_r_i         (axi_r),
      .axi_r_ready_o   (axi_r_ready)
  );

  alp_axi_sub_model u_axi (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .aw_valid_i(axi_aw_valid),
      .aw_i      (axi_aw),
      .aw_ready_o(axi_aw_ready),
      .w_valid_i (axi_w_valid),
      .w_i       (axi_w),
      .w_ready_o (axi_w_ready),
      .b_valid_o (axi_b_valid),
      .b_o       (axi_b),
      .b_ready_i (axi_b_ready),
      .ar_valid_i(axi_ar_valid),
      .ar_i      (axi_ar),
      .ar_ready_o(axi_ar_ready),
      .r_valid_o (axi_r_valid),
      .r_o       (axi_r),
      .r_ready_i (axi_r_ready)
  );

  alp_chk_port_model u_chk (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_valid_i(chk_req_valid),
      .req_i      (chk_req),
      .req_ready_o(chk_req_ready),
      .rsp_valid_o(chk_rsp_valid),
      .rsp_o      (chk_rsp)
  );

  // Reset rule of the memory port outputs
  logic outputs_quiet;
  logic outputs_known;

  assign outputs_quiet = {walk_rsp_valid_o, tag_rsp_valid_o, chk_req_valid, axi_aw_valid,
                          axi_w_valid, axi_ar_valid, axi_b_ready, axi_r_ready} === '0;
  assign outputs_known = !$isunknown(
      {walk_req_ready_o, walk_rsp_valid_o, tag_req_ready_o, tag_rsp_valid_o, chk_req_valid,
       axi_aw_valid, axi_w_valid, axi_ar_valid, axi_b_ready, axi_r_ready}
  );

  alp_reset_check #(
      .Name("memory port")
  ) u_reset_check (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .quiet_i(outputs_quiet),
      .known_i(outputs_known)
  );

endmodule
