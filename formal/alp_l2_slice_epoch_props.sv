// L2 slice fill epoch properties
module alp_l2_slice_epoch_props
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned CoreWidth = NumCores > 1 ? $clog2(NumCores) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Request-link buffers and fill links
    input logic      req_valid_i [NumCores],
    input miss_req_t req_i       [NumCores],
    input logic      req_pop_i   [NumCores],
    input logic      fill_valid_i[NumCores],
    input l1_fill_t  fill_i      [NumCores],
    input logic      fill_ready_i[NumCores],

    // Invalidation channel
    input logic   inv_valid_i,
    input epoch_t epoch_i,

    // Miss followed by the proof, any value held from reset
    input logic        [CoreWidth-1:0] watch_core_i,
    input l1_miss_id_t                 watch_miss_i
);

  logic calm;
  logic taken [NumCores];
  logic filled[NumCores];

  assign calm = !inv_valid_i;

  for (genvar core = 0; core < NumCores; core++) begin : gen_links
    assign taken[core]  = req_valid_i[core] && req_pop_i[core];
    assign filled[core] = fill_valid_i[core] && fill_ready_i[core];
  end

  // Mark the misses popped after the channel has been idle for a whole cycle, until their
  // fill. An L1 allocates a miss entry at least a cycle before the slice can pop its miss.
  logic          calm_q;
  l1_miss_mask_t fresh_q[NumCores];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calm_q <= 1'b0;
      for (int unsigned core = 0; core < NumCores; core++) fresh_q[core] <= '0;
    end else begin
      calm_q <= calm;
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (!calm) begin
          fresh_q[core] <= '0;
        end else begin
          fresh_q[core] <= (fresh_q[core] & ~(filled[core] ? fill_i[core].waiters : '0)) |
              (taken[core] && calm_q ? l1_miss_mask_t'(1) << req_i[core].miss_id : '0);
        end
      end
    end
  end

`ifdef FORMAL
  // Follow the watched miss only
  logic     watch_fresh;
  logic     watch_filled;
  l1_fill_t watch_fill;

  always_comb begin
    watch_fresh  = 1'b0;
    watch_filled = 1'b0;
    watch_fill   = '0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (CoreWidth'(core) == watch_core_i) begin
        watch_fresh  = fresh_q[core][watch_miss_i];
        watch_filled = filled[core] && fill_i[core].waiters[watch_miss_i];
        watch_fill   = fill_i[core];
      end
    end
  end

  fill_epoch :
  assert property (@(posedge clk_i)
      !rst_ni || !calm || !watch_filled || !watch_fresh || watch_fill.fill.epoch == epoch_i);
`else
  logic unused_watch;
  assign unused_watch = ^{watch_core_i, watch_miss_i};

  // A fill sent while the channel is idle carries the epoch counter if it names such a miss
  for (genvar core = 0; core < NumCores; core++) begin : gen_checks
    alp_l2_slice_fill_epoch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        calm && filled[core] && (fill_i[core].waiters & fresh_q[core]) != '0 |->
        fill_i[core].fill.epoch == epoch_i);
  end
`endif

endmodule
