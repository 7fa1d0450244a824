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
    parameter int unsigned MemLatency = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input ctrl_t     ctrl_i,
    input logic      walk_valid_i,
    input walk_req_t walk_i,
    input logic      result_ready_i,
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
    cfg.AxiIds = 4;
    cfg.VsNonLeafEntries = CacheEntries;
    cfg.GNonLeafEntries = CacheEntries;
    cfg.GLeafEntries = CacheEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam int unsigned Walkers = FvCfg.NumWalkers;
  localparam int unsigned StallWidth = $clog2(ReadyStall + 1);
  localparam int unsigned MemWaitWidth = $clog2(MemLatency + 1);
  localparam int unsigned Keys = 1 << SliceMissIdWidth;

  logic                             walk_valid      [1];
  walk_req_t                        walk            [1];
  logic                             walk_ready      [1];
  logic                             result_valid;
  walk_rsp_t                        result;
  logic                             mem_req_valid;
  mem_req_t                         mem_req;
  logic                             inv_ack;
  logic      [BusyCountWidth-1:0]   busy;
  logic                             walk_starving;

  assign walk_valid[0] = walk_valid_i;
  assign walk[0] = walk_i;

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
      .mem_rsp_i      (mem_rsp_i),
      .inv_valid_i    (inv_valid_i),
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

  // The slice holds a stalled request and has one walk per miss entry
  logic            walk_held_q;
  walk_req_t       walk_held_req_q;
  logic [Keys-1:0] walk_busy_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      walk_held_q <= 1'b0;
      walk_busy_q <= '0;
    end else begin
      walk_held_q <= walk_valid_i && !walk_ready[0];
      if (result_valid && result_ready_i) walk_busy_q[result.miss_id] <= 1'b0;
      if (walk_valid_i && walk_ready[0]) walk_busy_q[walk_i.miss_id] <= 1'b1;
    end
    walk_held_req_q <= walk_i;
  end

  assume_walk_held :
  assume property (@(posedge clk_i) !walk_held_q || (walk_valid_i && walk_i == walk_held_req_q));
  assume_walk_entry_free :
  assume property (@(posedge clk_i) !walk_valid_i || walk_held_q || !walk_busy_q[walk_i.miss_id]);
  assume_walk_slice :
  assume property (@(posedge clk_i) walk_i.slice == '0);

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
  assume property (@(posedge clk_i) mem_stall_q < ReadyStall || mem_req_ready_i);

  // Memory answers each access once, a cycle or more later and within the latency
  logic [     Walkers-1:0] mem_owed_q;
  logic [MemWaitWidth-1:0] mem_age_q [Walkers];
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
        if (mem_rsp_valid_i && int'(mem_rsp_i.src) == walker) mem_owed_q[walker] <= 1'b0;
        if (mem_req_valid && mem_req_ready_i && int'(mem_req.src) == walker) begin
          mem_owed_q[walker] <= 1'b1;
          mem_age_q[walker] <= '0;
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

  assume_mem_rsp_owed :
  assume property (@(posedge clk_i)
      !mem_rsp_valid_i || (int'(mem_rsp_i.src) < Walkers && mem_owed_q[mem_rsp_i.src]));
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

endmodule
