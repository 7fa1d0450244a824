// Gate-level top in the harness
module alp_gls_dut
  import alp_pkg::*;
  import alp_gls_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Core ports
    input  logic        dtlb_req_valid_i [Cfg.NumCores][DtlbLookupPorts],
    input  lookup_req_t dtlb_req_i       [Cfg.NumCores][DtlbLookupPorts],
    output logic        dtlb_req_ready_o [Cfg.NumCores][DtlbLookupPorts],
    output logic        dtlb_rsp_valid_o [Cfg.NumCores][DtlbLookupPorts],
    output lookup_rsp_t dtlb_rsp_o       [Cfg.NumCores][DtlbLookupPorts],
    input  logic        itlb_req_valid_i [Cfg.NumCores],
    input  lookup_req_t itlb_req_i       [Cfg.NumCores],
    output logic        itlb_req_ready_o [Cfg.NumCores],
    output logic        itlb_rsp_valid_o [Cfg.NumCores],
    output lookup_rsp_t itlb_rsp_o       [Cfg.NumCores],
    input  logic        fence_req_valid_i[Cfg.NumCores],
    input  fence_req_t  fence_req_i      [Cfg.NumCores],
    output logic        fence_req_ready_o[Cfg.NumCores],
    output logic        fence_ack_valid_o[Cfg.NumCores],
    output fence_ack_t  fence_ack_o      [Cfg.NumCores],

    // Check port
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

    // APB4 registers and events
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output events_t  events_o
);

  // Refuse a harness built for another configuration than the netlist
  if (Cfg != GlsCfg) begin : gen_cfg_mismatch
    $fatal(1, "alp_gls_dut: harness configuration differs from the gate-level build");
  end

  // Packed core ports of the gate-level top
  logic        [GlsCores-1:0][DtlbLookupPorts-1:0] dtlb_req_valid;
  lookup_req_t [GlsCores-1:0][DtlbLookupPorts-1:0] dtlb_req;
  logic        [GlsCores-1:0][DtlbLookupPorts-1:0] dtlb_req_ready;
  logic        [GlsCores-1:0][DtlbLookupPorts-1:0] dtlb_rsp_valid;
  lookup_rsp_t [GlsCores-1:0][DtlbLookupPorts-1:0] dtlb_rsp;
  logic        [GlsCores-1:0]                      itlb_req_valid;
  lookup_req_t [GlsCores-1:0]                      itlb_req;
  logic        [GlsCores-1:0]                      itlb_req_ready;
  logic        [GlsCores-1:0]                      itlb_rsp_valid;
  lookup_rsp_t [GlsCores-1:0]                      itlb_rsp;
  logic        [GlsCores-1:0]                      fence_req_valid;
  fence_req_t  [GlsCores-1:0]                      fence_req;
  logic        [GlsCores-1:0]                      fence_req_ready;
  logic        [GlsCores-1:0]                      fence_ack_valid;
  fence_ack_t  [GlsCores-1:0]                      fence_ack;

  // Map the core ports element by element
  for (genvar core = 0; core < GlsCores; core++) begin : gen_core
    for (genvar port = 0; port < DtlbLookupPorts; port++) begin : gen_port
      assign dtlb_req_valid[core][port] = dtlb_req_valid_i[core][port];
      assign dtlb_req[core][port] = dtlb_req_i[core][port];
      assign dtlb_req_ready_o[core][port] = dtlb_req_ready[core][port];
      assign dtlb_rsp_valid_o[core][port] = dtlb_rsp_valid[core][port];
      assign dtlb_rsp_o[core][port] = dtlb_rsp[core][port];
    end
    assign itlb_req_valid[core] = itlb_req_valid_i[core];
    assign itlb_req[core] = itlb_req_i[core];
    assign itlb_req_ready_o[core] = itlb_req_ready[core];
    assign itlb_rsp_valid_o[core] = itlb_rsp_valid[core];
    assign itlb_rsp_o[core] = itlb_rsp[core];
    assign fence_req_valid[core] = fence_req_valid_i[core];
    assign fence_req[core] = fence_req_i[core];
    assign fence_req_ready_o[core] = fence_req_ready[core];
    assign fence_ack_valid_o[core] = fence_ack_valid[core];
    assign fence_ack_o[core] = fence_ack[core];
  end

  alp_gls_top u_gls (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dtlb_req_valid_i (dtlb_req_valid),
      .dtlb_req_i       (dtlb_req),
      .dtlb_req_ready_o (dtlb_req_ready),
      .dtlb_rsp_valid_o (dtlb_rsp_valid),
      .dtlb_rsp_o       (dtlb_rsp),
      .itlb_req_valid_i (itlb_req_valid),
      .itlb_req_i       (itlb_req),
      .itlb_req_ready_o (itlb_req_ready),
      .itlb_rsp_valid_o (itlb_rsp_valid),
      .itlb_rsp_o       (itlb_rsp),
      .fence_req_valid_i(fence_req_valid),
      .fence_req_i      (fence_req),
      .fence_req_ready_o(fence_req_ready),
      .fence_ack_valid_o(fence_ack_valid),
      .fence_ack_o      (fence_ack),
      .chk_req_valid_o  (chk_req_valid_o),
      .chk_req_o        (chk_req_o),
      .chk_req_ready_i  (chk_req_ready_i),
      .chk_rsp_valid_i  (chk_rsp_valid_i),
      .chk_rsp_i        (chk_rsp_i),
      .axi_aw_valid_o   (axi_aw_valid_o),
      .axi_aw_o         (axi_aw_o),
      .axi_aw_ready_i   (axi_aw_ready_i),
      .axi_w_valid_o    (axi_w_valid_o),
      .axi_w_o          (axi_w_o),
      .axi_w_ready_i    (axi_w_ready_i),
      .axi_b_valid_i    (axi_b_valid_i),
      .axi_b_i          (axi_b_i),
      .axi_b_ready_o    (axi_b_ready_o),
      .axi_ar_valid_o   (axi_ar_valid_o),
      .axi_ar_o         (axi_ar_o),
      .axi_ar_ready_i   (axi_ar_ready_i),
      .axi_r_valid_i    (axi_r_valid_i),
      .axi_r_i          (axi_r_i),
      .axi_r_ready_o    (axi_r_ready_o),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .events_o         (events_o)
  );

endmodule
