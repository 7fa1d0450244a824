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
    input logic       fence_valid_i  [2],
    input fence_req_t fence_i        [2],
    input logic       cmd_valid_i,
    input ppn_t       cmd_hpa_first_i,
    input ppn_t       cmd_hpa_last_i,
    input logic       walk_starving_i,
    input logic       core_ack_i     [2],
    input logic       slice_ack_i    [1],
    input logic       walk_ack_i,
    input logic       tag_ack_i
);

  function automatic alp_cfg_t small_cfg();
    alp_cfg_t cfg = alp_fv_pkg::proof_cfg(Cfg, 2);
    cfg.FenceQueueDepth = QueueDepth;
    return cfg;
  endfunction

  localparam alp_cfg_t FvCfg = small_cfg();
  localparam int unsigned AckTargets = FvCfg.NumCores + FvCfg.NumSlices + 2;
  localparam int unsigned Outstanding = FvCfg.LinkDepth + QueueDepth + 2;

  // Controller and network
  logic                        hold;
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
      .cmd_hpa_first_i  (cmd_hpa_first_i),
      .cmd_hpa_last_i   (cmd_hpa_last_i),
      .cmd_ready_o      (cmd_ready),
      .cmd_done_o       (cmd_done),
      .walk_starving_i  (walk_starving_i),
      .hold_o           (hold),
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
      .core_fence_i          (fence_i),
      .core_fence_ack_valid_o(fence_ack_valid),
      .core_fence_ack_o      (fence_ack)
  );

  logic [AckTargets-1:0] target_ack;

  alp_shootdown_hold_props u_hold_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .starving_i(walk_starving_i),
      .hold_i    (hold),
      .running_i (u_shootdown.running_q)
  );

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
      .fence_i          (fence_i),
      .fence_ack_valid_i(fence_ack_valid),
      .fence_ack_i      (fence_ack),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_i      (cmd_ready),
      .cmd_hpa_first_i  (cmd_hpa_first_i),
      .cmd_hpa_last_i   (cmd_hpa_last_i),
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

  // A published hold has an operation waiting and none running, and no push overwrites a
  // waiting head, so the fence queues hold their count between the pointers
  logic helper_hold;
  logic [1:0] queue_consistent;

  for (genvar core = 0; core < 2; core++) begin : gen_queue_helper
    assign queue_consistent[core] = 32'(u_shootdown.gen_queue[core].count_q) <= QueueDepth &&
        32'(u_shootdown.gen_queue[core].write_q) ==
        (32'(u_shootdown.gen_queue[core].read_q) + 32'(u_shootdown.gen_queue[core].count_q)) %
        QueueDepth;
  end

  logic running_sourced;

  assign running_sourced = !u_shootdown.running_q || (u_shootdown.source_q == 2 ?
      u_shootdown.command_valid_q : u_shootdown.source_q < 2 &&
      u_shootdown.request[u_shootdown.source_q]);
  assign helper_hold = (!hold || (!u_shootdown.running_q && u_shootdown.request != '0)) &&
      queue_consistent == '1 && running_sourced;

  helper_shootdown_hold :
  assert property (@(posedge clk_i) !rst_ni || helper_hold);

`ifdef ALP_SHOOTDOWN_ORDER
  // Helper invariants for induction, tying the shadow queues to the link buffers, the
  // controller's fence queues and the acknowledgment registers
  localparam int unsigned Depth = QueueDepth;

  logic [1:0] shadow_match;
  logic       seen;

  // The targets have seen the running operation from its second cycle at the channel on
  assign seen = inv_valid && u_props.valid_q;
  logic command_match;
  logic running_match;

  for (genvar core = 0; core < 2; core++) begin : gen_shadow
    always_comb begin
      int unsigned out_count;
      int unsigned ack_count;
      int unsigned queue_count;
      int unsigned link_count;
      int unsigned position;
      logic ok;
      logic head_running;
      out_count = int'(fence_ack_valid[core]);
      ack_count = int'(u_shootdown.gen_queue[core].ack_valid_q);
      queue_count = int'(u_shootdown.gen_queue[core].count_q);
      link_count = int'(u_inv_net.gen_fence[core].u_fence_buf.count_q);
      head_running = u_shootdown.running_q && u_shootdown.source_q == 2'(core);
      ok = int'(u_order_props.gen_core[core].count_q) ==
          out_count + ack_count + queue_count + link_count && queue_count <= Depth &&
          link_count <= FvCfg.LinkDepth;
      for (int unsigned slot = 0; slot < Outstanding; slot++) begin
        fence_req_t shadow;
        logic presented;
        logic done;
        logic operation;
        shadow = u_order_props.gen_core[core].fence_q[slot];
        presented = u_order_props.gen_core[core].presented_q[slot];
        done = u_order_props.gen_core[core].done_q[slot];
        operation = shadow.op != FENCE_INVAL_IR;
        if (slot < out_count) begin
          ok = ok && shadow.id == fence_ack[core].id && presented == operation && done == operation;
        end else if (slot < out_count + ack_count) begin
          ok = ok && shadow.id == u_shootdown.gen_queue[core].ack_q.id &&
              presented == operation && done == operation;
        end else if (slot < out_count + ack_count + queue_count) begin
          position = slot - out_count - ack_count;
          ok = ok && shadow == u_shootdown.gen_queue[core].slot_q[
              (int'(u_shootdown.gen_queue[core].read_q) + position) % Depth];
          if (position == 0) begin
            ok = ok && presented == (operation && head_running && seen) &&
                done == (operation && head_running && seen &&
                u_props.acked_q == AllAcked) && (!head_running || operation);
          end else begin
            ok = ok && !presented && !done;
          end
        end else if (slot < out_count + ack_count + queue_count + link_count) begin
          position = slot - out_count - ack_count - queue_count;
          ok = ok && shadow == u_inv_net.gen_fence[core].u_fence_buf.slot_q[position] &&
              !presented && !done;
        end
      end
      if (head_running) ok = ok && queue_count != 0;
      ok = ok && int'(u_inv_net.gen_fence[core].u_fence_buf.credits_q) + link_count ==
          FvCfg.LinkDepth && int'(u_shootdown.gen_queue[core].write_q) ==
          (int'(u_shootdown.gen_queue[core].read_q) + queue_count) % Depth;
      shadow_match[core] = ok;
    end
  end

  // The running operation is the one its source asked for
  always_comb begin
    inv_t expected;
    expected = u_shootdown.next_operation;
    running_match = 1'b1;
    if (u_shootdown.running_q) begin
      if (u_shootdown.source_q == 2'(CommandSource)) begin
        running_match = u_shootdown.command_valid_q &&
            u_shootdown.operation_q.op == INV_TAG_POLICY && u_shootdown.operation_q.global_op &&
            u_shootdown.operation_q.hpa_first == u_shootdown.command_first_q &&
            u_shootdown.operation_q.hpa_last == u_shootdown.command_last_q;
      end else begin
        for (int unsigned core = 0; core < 2; core++) begin
          if (u_shootdown.source_q == 2'(core)) begin
            expected = u_shootdown.fence_operation(u_shootdown.head[core], core_id_t'(core));
            expected.epoch = u_shootdown.operation_q.epoch;
            running_match = u_shootdown.operation_q == expected;
          end
        end
      end
      running_match = running_match && u_shootdown.source_q <= 2'(CommandSource);
    end
    if (inv_valid && u_shootdown.running_q)
      running_match = running_match && inv == u_shootdown.operation_q;
  end

  // The shadow command is the controller's, until it is reported done
  assign command_match = u_order_props.valid_q == u_props.valid_q &&
      u_order_props.acked_q == u_props.acked_q && u_order_props.command_q == (u_shootdown.command_valid_q ||
      (u_shootdown.done_q && u_shootdown.source_q == 2'(CommandSource))) &&
      (!u_shootdown.command_valid_q || (u_order_props.command_first_q == u_shootdown.command_first_q &&
       u_order_props.command_last_q == u_shootdown.command_last_q)) &&
      u_order_props.command_presented_q == (u_order_props.command_q &&
      ((u_shootdown.running_q && u_shootdown.source_q == 2'(CommandSource) && seen) ||
       (u_shootdown.done_q && u_shootdown.source_q == 2'(CommandSource)))) &&
      u_order_props.command_done_q == (u_order_props.command_q &&
      ((u_shootdown.running_q && u_shootdown.source_q == 2'(CommandSource) && seen &&
        u_props.acked_q == AllAcked) ||
       (u_shootdown.done_q && u_shootdown.source_q == 2'(CommandSource))));

  helper_shadow :
  assert property (@(posedge clk_i) !rst_ni || shadow_match == '1);
  helper_running :
  assert property (@(posedge clk_i) !rst_ni || running_match);
  helper_command :
  assert property (@(posedge clk_i) !rst_ni || command_match);
`endif

endmodule
