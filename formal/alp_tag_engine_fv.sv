// Tag engine proof harness
module alp_tag_engine_fv
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type ctrl_t = alp_pkg::ctrl_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type mem_rsp_t = alp_pkg::mem_rsp_t,
    parameter type inv_t = alp_pkg::inv_t,
    parameter int unsigned CacheEntries = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input ctrl_t     ctrl_i,
    input logic      walk_valid_i,
    input walk_rsp_t walk_i,
    input logic      fill_ready_i,
    input logic      mem_req_ready_i,
    input logic      mem_rsp_valid_i,
    input mem_rsp_t  mem_rsp_i,
    input logic      inv_valid_i,
    input inv_t      inv_i,
    input epoch_t    epoch_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = Cfg;
    cfg.NumCores = 2;
    cfg.NumSlices = 1;
    cfg.NumWalkers = 2;
    cfg.TagContexts = 2;
    cfg.TagCacheEntries = CacheEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();

  logic      walk_ready;
  logic      fill_valid;
  walk_rsp_t fill;
  logic      mem_req_valid;
  mem_req_t  mem_req;
  logic      inv_ack;

  alp_tag_engine #(
      .Cfg(FvCfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl_i),
      .walk_valid_i   (walk_valid_i),
      .walk_i         (walk_i),
      .walk_ready_o   (walk_ready),
      .fill_valid_o   (fill_valid),
      .fill_o         (fill),
      .fill_ready_i   (fill_ready_i),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp_i),
      .inv_valid_i    (inv_valid_i),
      .inv_i          (inv_i),
      .inv_ack_o      (inv_ack),
      .epoch_i        (epoch_i)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Channel: an operation stays stable while it is valid
  logic valid_q;
  inv_t inv_q;

  always_ff @(posedge clk_i) begin
    valid_q <= rst_ni && inv_valid_i;
    inv_q   <= inv_i;
  end

  assume_inv_stable :
  assume property (@(posedge clk_i) !(valid_q && inv_valid_i) || inv_i == inv_q);

endmodule
