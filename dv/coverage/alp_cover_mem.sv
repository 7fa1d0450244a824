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
    input axi_aw_t axi_aw_i,
    input logic axi_aw_ready_i,
    input logic axi_b_valid_i,
    input axi_b_t axi_b_i,
    input logic axi_b_ready_i,
    input logic axi_ar_valid_i,
    input axi_ar_t axi_ar_i,
    input logic axi_ar_ready_i,
    input logic axi_r_valid_i,
    input axi_r_t axi_r_i,
    input logic axi_r_ready_i
);

  // Count the AXI IDs in use
  // An AtomicCompare answers on R and on B and frees its ID on the later of
  // the two, so each ID is tracked by channel instead of counting beats.
  logic [Cfg.AxiIds-1:0] read_held;
  logic [Cfg.AxiIds-1:0] write_held;
  int outstanding;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_held  <= '0;
      write_held <= '0;
    end else begin
      if (axi_r_valid_i && axi_r_ready_i && axi_r_i.last) read_held[axi_r_i.id] <= 1'b0;
      if (axi_b_valid_i && axi_b_ready_i) write_held[axi_b_i.id] <= 1'b0;
      if (axi_ar_valid_i && axi_ar_ready_i) read_held[axi_ar_i.id] <= 1'b1;
      if (axi_aw_valid_i && axi_aw_ready_i) write_held[axi_aw_i.id] <= 1'b1;
    end
  end

  always_comb begin
    outstanding = 0;
    for (int id = 0; id < Cfg.AxiIds; id++) outstanding += int'(read_held[id] || write_held[id]);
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
    .axi_aw_i       (axi_aw_o),
    .axi_aw_ready_i (axi_aw_ready_i),
    .axi_b_valid_i  (axi_b_valid_i),
    .axi_b_i        (axi_b_i),
    .axi_b_ready_i  (axi_b_ready_o),
    .axi_ar_valid_i (axi_ar_valid_o),
    .axi_ar_i       (axi_ar_o),
    .axi_ar_ready_i (axi_ar_ready_i),
    .axi_r_valid_i  (axi_r_valid_i),
    .axi_r_i        (axi_r_i),
    .axi_r_ready_i  (axi_r_ready_o)
);
