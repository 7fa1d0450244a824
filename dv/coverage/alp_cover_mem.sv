// Memory port cover points
module alp_cover_mem
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic chk_req_valid_i,
    input chk_req_t chk_req_i,
    input logic chk_req_ready_i,
    input logic chk_rsp_valid_i,
    input chk_rsp_t chk_rsp_i,
    input logic axi_aw_valid_i,
    input logic axi_aw_ready_i,
    input logic axi_b_valid_i,
    input axi_b_t axi_b_i,
    input logic axi_b_ready_i,
    input logic axi_ar_valid_i,
    input logic axi_ar_ready_i,
    input logic axi_r_valid_i,
    input axi_r_t axi_r_i,
    input logic axi_r_ready_i
);

  // Count the AXI IDs in use, one per AR and AW until its last answer
  int outstanding;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) outstanding <= 0;
    else begin
      outstanding <= outstanding + int'(axi_ar_valid_i && axi_ar_ready_i) +
          int'(axi_aw_valid_i && axi_aw_ready_i) - int'(axi_r_valid_i && axi_r_ready_i) -
          int'(axi_b_valid_i && axi_b_ready_i);
    end
  end

  logic r_error;
  logic b_error;
  assign r_error = axi_r_valid_i && axi_r_ready_i && axi_r_i.resp[1];
  assign b_error = axi_b_valid_i && axi_b_ready_i && axi_b_i.resp[1];

  cp_all_ids_out : cover property (@(posedge clk_i) disable iff (!rst_ni)
    outstanding >= int'(Cfg.AxiIds));
  cp_check_denied : cover property (@(posedge clk_i) disable iff (!rst_ni)
    chk_rsp_valid_i && !chk_rsp_i.allow);
  cp_atomic_refused : cover property (@(posedge clk_i) disable iff (!rst_ni)
    chk_rsp_valid_i && chk_rsp_i.allow && !chk_rsp_i.atomic_ok);
  cp_slverr : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (r_error && axi_r_i.resp == AxiRespSlverr) || (b_error && axi_b_i.resp == AxiRespSlverr));
  cp_decerr : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (r_error && axi_r_i.resp == AxiRespDecerr) || (b_error && axi_b_i.resp == AxiRespDecerr));
  cp_error_among_many : cover property (@(posedge clk_i) disable iff (!rst_ni)
    (r_error || b_error) && outstanding > 8);
  cp_r_and_b_together : cover property (@(posedge clk_i) disable iff (!rst_ni)
    axi_r_valid_i && axi_r_ready_i && axi_b_valid_i && axi_b_ready_i);
  cp_update_check : cover property (@(posedge clk_i) disable iff (!rst_ni)
    chk_req_valid_i && chk_req_ready_i && chk_req_i.kind == CHK_PTE_UPDATE);

endmodule

bind alp_mem_port alp_cover_mem #(
    .Cfg(Cfg)
) u_cover_mem (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .chk_req_valid_i(chk_req_valid_o),
    .chk_req_i      (chk_req_o),
    .chk_req_ready_i(chk_req_ready_i),
    .chk_rsp_valid_i(chk_rsp_valid_i),
    .chk_rsp_i      (chk_rsp_i),
    .axi_aw_valid_i (axi_aw_valid_o),
    .axi_aw_ready_i (axi_aw_ready_i),
    .axi_b_valid_i  (axi_b_valid_i),
    .axi_b_i        (axi_b_i),
    .axi_b_ready_i  (axi_b_ready_o),
    .axi_ar_valid_i (axi_ar_valid_o),
    .axi_ar_ready_i (axi_ar_ready_i),
    .axi_r_valid_i  (axi_r_valid_i),
    .axi_r_i        (axi_r_i),
    .axi_r_ready_i  (axi_r_ready_o)
);
