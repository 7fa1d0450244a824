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
    input epoch_t    epoch_i,
    input logic      watch_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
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

  // Channel: one operation at a time, stable until it leaves, numbered one past the
  // epoch counter, which moves in the cycle the operation leaves
  logic   valid_q;
  inv_t   inv_q;
  epoch_t epoch_q;
  logic   acked_q;

  always_ff @(posedge clk_i) begin
    valid_q <= rst_ni && inv_valid_i;
    acked_q <= rst_ni && inv_valid_i && (acked_q || inv_ack);
    inv_q   <= inv_i;
    epoch_q <= epoch_i;
  end

  assume_inv_stable :
  assume property (@(posedge clk_i) !(valid_q && inv_valid_i) || inv_i == inv_q);
  assume_inv_held :
  assume property (@(posedge clk_i) !valid_q || acked_q || inv_valid_i);
  assume_inv_number :
  assume property (@(posedge clk_i) !inv_valid_i || valid_q || inv_i.epoch == epoch_i + 1'b1);
  assume_epoch_step :
  assume property (@(posedge clk_i)
      !started_q || !rst_ni || epoch_i == epoch_q + epoch_t'(valid_q && !inv_valid_i));

  // Items trail the counter by at most 126, or lead it by one, so that they stay
  // inside the modulo compare window of the operation after the counter
  epoch_t walk_lag;
  epoch_t fill_lag;
  assign walk_lag = epoch_i - walk_i.fill.epoch + 1'b1;
  assign fill_lag = epoch_i - fill.fill.epoch + 1'b1;

  assume_walk_window :
  assume property (@(posedge clk_i) !walk_valid_i || walk_lag <= epoch_t'(127));
  assume_fill_window :
  assume property (@(posedge clk_i) !fill_valid || fill_lag <= epoch_t'(127));

  // Memory answers only reads it has taken, once each
  logic [FvCfg.TagContexts-1:0] owed_q;
  logic [MemSrcIdWidth-2:0] request_context;
  logic [MemSrcIdWidth-2:0] response_context;

  assign request_context  = mem_req.src[MemSrcIdWidth-2:0];
  assign response_context = mem_rsp_i.src[MemSrcIdWidth-2:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_q <= '0;
    end else begin
      for (int unsigned index = 0; index < FvCfg.TagContexts; index++) begin
        if (mem_req_valid && mem_req_ready_i && request_context == index) owed_q[index] <= 1'b1;
        if (mem_rsp_valid_i && response_context == index) owed_q[index] <= 1'b0;
      end
    end
  end

  assume_response_owed :
  assume property (@(posedge clk_i) !mem_rsp_valid_i || (mem_rsp_i.src[MemSrcIdWidth-1] &&
      int'(response_context) < int'(FvCfg.TagContexts) && owed_q[response_context]));

`ifdef ALP_TAG_TIME
  // Memory takes every read at once and answers it within MemLatency cycles
  localparam int unsigned MemLatency = `ALP_TAG_MEM_LATENCY;
  localparam int unsigned ResultStall = `ALP_TAG_RESULT_STALL;

  logic [7:0] read_age_q[FvCfg.TagContexts];

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < FvCfg.TagContexts; index++) begin
      if (!rst_ni || !owed_q[index]) read_age_q[index] <= 8'd1;
      else if (read_age_q[index] != '1) read_age_q[index] <= read_age_q[index] + 1'b1;
    end
  end

  logic [FvCfg.TagContexts-1:0] read_due;

  always_comb begin
    for (int unsigned index = 0; index < FvCfg.TagContexts; index++) begin
      read_due[index] = owed_q[index] && 32'(read_age_q[index]) >= MemLatency;
    end
  end

  assume_mem_ready :
  assume property (@(posedge clk_i) mem_req_ready_i);
  for (genvar index = 0; index < FvCfg.TagContexts; index++) begin : gen_latency
    assume_mem_latency :
    assume property (@(posedge clk_i)
        !read_due[index] || (mem_rsp_valid_i && response_context == index));
  end

  // The slice takes an offered result within ResultStall cycles
  logic [7:0] stall_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !fill_valid || fill_ready_i) stall_q <= '0;
    else if (stall_q != '1) stall_q <= stall_q + 1'b1;
  end

  assume_result_stall :
  assume property (@(posedge clk_i) !fill_valid || 32'(stall_q) < ResultStall || fill_ready_i);

`ifdef ALP_TAG_OPS_OFF
  assume_no_operations :
  assume property (@(posedge clk_i) !inv_valid_i);
`endif
`endif

`ifdef ALP_TAG_STALE
  // Follow one tag-policy operation
  assume_watch_once :
  assume property (@(posedge clk_i) !watch_i || !dut.u_tag_stale_props.tracking_q);
`else
  logic unused_watch;
  assign unused_watch = watch_i;
`endif

endmodule
