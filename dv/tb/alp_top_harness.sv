// Top-level harness
`ifndef ALP_DUT
`define ALP_DUT alp_top
`endif

module alp_top_harness
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni
);

  localparam int NumCores = Cfg.NumCores;

  // Core ports
  logic dtlb_req_valid[NumCores][DtlbLookupPorts];
  lookup_req_t dtlb_req[NumCores][DtlbLookupPorts];
  logic dtlb_req_ready[NumCores][DtlbLookupPorts];
  logic dtlb_rsp_valid[NumCores][DtlbLookupPorts];
  lookup_rsp_t dtlb_rsp[NumCores][DtlbLookupPorts];
  logic itlb_req_valid[NumCores];
  lookup_req_t itlb_req[NumCores];
  logic itlb_req_ready[NumCores];
  logic itlb_rsp_valid[NumCores];
  lookup_rsp_t itlb_rsp[NumCores];
  logic fence_req_valid[NumCores];
  fence_req_t fence_req[NumCores];
  logic fence_req_ready[NumCores];
  logic fence_ack_valid[NumCores];
  fence_ack_t fence_ack[NumCores];

  // Check port, AXI, APB and events
  logic chk_req_valid;
  chk_req_t chk_req;
  logic chk_req_ready;
  logic chk_rsp_valid;
  chk_rsp_t chk_rsp;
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
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  events_t events;

  // Select the gate-level wrapper with +define+ALP_DUT=alp_gls_dut
  `ALP_DUT #(
      .Cfg(Cfg)
  ) u_dut (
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
      .chk_req_valid_o  (chk_req_valid),
      .chk_req_o        (chk_req),
      .chk_req_ready_i  (chk_req_ready),
      .chk_rsp_valid_i  (chk_rsp_valid),
      .chk_rsp_i        (chk_rsp),
      .axi_aw_valid_o   (axi_aw_valid),
      .axi_aw_o         (axi_aw),
      .axi_aw_ready_i   (axi_aw_ready),
      .axi_w_valid_o    (axi_w_valid),
      .axi_w_o          (axi_w),
      .axi_w_ready_i    (axi_w_ready),
      .axi_b_valid_i    (axi_b_valid),
      .axi_b_i          (axi_b),
      .axi_b_ready_o    (axi_b_ready),
      .axi_ar_valid_o   (axi_ar_valid),
      .axi_ar_o         (axi_ar),
      .axi_ar_ready_i   (axi_ar_ready),
      .axi_r_valid_i    (axi_r_valid),
      .axi_r_i          (axi_r),
      .axi_r_ready_o    (axi_r_ready),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .events_o         (events)
  );

  // Port rules in reset and after it
  // The reset check starts at the first rising edge that finds reset already
  // asserted. That skips the edge on which a test asserts it, and under a
  // random start state the reset held from time zero gives the flops no
  // falling edge, so they clear only at the first clock edge.
  int errors;
  int reset_checks;
  bit clock_seen;
  bit reset_seen;

  initial begin
    errors = 0;
    reset_checks = 0;
    clock_seen = 1'b0;
    reset_seen = 1'b0;
  end

  // Every ready and valid output low while reset is asserted
  function automatic void check_quiet(string edge_name);
    bit quiet = 1'b1;
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < DtlbLookupPorts; port++) begin
        if (dtlb_req_ready[core][port] !== 1'b0 || dtlb_rsp_valid[core][port] !== 1'b0) begin
          quiet = 1'b0;
        end
      end
      if (itlb_req_ready[core] !== 1'b0 || itlb_rsp_valid[core] !== 1'b0 ||
          fence_req_ready[core] !== 1'b0 || fence_ack_valid[core] !== 1'b0) begin
        quiet = 1'b0;
      end
    end
    if (chk_req_valid !== 1'b0 || axi_ar_valid !== 1'b0 || axi_aw_valid !== 1'b0 ||
        axi_w_valid !== 1'b0 || axi_b_ready !== 1'b0 || axi_r_ready !== 1'b0 ||
        apb_rsp.pready !== 1'b0 || events.shootdown_start !== 1'b0 ||
        events.shootdown_done !== 1'b0) begin
      quiet = 1'b0;
    end
    reset_checks++;
    if (!quiet) begin
      errors++;
      $error("harness: a ready or valid output is not low in reset (%s)", edge_name);
      report_outputs();
    end
  endfunction

  // Every control output known and every payload known while its valid is set
  function automatic void check_known();
    bit known = 1'b1;
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < DtlbLookupPorts; port++) begin
        if ($isunknown(dtlb_req_ready[core][port]) || $isunknown(dtlb_rsp_valid[core][port])) begin
          known = 1'b0;
        end else if (dtlb_rsp_valid[core][port] && $isunknown(dtlb_rsp[core][port])) begin
          known = 1'b0;
        end
      end
      if ($isunknown(itlb_req_ready[core]) || $isunknown(itlb_rsp_valid[core]) ||
          $isunknown(fence_req_ready[core]) || $isunknown(fence_ack_valid[core])) begin
        known = 1'b0;
      end else if ((itlb_rsp_valid[core] && $isunknown(itlb_rsp[core])) ||
                   (fence_ack_valid[core] && $isunknown(fence_ack[core]))) begin
        known = 1'b0;
      end
    end
    if ($isunknown(
            {chk_req_valid, axi_ar_valid, axi_aw_valid, axi_w_valid, axi_b_ready, axi_r_ready}
        ) || $isunknown(
            apb_rsp.pready
        ) || $isunknown(
            events
        )) begin
      known = 1'b0;
    end else if ((chk_req_valid && $isunknown(chk_req)) || (axi_ar_valid && $isunknown(axi_ar)) ||
                 (axi_aw_valid && $isunknown(axi_aw)) || (axi_w_valid && $isunknown(axi_w))) begin
      known = 1'b0;
    end
    if (!known) begin
      errors++;
      $error("harness: a control output or a valid payload is unknown after reset");
      report_outputs();
    end
  endfunction

  function automatic void report_outputs();
    for (int core = 0; core < NumCores; core++) begin
      $display("    core %0d DTLB ready %b%b valid %b%b, ITLB ready %b valid %b, fence ready %b ack %b",
               core, dtlb_req_ready[core][0], dtlb_req_ready[core][1], dtlb_rsp_valid[core][0],
               dtlb_rsp_valid[core][1], itlb_req_ready[core], itlb_rsp_valid[core],
               fence_req_ready[core], fence_ack_valid[core]);
    end
    $display("    check %b AR %b AW %b W %b B ready %b R ready %b pready %b shootdown %b%b",
             chk_req_valid, axi_ar_valid, axi_aw_valid, axi_w_valid, axi_b_ready, axi_r_ready,
             apb_rsp.pready, events.shootdown_start, events.shootdown_done);
  endfunction

  always @(posedge clk_i) begin
    clock_seen <= 1'b1;
    reset_seen <= clock_seen && rst_ni === 1'b0;
    if (reset_seen && rst_ni === 1'b0) check_quiet("rising edge");
    else if (clock_seen && rst_ni === 1'b1) check_known();
  end

  always @(negedge clk_i) begin
    if (reset_seen && rst_ni === 1'b0) check_quiet("falling edge");
  end

endmodule
