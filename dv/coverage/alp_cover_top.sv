// Top-level cover points
module alp_cover_top
  import alp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic axi_r_valid_i,
    input axi_r_t axi_r_i,
    input logic axi_b_valid_i,
    input axi_b_t axi_b_i,
    input logic inv_valid_i,
    input apb_req_t apb_req_i,
    input apb_rsp_t apb_rsp_i
);

  cp_axi_error_during_shootdown : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && ((axi_r_valid_i && axi_r_i.resp[1]) || (axi_b_valid_i && axi_b_i.resp[1])));
  cp_apb_refused : cover property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && apb_rsp_i.pready && apb_rsp_i.pslverr);

endmodule

bind alp_top alp_cover_top u_cover_top (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .axi_r_valid_i(axi_r_valid_i),
    .axi_r_i      (axi_r_i),
    .axi_b_valid_i(axi_b_valid_i),
    .axi_b_i      (axi_b_i),
    .inv_valid_i  (inv_valid),
    .apb_req_i    (apb_req_i),
    .apb_rsp_i    (apb_rsp_o)
);
