// Shootdown controller proof harness
module alp_shootdown_fv
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type fence_req_t = alp_pkg::fence_req_t,
    parameter type fence_ack_t = alp_pkg::fence_ack_t,
    parameter int unsigned QueueDepth = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Free stimulus
    input logic       fence_valid_i   [2],
    input fence_req_t fence_free_i    [2],
    input logic       cmd_valid_i,
    input ppn_t       cmd_first_free_i,
    input ppn_t       cmd_last_free_i,
    input logic       walk_starving_i,
    input logic       core_ack_i      [2],
    input logic       slice_ack_i     [1],
    input logic       walk_ack_i,
    input logic       tag_ack_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = Cfg;
    cfg.NumCores = 2;
    cfg.NumSlices = 1;
    cfg.NumWalkers = 2;
    cfg.TagContexts = 2;
    cfg.FenceQueueDepth = QueueDepth;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam int unsigned AckTargets = FvCfg.NumCores + FvCfg.NumSlices + 2;
  localparam int unsigned Outstanding = FvCfg.LinkDepth + QueueDepth + 2;

  // Fences and commands, cut to a few free bits of each carried field for the order proof
  fence_req_t fence         [2];
  ppn_t       command_first;
  ppn_t       command_last;

`ifdef ALP_SHOOTDOWN_ORDER
  function automatic fence_req_t narrow_fence(fence_req_t fence);
    fence_req_t narrow;
    narrow = fence;
    narrow.addr = '0;
    narrow.addr[XlenWidth-1] = fence.addr[XlenWidth-1];
    narrow.addr[PageOffsetWidth] = fence.addr[PageOffsetWidth];
    narrow.asid = AsidWidth'(fence.asid[0]);
    narrow.vmid = VmidWidth'(fence.vmid[0]);
    return narrow;
  endfunction

  assign fence[0] = narrow_fence(fence_free_i[0]);
  assign fence[1] = narrow_fence(fence_free_i[1]);
  assign command_first = {cmd_first_free_i[PpnWidth-1], (PpnWidth - 2)'(0), cmd_first_free_i[0]};
  assign command_last = {cmd_last_free_i[PpnWidth-1], (PpnWidth - 2)'(0), cmd_last_free_i[0]};
`else
  assign fence = fence_free_i;
  assign command_first = cmd_first_free_i;
  assign command_last = cmd_last_free_i;
`endif

  // Controller and network
  logic                        ctrl_inv_valid;
  inv_t                        ctrl_inv;
  epoch_t                      ctrl_epoch;
  logic       [AckTargets-1:0] ctrl_ack;
  logic                        ctrl_fence_valid    [2];
  fence_req_t                  ctrl_fence          [2];
  logic                        ctrl_fence_pop      [2];
  logic                        ctrl_fence_ack_valid[2];
  fence_ack_t                  ctrl_fence_ack      [2];
  logic                        cmd_ready;
  logic                        cmd_done;
  logic                        start;
  logic                        done;
  logic                        inv_valid;
  inv_t                        inv;
  epoch_t                      epoch;
  logic                        fence_ready         [2];
  logic                        fence_ack_valid     [2];
  fence_ack_t                  fence_ack           [2];

  alp_shootdown #(
      .Cfg        (FvCfg),
      .inv_t      (inv_t),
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
      .cmd_valid_i      (cmd_valid_i),
      .cmd_hpa_first_i  (command_first),
      .cmd_hpa_last_i   (command_last),
      .cmd_ready_o      (cmd_ready),
      .cmd_done_o       (cmd_done),
      .walk_starving_i  (walk_starving_i),
      .inv_valid_o      (ctrl_inv_valid),
      .inv_o            (ctrl_inv),
      .epoch_o          (ctrl_epoch),
      .ack_i            (ctrl_ack),
      .start_o          (start),
      .done_o           (done)
  );

  alp_inv_net #(
      .Cfg        (FvCfg),
      .inv_t      (inv_t),
      .fence_req_t(fence_req_t),
      .fence_ack_t(fence_ack_t)
  ) u_inv_net (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .ctrl_inv_valid_i      (ctrl_inv_valid),
      .ctrl_inv_i            (ctrl_inv),
      .ctrl_epoch_i          (ctrl_epoch),
      .ctrl_ack_o            (ctrl_ack),
      .ctrl_fence_valid_o    (ctrl_fence_valid),
      .ctrl_fence_o          (ctrl_fence),
      .ctrl_fence_pop_i      (ctrl_fence_pop),
      .ctrl_fence_ack_valid_i(ctrl_fence_ack_valid),
      .ctrl_fence_ack_i      (ctrl_fence_ack),
      .inv_valid_o           (inv_valid),
      .inv_o                 (inv),
      .epoch_o               (epoch),
      .core_ack_i            (core_ack_i),
      .slice_ack_i           (slice_ack_i),
      .walk_ack_i            (walk_ack_i),
      .tag_ack_i             (tag_ack_i),
      .core_fence_ready_o    (fence_ready),
      .core_fence_valid_i    (fence_valid_i),
      .core_fence_i          (fence),
      .core_fence_ack_valid_o(fence_ack_valid),
      .core_fence_ack_o      (fence_ack)
  );

  logic [AckTargets-1:0] target_ack;

  assign target_ack = {tag_ack_i, walk_ack_i, slice_ack_i[0], core_ack_i[1], core_ack_i[0]};

  alp_shootdown_props #(
      .Cfg  (FvCfg),
      .inv_t(inv_t)
  ) u_props (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .inv_valid_i(inv_valid),
      .inv_i      (inv),
      .epoch_i    (epoch),
      .ack_i      (target_ack)
  );

`ifdef ALP_SHOOTDOWN_ORDER
  alp_shootdown_order_props #(
      .Cfg        (FvCfg),
      .inv_t      (inv_t),
      .fence_req_t(fence_req_t),
      .fence_ack_t(fence_ack_t),
      .Outstanding(Outstanding)
  ) u_order_props (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .fence_valid_i    (fence_valid_i),
      .fence_ready_i    (fence_ready),
      .fence_i          (fence),
      .fence_ack_valid_i(fence_ack_valid),
      .fence_ack_i      (fence_ack),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_i      (cmd_ready),
      .cmd_hpa_first_i  (command_first),
      .cmd_hpa_last_i   (command_last),
      .cmd_done_i       (cmd_done),
      .inv_valid_i      (inv_valid),
      .inv_i            (inv),
      .ack_i            (target_ack)
  );
