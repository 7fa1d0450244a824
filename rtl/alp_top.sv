// Alappuzha-TLB top level
module alp_top
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter type fence_req_t = alp_pkg::fence_req_t,
    parameter type fence_ack_t = alp_pkg::fence_ack_t,
    parameter type chk_req_t = alp_pkg::chk_req_t,
    parameter type chk_rsp_t = alp_pkg::chk_rsp_t,
    parameter type axi_aw_t = alp_pkg::axi_aw_t,
    parameter type axi_w_t = alp_pkg::axi_w_t,
    parameter type axi_b_t = alp_pkg::axi_b_t,
    parameter type axi_ar_t = alp_pkg::axi_ar_t,
    parameter type axi_r_t = alp_pkg::axi_r_t,
    parameter type apb_req_t = alp_pkg::apb_req_t,
    parameter type apb_rsp_t = alp_pkg::apb_rsp_t,
    parameter type events_t = alp_pkg::events_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Data lookups, two ports per core
    input  logic        dtlb_req_valid_i[Cfg.NumCores][DtlbLookupPorts],
    input  lookup_req_t dtlb_req_i      [Cfg.NumCores][DtlbLookupPorts],
    output logic        dtlb_req_ready_o[Cfg.NumCores][DtlbLookupPorts],
    output logic        dtlb_rsp_valid_o[Cfg.NumCores][DtlbLookupPorts],
    output lookup_rsp_t dtlb_rsp_o      [Cfg.NumCores][DtlbLookupPorts],

    // Instruction lookups, one port per core
    input  logic        itlb_req_valid_i[Cfg.NumCores],
    input  lookup_req_t itlb_req_i      [Cfg.NumCores],
    output logic        itlb_req_ready_o[Cfg.NumCores],
    output logic        itlb_rsp_valid_o[Cfg.NumCores],
    output lookup_rsp_t itlb_rsp_o      [Cfg.NumCores],

    // Fences
    input  logic       fence_req_valid_i[Cfg.NumCores],
    input  fence_req_t fence_req_i      [Cfg.NumCores],
    output logic       fence_req_ready_o[Cfg.NumCores],
    output logic       fence_ack_valid_o[Cfg.NumCores],
    output fence_ack_t fence_ack_o      [Cfg.NumCores],

    // PMP and PMA check port
    output logic     chk_req_valid_o,
    output chk_req_t chk_req_o,
    input  logic     chk_req_ready_i,
    input  logic     chk_rsp_valid_i,
    input  chk_rsp_t chk_rsp_i,

    // AXI5 manager
    output logic    axi_aw_valid_o,
    output axi_aw_t axi_aw_o,
    input  logic    axi_aw_ready_i,
    output logic    axi_w_valid_o,
    output axi_w_t  axi_w_o,
    input  logic    axi_w_ready_i,
    input  logic    axi_b_valid_i,
    input  axi_b_t  axi_b_i,
    output logic    axi_b_ready_o,
    output logic    axi_ar_valid_o,
    output axi_ar_t axi_ar_o,
    input  logic    axi_ar_ready_i,
    input  logic    axi_r_valid_i,
    input  axi_r_t  axi_r_i,
    output logic    axi_r_ready_o,

    // APB4 registers
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,

    // Events
    output events_t events_o
);

endmodule
