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
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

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

  // Configuration check
  if (!alp_cfg_legal(Cfg)) begin : gen_cfg_illegal
    $fatal(1, "alp_top: configuration outside the supported ranges");
  end

  // Control block
  ctrl_t ctrl;
  logic  cmd_valid;
  ppn_t  cmd_hpa_first;
  ppn_t  cmd_hpa_last;
  logic  cmd_ready;
  logic  cmd_done;

  alp_ctrl #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .apb_req_i      (apb_req_i),
      .apb_rsp_o      (apb_rsp_o),
      .ctrl_o         (ctrl),
      .cmd_valid_o    (cmd_valid),
      .cmd_hpa_first_o(cmd_hpa_first),
      .cmd_hpa_last_o (cmd_hpa_last),
      .cmd_ready_i    (cmd_ready),
      .cmd_done_i     (cmd_done)
  );

  // Request and fill links
  logic core_req_valid[Cfg.NumCores][Cfg.NumSlices];
  miss_req_t core_req[Cfg.NumCores][Cfg.NumSlices];
  logic core_req_ready[Cfg.NumCores][Cfg.NumSlices];
  logic core_fill_valid[Cfg.NumCores][Cfg.NumSlices];
  l1_fill_t core_fill[Cfg.NumCores][Cfg.NumSlices];
  logic core_fill_pop[Cfg.NumCores][Cfg.NumSlices];
  logic slice_req_valid[Cfg.NumSlices][Cfg.NumCores];
  miss_req_t slice_req[Cfg.NumSlices][Cfg.NumCores];
  logic slice_req_pop[Cfg.NumSlices][Cfg.NumCores];
  logic slice_fill_valid[Cfg.NumSlices][Cfg.NumCores];
  l1_fill_t slice_fill[Cfg.NumSlices][Cfg.NumCores];
  logic slice_fill_ready[Cfg.NumSlices][Cfg.NumCores];

  // Walk requests and results
  logic walk_valid[Cfg.NumSlices];
  walk_req_t walk[Cfg.NumSlices];
  logic walk_ready[Cfg.NumSlices];
  logic walk_result_valid;
  walk_rsp_t walk_result;
  logic walk_result_ready;
  logic wfill_valid[Cfg.NumSlices];
  logic wfill_ready[Cfg.NumSlices];

  // Memory port requesters
  logic walk_mem_req_valid;
  mem_req_t walk_mem_req;
  logic walk_mem_req_ready;
  logic walk_mem_rsp_valid;
  mem_rsp_t walk_mem_rsp;
  logic tag_inv_ack;
  logic tag_fill_valid;
  walk_rsp_t tag_fill;
  logic tag_fill_ready;
  logic tag_mem_req_valid;
  mem_req_t tag_mem_req;
  logic tag_mem_req_ready;
  logic tag_mem_rsp_valid;
  mem_rsp_t tag_mem_rsp;

  // Invalidation channel
  logic inv_valid;
  inv_t inv;
  epoch_t epoch;
  logic core_inv_ack[Cfg.NumCores];
  logic slice_inv_ack[Cfg.NumSlices];
  logic walk_inv_ack;

  // Events
  logic [DtlbLookupPorts-1:0] dtlb_hits[Cfg.NumCores];
  logic [DtlbLookupPorts-1:0] dtlb_misses[Cfg.NumCores];
  logic itlb_hit[Cfg.NumCores];
  logic itlb_miss[Cfg.NumCores];
  logic slice_hit[Cfg.NumSlices];
  logic slice_miss[Cfg.NumSlices];
  logic [BusyCountWidth-1:0] walks_busy;

  // Instruction lookups as one-port arrays
  logic itlb_req_valid[Cfg.NumCores][ItlbLookupPorts];
  lookup_req_t itlb_req[Cfg.NumCores][ItlbLookupPorts];
  logic itlb_req_ready[Cfg.NumCores][ItlbLookupPorts];
  logic itlb_rsp_valid[Cfg.NumCores][ItlbLookupPorts];
  lookup_rsp_t itlb_rsp[Cfg.NumCores][ItlbLookupPorts];

  for (genvar core = 0; core < Cfg.NumCores; core++) begin : gen_itlb_port
    assign itlb_req_valid[core][0] = itlb_req_valid_i[core];
    assign itlb_req[core][0]       = itlb_req_i[core];
    assign itlb_req_ready_o[core]  = itlb_req_ready[core][0];
    assign itlb_rsp_valid_o[core]  = itlb_rsp_valid[core][0];
    assign itlb_rsp_o[core]        = itlb_rsp[core][0];
  end

  // Core front ends
  logic [Cfg.NumCores-1:0] core_starving;
  logic starve_hold;

  for (genvar core = 0; core < Cfg.NumCores; core++) begin : gen_core
    alp_core_front #(
        .Cfg         (Cfg),
        .CoreId      (core_id_t'(core)),
        .lookup_req_t(lookup_req_t),
        .lookup_rsp_t(lookup_rsp_t)
    ) u_core_front (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .ctrl_i          (ctrl),
        .dtlb_req_valid_i(dtlb_req_valid_i[core]),
        .dtlb_req_i      (dtlb_req_i[core]),
        .dtlb_req_ready_o(dtlb_req_ready_o[core]),
        .dtlb_rsp_valid_o(dtlb_rsp_valid_o[core]),
        .dtlb_rsp_o      (dtlb_rsp_o[core]),
        .itlb_req_valid_i(itlb_req_valid[core]),
        .itlb_req_i      (itlb_req[core]),
        .itlb_req_ready_o(itlb_req_ready[core]),
        .itlb_rsp_valid_o(itlb_rsp_valid[core]),
        .itlb_rsp_o      (itlb_rsp[core]),
        .miss_valid_o    (core_req_valid[core]),
        .miss_o          (core_req[core]),
        .miss_ready_i    (core_req_ready[core]),
        .fill_valid_i    (core_fill_valid[core]),
        .fill_i          (core_fill[core]),
        .fill_pop_o      (core_fill_pop[core]),
        .inv_valid_i     (inv_valid),
        .inv_i           (inv),
        .inv_ack_o       (core_inv_ack[core]),
        .epoch_i         (epoch),
        .dtlb_hits_o     (dtlb_hits[core]),
        .dtlb_misses_o   (dtlb_misses[core]),
        .itlb_hit_o      (itlb_hit[core]),
        .itlb_miss_o     (itlb_miss[core]),
        .starving_o      (core_starving[core]),
        .starve_hold_i   (starve_hold)
    );
  end

  // Crossbar
  alp_xbar #(
      .Cfg(Cfg)
  ) u_xbar (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_req_valid_i  (core_req_valid),
      .core_req_i        (core_req),
      .core_req_ready_o  (core_req_ready),
      .slice_req_valid_o (slice_req_valid),
      .slice_req_o       (slice_req),
      .slice_req_pop_i   (slice_req_pop),
      .slice_fill_valid_i(slice_fill_valid),
      .slice_fill_i      (slice_fill),
      .slice_fill_ready_o(slice_fill_ready),
      .core_fill_valid_o (core_fill_valid),
      .core_fill_o       (core_fill),
      .core_fill_pop_i   (core_fill_pop)
  );

  // L2 slices
  for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_slice
    alp_l2_slice #(
        .Cfg    (Cfg),
        .SliceId(slice_id_t'(slice))
    ) u_slice (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .ctrl_i       (ctrl),
        .req_valid_i  (slice_req_valid[slice]),
        .req_i        (slice_req[slice]),
        .req_pop_o    (slice_req_pop[slice]),
        .fill_valid_o (slice_fill_valid[slice]),
        .fill_o       (slice_fill[slice]),
        .fill_ready_i (slice_fill_ready[slice]),
        .walk_valid_o (walk_valid[slice]),
        .walk_o       (walk[slice]),
        .walk_ready_i (walk_ready[slice]),
        .wfill_valid_i(wfill_valid[slice]),
        .wfill_i      (tag_fill),
        .wfill_ready_o(wfill_ready[slice]),
        .inv_valid_i  (inv_valid),
        .inv_i        (inv),
        .inv_ack_o    (slice_inv_ack[slice]),
        .epoch_i      (epoch),
        .hit_o        (slice_hit[slice]),
        .miss_o       (slice_miss[slice])
    );
  end

  // Walk scheduler
  logic walk_starving;

  alp_walk_sched #(
      .Cfg(Cfg)
  ) u_walk_sched (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl),
      .walk_valid_i   (walk_valid),
      .walk_i         (walk),
      .walk_ready_o   (walk_ready),
      .result_valid_o (walk_result_valid),
      .result_o       (walk_result),
      .result_ready_i (walk_result_ready),
      .mem_req_valid_o(walk_mem_req_valid),
      .mem_req_o      (walk_mem_req),
      .mem_req_ready_i(walk_mem_req_ready),
      .mem_rsp_valid_i(walk_mem_rsp_valid),
      .mem_rsp_i      (walk_mem_rsp),
      .inv_valid_i    (inv_valid),
      .inv_i          (inv),
      .inv_ack_o      (walk_inv_ack),
      .epoch_i        (epoch),
      .busy_o         (walks_busy),
      .walk_starving_o(walk_starving)
  );

  // Tag-attribute engine between the walk scheduler and the slices
  alp_tag_engine #(
      .Cfg(Cfg)
  ) u_tag_engine (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl),
      .walk_valid_i   (walk_result_valid),
      .walk_i         (walk_result),
      .walk_ready_o   (walk_result_ready),
      .fill_valid_o   (tag_fill_valid),
      .fill_o         (tag_fill),
      .fill_ready_i   (tag_fill_ready),
      .mem_req_valid_o(tag_mem_req_valid),
      .mem_req_o      (tag_mem_req),
      .mem_req_ready_i(tag_mem_req_ready),
      .mem_rsp_valid_i(tag_mem_rsp_valid),
      .mem_rsp_i      (tag_mem_rsp),
      .inv_valid_i    (inv_valid),
      .inv_i          (inv),
      .inv_ack_o      (tag_inv_ack),
      .epoch_i        (epoch)
  );

  // Route joined fills to the slice they name
  for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_result_route
    assign wfill_valid[slice] = tag_fill_valid && tag_fill.slice == slice_id_t'(slice);
  end

  always_comb begin
    tag_fill_ready = 1'b0;
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      if (tag_fill.slice == slice_id_t'(slice)) tag_fill_ready = wfill_ready[slice];
    end
  end

  // Memory port
  alp_mem_port #(
      .Cfg      (Cfg),
      .chk_req_t(chk_req_t),
      .chk_rsp_t(chk_rsp_t),
      .axi_aw_t (axi_aw_t),
      .axi_w_t  (axi_w_t),
      .axi_b_t  (axi_b_t),
      .axi_ar_t (axi_ar_t),
      .axi_r_t  (axi_r_t)
  ) u_mem_port (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .walk_req_valid_i(walk_mem_req_valid),
      .walk_req_i      (walk_mem_req),
      .walk_req_ready_o(walk_mem_req_ready),
      .walk_rsp_valid_o(walk_mem_rsp_valid),
      .walk_rsp_o      (walk_mem_rsp),
      .tag_req_valid_i (tag_mem_req_valid),
      .tag_req_i       (tag_mem_req),
      .tag_req_ready_o (tag_mem_req_ready),
      .tag_rsp_valid_o (tag_mem_rsp_valid),
      .tag_rsp_o       (tag_mem_rsp),
      .chk_req_valid_o (chk_req_valid_o),
      .chk_req_o       (chk_req_o),
      .chk_req_ready_i (chk_req_ready_i),
      .chk_rsp_valid_i (chk_rsp_valid_i),
      .chk_rsp_i       (chk_rsp_i),
      .axi_aw_valid_o  (axi_aw_valid_o),
      .axi_aw_o        (axi_aw_o),
      .axi_aw_ready_i  (axi_aw_ready_i),
      .axi_w_valid_o   (axi_w_valid_o),
      .axi_w_o         (axi_w_o),
      .axi_w_ready_i   (axi_w_ready_i),
      .axi_b_valid_i   (axi_b_valid_i),
      .axi_b_i         (axi_b_i),
      .axi_b_ready_o   (axi_b_ready_o),
      .axi_ar_valid_o  (axi_ar_valid_o),
      .axi_ar_o        (axi_ar_o),
      .axi_ar_ready_i  (axi_ar_ready_i),
      .axi_r_valid_i   (axi_r_valid_i),
      .axi_r_i         (axi_r_i),
      .axi_r_ready_o   (axi_r_ready_o)
  );

  // Shootdown controller and invalidation channel
  logic ctrl_inv_valid;
  inv_t ctrl_inv;
  epoch_t ctrl_epoch;
  logic [Cfg.NumCores+Cfg.NumSlices+1:0] ctrl_inv_ack;
  logic ctrl_fence_valid[Cfg.NumCores];
  fence_req_t ctrl_fence[Cfg.NumCores];
  logic ctrl_fence_pop[Cfg.NumCores];
  logic ctrl_fence_ack_valid[Cfg.NumCores];
  fence_ack_t ctrl_fence_ack[Cfg.NumCores];
  logic shootdown_start;
  logic shootdown_done;

  // Hold the next operation while a walk, an L1 miss entry or a waiting lookup starves
  logic starving;
  assign starving = walk_starving || core_starving != '0;

  // The tag-policy command input waits for the control block
  alp_shootdown #(
      .Cfg        (Cfg),
      .fence_req_t(fence_req_t),
      .fence_ack_t(fence_ack_t)
  ) u_shootdown (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fence_valid_i    (ctrl_fence_valid),
      .fence_i          (ctrl_fence),
      .fence_pop_o      (ctrl_fence_pop),
      .fence_ack_valid_o(ctrl_fence_ack_valid),
      .fence_ack_o      (ctrl_fence_ack),
      .cmd_valid_i      (cmd_valid),
      .cmd_hpa_first_i  (cmd_hpa_first),
      .cmd_hpa_last_i   (cmd_hpa_last),
      .cmd_ready_o      (cmd_ready),
      .cmd_done_o       (cmd_done),
      .walk_starving_i  (starving),
      .hold_o           (starve_hold),
      .inv_valid_o      (ctrl_inv_valid),
      .inv_o            (ctrl_inv),
      .epoch_o          (ctrl_epoch),
      .ack_i            (ctrl_inv_ack),
      .start_o          (shootdown_start),
      .done_o           (shootdown_done)
  );

  alp_inv_net #(
      .Cfg        (Cfg),
      .fence_req_t(fence_req_t),
      .fence_ack_t(fence_ack_t)
  ) u_inv_net (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ctrl_inv_valid_i      (ctrl_inv_valid),
      .ctrl_inv_i            (ctrl_inv),
      .ctrl_epoch_i          (ctrl_epoch),
      .ctrl_ack_o            (ctrl_inv_ack),
      .ctrl_fence_valid_o    (ctrl_fence_valid),
      .ctrl_fence_o          (ctrl_fence),
      .ctrl_fence_pop_i      (ctrl_fence_pop),
      .ctrl_fence_ack_valid_i(ctrl_fence_ack_valid),
      .ctrl_fence_ack_i      (ctrl_fence_ack),
      .inv_valid_o           (inv_valid),
      .inv_o                 (inv),
      .epoch_o               (epoch),
      .core_ack_i            (core_inv_ack),
      .slice_ack_i           (slice_inv_ack),
      .walk_ack_i            (walk_inv_ack),
      .tag_ack_i             (tag_inv_ack),
      .core_fence_ready_o    (fence_req_ready_o),
      .core_fence_valid_i    (fence_req_valid_i),
      .core_fence_i          (fence_req_i),
      .core_fence_ack_valid_o(fence_ack_valid_o),
      .core_fence_ack_o      (fence_ack_o)
  );

  // Gather the events
  always_comb begin
    events_o = '0;
    for (int unsigned core = 0; core < Cfg.NumCores; core++) begin
      events_o.l1d_hits[core]   = dtlb_hits[core];
      events_o.l1d_misses[core] = dtlb_misses[core];
      events_o.l1i_hits[core]   = itlb_hit[core];
      events_o.l1i_misses[core] = itlb_miss[core];
    end
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      events_o.l2_hits[slice]   = slice_hit[slice];
      events_o.l2_misses[slice] = slice_miss[slice];
    end
    events_o.walks_busy = walks_busy;
    events_o.shootdown_start = shootdown_start;
    events_o.shootdown_done = shootdown_done;
  end

`ifndef SYNTHESIS
  alp_top_result_slice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_fill_valid |-> int'(tag_fill.slice) < int'(Cfg.NumSlices));

  alp_top_result_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tag_fill_valid && !tag_fill_ready |=> tag_fill_valid && $stable(
      tag_fill
  ));
`endif

endmodule
