// Walk scheduler proof harness
module alp_walk_sched_fv
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type ctrl_t = alp_pkg::ctrl_t,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type mem_rsp_t = alp_pkg::mem_rsp_t,
    parameter type inv_t = alp_pkg::inv_t,
    parameter int unsigned CacheEntries = 2,
    parameter int unsigned ReadyStall = 2,
    parameter int unsigned MemReadyStall = ReadyStall,
    parameter int unsigned MemLatency = 3,
    // Regime of every walk: 0 any, 1 Sv39, 2 Sv48, 3 Sv39x4 alone, 4 Sv48x4 alone,
    // 5 Sv39 over Sv39x4, 6 Sv48 over Sv48x4
    parameter int unsigned Regime = 0,
    parameter bit Invalidations = 1'b1,
    // Refused compares allowed in a run, counted only when limited
    parameter bit LimitCompares = 1'b0,
    parameter int unsigned FailedCompares = 1,
    // Keep only the request and PTE bits that steer a walk
    parameter bit Narrow = 1'b0,
    // Let the slice send a walk only while no other walk is in flight
    parameter bit SingleWalk = 1'b0,
    parameter int unsigned Slices = 1,
    // Tie the channel rule's registers to the scheduler's own, for proofs that count operation
    // runs
    parameter bit ChannelLink = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input ctrl_t                  ctrl_i,
    input logic      [Slices-1:0] walk_valid_i,
    input walk_req_t [Slices-1:0] walk_i,
    input logic                   result_ready_i,
    input logic                   mem_req_ready_i,
    input logic                   mem_rsp_valid_i,
    input mem_rsp_t               mem_rsp_i,
    input logic                   inv_valid_i,
    input inv_t                   inv_i,
    input epoch_t                 epoch_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.NumSlices = Slices;
    cfg.AxiIds = 4;
    cfg.VsNonLeafEntries = CacheEntries;
    cfg.GNonLeafEntries = CacheEntries;
    cfg.GLeafEntries = CacheEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam int unsigned Walkers = FvCfg.NumWalkers;
  localparam int unsigned StallWidth = $clog2(ReadyStall + MemReadyStall + 2);
  localparam int unsigned MemWaitWidth = $clog2(MemLatency + 1);
  localparam int unsigned Keys = 1 << SliceMissIdWidth;

  // Bits of a walk request kept in the narrow proofs
  function automatic walk_req_t walk_mask();
    walk_req_t mask;
    mask = '0;
    mask.slice = '1;
    mask.miss_id = '1;
    mask.core = '1;
    for (int unsigned level = 0; level < 4; level++) mask.vpn[9*level] = 1'b1;
    mask.vpn[VpnWidth-1] = 1'b1;
    mask.access = access_e'('1);
    mask.hlvx = 1'b1;
    mask.ctx = '1;
    mask.ctx.satp_asid = asid_t'(1);
    mask.ctx.vsatp_asid = asid_t'(1);
    mask.ctx.hgatp_vmid = vmid_t'(1);
    mask.ctx.satp_ppn = '0;
    mask.ctx.vsatp_ppn = '0;
    mask.ctx.hgatp_ppn = '0;
    mask.epoch = '1;
    return mask;
  endfunction

  // Bits of a PTE kept: flags, the low page-number bits, one reserved bit, PBMT and N
  function automatic mem_rsp_t rsp_mask();
    mem_rsp_t mask;
    mask = '0;
    mask.src = '1;
    mask.fault = 1'b1;
    mask.data[13:0] = '1;
    mask.data[54] = 1'b1;
    mask.data[63:61] = '1;
    return mask;
  endfunction

  walk_req_t [Slices-1:0] walk_in;
  mem_rsp_t mem_rsp;

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_walk_in
    assign walk_in[slice] = Narrow ? (walk_i[slice] & walk_mask()) : walk_i[slice];
  end
  assign mem_rsp = Narrow ? (mem_rsp_i & rsp_mask()) : mem_rsp_i;

  logic                           walk_valid    [Slices];
  walk_req_t                      walk          [Slices];
  logic                           walk_ready    [Slices];
  logic                           result_valid;
  walk_rsp_t                      result;
  logic                           mem_req_valid;
  mem_req_t                       mem_req;
  logic                           inv_ack;
  logic      [BusyCountWidth-1:0] busy;
  logic                           walk_starving;

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_walk
    assign walk_valid[slice] = walk_valid_i[slice];
    assign walk[slice] = walk_in[slice];
  end

  alp_walk_sched #(
      .Cfg(FvCfg)
  ) dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ctrl_i         (ctrl_i),
      .walk_valid_i   (walk_valid),
      .walk_i         (walk),
      .walk_ready_o   (walk_ready),
      .result_valid_o (result_valid),
      .result_o       (result),
      .result_ready_i (result_ready_i),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready_i),
      .mem_rsp_valid_i(mem_rsp_valid_i),
      .mem_rsp_i      (mem_rsp),
      .inv_valid_i    (Invalidations && inv_valid_i),
      .inv_i          (inv_i),
      .inv_ack_o      (inv_ack),
      .epoch_i        (epoch_i),
      .busy_o         (busy),
      .walk_starving_o(walk_starving)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);

  // Settings hold still
  ctrl_t ctrl_q;

  always_ff @(posedge clk_i) ctrl_q <= ctrl_i;

  assume_ctrl_stable :
  assume property (@(posedge clk_i) !started_q || ctrl_i == ctrl_q);

  // Each slice holds a stalled request and has one walk per miss entry
  logic      [Slices-1:0]           walk_held_q;
  walk_req_t [Slices-1:0]           walk_held_req_q;
  logic      [Slices-1:0][Keys-1:0] walk_busy_q;
  logic      [Slices-1:0]           walks_idle;

  always_ff @(posedge clk_i) begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      if (!rst_ni) begin
        walk_held_q[slice] <= 1'b0;
        walk_busy_q[slice] <= '0;
      end else begin
        walk_held_q[slice] <= walk_valid_i[slice] && !walk_ready[slice];
        if (result_valid && result_ready_i && int'(result.slice) == slice) begin
          walk_busy_q[slice][result.miss_id] <= 1'b0;
        end
        if (walk_valid_i[slice] && walk_ready[slice]) begin
          walk_busy_q[slice][walk_in[slice].miss_id] <= 1'b1;
        end
      end
      walk_held_req_q[slice] <= walk_in[slice];
    end
  end

  always_comb begin
    for (int unsigned slice = 0; slice < Slices; slice++) begin
      walks_idle[slice] = walk_busy_q[slice] == '0;
    end
  end

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice_rules
    assume_walk_held :
    assume property (@(posedge clk_i)
        !walk_held_q[slice] ||
        (walk_valid_i[slice] && walk_in[slice] == walk_held_req_q[slice]));
    assume_walk_entry_free :
    assume property (@(posedge clk_i)
        !walk_valid_i[slice] || walk_held_q[slice] ||
        !walk_busy_q[slice][walk_in[slice].miss_id]);
    assume_walk_slice :
    assume property (@(posedge clk_i) int'(walk_in[slice].slice) == slice);
    assume_walk_single :
    assume property (@(posedge clk_i)
        !SingleWalk || !walk_valid_i[slice] || walk_held_q[slice] || walks_idle == '1);
    assume_walk_regime :
    assume property (@(posedge clk_i) !walk_valid_i[slice] || in_regime(walk_in[slice]));
  end

  // Pin the regime and the table formats
  function automatic logic in_regime(walk_req_t request);
    case (Regime)
      1, 2: begin
        return request.ctx.priv != PRIV_M && !request.ctx.virt &&
            request.ctx.satp_mode == ((Regime == 1) ? AtpSv39 : AtpSv48);
      end
      3, 4: begin
        return request.ctx.priv != PRIV_M && request.ctx.virt &&
            request.ctx.vsatp_mode == AtpBare &&
            request.ctx.hgatp_mode == ((Regime == 3) ? AtpSv39 : AtpSv48);
      end
      5, 6: begin
        return request.ctx.priv != PRIV_M && request.ctx.virt &&
            request.ctx.vsatp_mode == ((Regime == 5) ? AtpSv39 : AtpSv48) &&
            request.ctx.hgatp_mode == ((Regime == 5) ? AtpSv39 : AtpSv48);
      end
      default: return 1'b1;
    endcase
  endfunction


  // Result and memory-request ready within the stall limit
  logic [StallWidth-1:0] result_stall_q;
  logic [StallWidth-1:0] mem_stall_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      result_stall_q <= '0;
      mem_stall_q <= '0;
    end else begin
      result_stall_q <= (result_valid && !result_ready_i) ? result_stall_q + 1'b1 : '0;
      mem_stall_q <= (mem_req_valid && !mem_req_ready_i) ? mem_stall_q + 1'b1 : '0;
    end
  end

  assume_result_ready :
  assume property (@(posedge clk_i) result_stall_q < ReadyStall || result_ready_i);
  assume_mem_ready :
  assume property (@(posedge clk_i) mem_stall_q < MemReadyStall || mem_req_ready_i);

  // Memory answers each access once, a cycle or more later and within the latency
  logic [     Walkers-1:0] mem_owed_q;
  logic [MemWaitWidth-1:0] mem_age_q  [Walkers];
  logic                    mem_late;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mem_owed_q <= '0;
      for (int unsigned walker = 0; walker < Walkers; walker++) mem_age_q[walker] <= '0;
    end else begin
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (mem_owed_q[walker] && mem_age_q[walker] != MemLatency) begin
          mem_age_q[walker] <= mem_age_q[walker] + 1'b1;
        end
        if (mem_rsp_valid_i && int'(mem_rsp.src) == walker) mem_owed_q[walker] <= 1'b0;
        if (mem_req_valid && mem_req_ready_i && int'(mem_req.src) == walker) begin
          mem_owed_q[walker] <= 1'b1;
          mem_age_q[walker]  <= '0;
        end
      end
    end
  end

  always_comb begin
    mem_late = 1'b0;
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      if (mem_owed_q[walker] && mem_age_q[walker] >= MemLatency) mem_late = 1'b1;
    end
  end

  // Count compares that memory refuses, within the budget
  if (LimitCompares) begin : gen_compare_budget
    localparam int unsigned FailWidth = $clog2(FailedCompares + 2);

    logic [  Walkers-1:0] amo_owed_q;
    logic [XlenWidth-1:0] amo_compare_q  [Walkers];
    logic [FailWidth-1:0] failed_q;
    logic                 compare_failed;

    always_comb begin
      compare_failed = 1'b0;
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (mem_rsp_valid_i && int'(mem_rsp.src) == walker && amo_owed_q[walker] &&
            !mem_rsp.fault && mem_rsp.data != amo_compare_q[walker]) begin
          compare_failed = 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        amo_owed_q <= '0;
        failed_q   <= '0;
      end else begin
        if (compare_failed && failed_q != FailedCompares) failed_q <= failed_q + 1'b1;
        for (int unsigned walker = 0; walker < Walkers; walker++) begin
          if (mem_rsp_valid_i && int'(mem_rsp.src) == walker) amo_owed_q[walker] <= 1'b0;
          if (mem_req_valid && mem_req_ready_i && int'(mem_req.src) == walker) begin
            amo_owed_q[walker] <= mem_req.kind == MEM_PTE_AMO;
          end
        end
      end
      for (int unsigned walker = 0; walker < Walkers; walker++) begin
        if (mem_req_valid && mem_req_ready_i && int'(mem_req.src) == walker) begin
          amo_compare_q[walker] <= mem_req.compare;
        end
      end
    end

    assume_compare_budget :
    assume property (@(posedge clk_i) !compare_failed || failed_q < FailedCompares);
  end

  assume_mem_rsp_owed :
  assume property (@(posedge clk_i)
      !mem_rsp_valid_i || (int'(mem_rsp.src) < Walkers && mem_owed_q[mem_rsp.src]));
  assume_mem_rsp_latency :
  assume property (@(posedge clk_i) !mem_late || mem_rsp_valid_i);

  // Invalidation channel: level request with a stable payload, held until its ack
  logic inv_valid_q;
  inv_t inv_q;
  logic inv_acked_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inv_valid_q <= 1'b0;
      inv_acked_q <= 1'b0;
    end else begin
      inv_valid_q <= inv_valid_i;
      inv_acked_q <= inv_valid_i && (inv_acked_q || inv_ack);
    end
    inv_q <= inv_i;
  end

  assume_inv_stable :
  assume property (@(posedge clk_i) !(inv_valid_q && inv_valid_i) || inv_i == inv_q);
  assume_inv_held :
  assume property (@(posedge clk_i) !inv_valid_q || inv_acked_q || inv_valid_i);

  // The rule's registers and the scheduler's follow the same channel from reset
  if (ChannelLink) begin : gen_channel_link
    helper_channel_link :
    assert property (@(posedge clk_i)
        !rst_ni || (inv_valid_q == dut.inv_seen_q && inv_acked_q == dut.inv_acked_q));
  end

`ifdef ALP_WALK_HOLD_LINK
  // Tie the context hold count of the scheduler properties to the one of the progress
  // properties, which runs a cycle ahead, so the progress invariants bound it
  logic [Walkers-1:0] hold_linked;

  always_comb begin
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      hold_linked[walker] = dut.ctx_q[walker].phase == alp_walk_pkg::PH_IDLE ||
          int'(dut.u_walk_sched_props.hold_q[walker]) + 1 ==
          int'(dut.u_walk_bound_props.hold_q[walker]);
    end
  end

  helper_hold_link :
  assert property (@(posedge clk_i) !rst_ni || hold_linked == '1);

  // Held walks keep the pinned regime
  logic shapes_ok;

  always_comb begin
    shapes_ok = !dut.intake_valid_q || in_regime(dut.intake_q);
    for (int unsigned walker = 0; walker < Walkers; walker++) begin
      if (dut.ctx_q[walker].phase != alp_walk_pkg::PH_IDLE) begin
        case (Regime)
          1, 2: begin
            if (dut.ctx_q[walker].regime != REGIME_SINGLE ||
                dut.ctx_q[walker].vs_wide != (Regime == 2)) begin
              shapes_ok = 1'b0;
            end
          end
          3, 4: begin
            if (dut.ctx_q[walker].regime != REGIME_GONLY ||
                dut.ctx_q[walker].g_wide != (Regime == 4)) begin
              shapes_ok = 1'b0;
            end
          end
          default: ;
        endcase
      end
    end
  end

  helper_regime_kept :
  assert property (@(posedge clk_i) !rst_ni || shapes_ok);
`endif

endmodule