`endif

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  assume_reset_first :
  assume property (@(posedge clk_i) started_q || !rst_ni);
  assume_reset_once :
  assume property (@(posedge clk_i) !started_q || rst_ni);


  // Targets acknowledge once, in a cycle after they have seen the operation
  assume_ack_once :
  assume property (@(posedge clk_i) !rst_ni || (target_ack & (u_props.acked_q | ~{AckTargets{
      u_props.valid_q}})) == '0);

  // Controller completions, each after every target has acknowledged
  localparam logic [AckTargets-1:0] AllAcked = '1;
  localparam int unsigned CommandSource = FvCfg.NumCores;

  logic complete_early;
  logic pop_early;
  logic done_early;
  logic complete_q;
  logic [1:0] source_q;

  always_ff @(posedge clk_i) begin
    complete_q <= rst_ni && u_shootdown.complete;
    source_q   <= 2'(u_shootdown.source_q);
  end

  assign complete_early = u_shootdown.complete && u_props.acked_q != AllAcked;
  assign pop_early = (u_shootdown.queue_pop[0] && !u_shootdown.barrier[0] &&
      !(u_shootdown.complete && u_shootdown.source_q == 0)) ||
      (u_shootdown.queue_pop[1] && !u_shootdown.barrier[1] &&
      !(u_shootdown.complete && u_shootdown.source_q == 1));
  assign done_early = cmd_done && !(complete_q && source_q == 2'(CommandSource));

  shootdown_complete_after_acks :
  assert property (@(posedge clk_i) !rst_ni || !complete_early);
  shootdown_pop_after_complete :
  assert property (@(posedge clk_i) !rst_ni || !pop_early);
  shootdown_done_after_complete :
  assert property (@(posedge clk_i) !started_q || !rst_ni || !done_early);

  // Helper invariants for induction, tying the controller to the channel view
  logic helper_number;
  logic helper_acks;

  assign helper_number = (!u_shootdown.running_q ||
      u_shootdown.operation_q.epoch == u_shootdown.epoch_q + 1'b1) &&
      (!inv_valid || inv.epoch == epoch + 1'b1);
  assign helper_acks = (!(u_shootdown.running_q && inv_valid) ||
      (u_shootdown.acked_q | ctrl_ack) == u_props.acked_q) &&
      (!(inv_valid && !u_shootdown.running_q) || u_props.acked_q == AllAcked) &&
      (!(u_shootdown.running_q && !inv_valid) || (u_shootdown.acked_q == '0 && ctrl_ack == '0)) &&
      (u_shootdown.running_q || ctrl_ack == '0);

  helper_shootdown_number :
  assert property (@(posedge clk_i) !rst_ni || helper_number);
  helper_shootdown_acks :
  assert property (@(posedge clk_i) !rst_ni || helper_acks);

endmodule
