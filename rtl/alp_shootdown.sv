// Shootdown controller
module alp_shootdown
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type fence_req_t = alp_pkg::fence_req_t,
    parameter type fence_ack_t = alp_pkg::fence_ack_t,
    localparam int unsigned AckTargets = Cfg.NumCores + Cfg.NumSlices + 2
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Fence buffer heads and acknowledgments
    input  logic       fence_valid_i    [Cfg.NumCores],
    input  fence_req_t fence_i          [Cfg.NumCores],
    output logic       fence_pop_o      [Cfg.NumCores],
    output logic       fence_ack_valid_o[Cfg.NumCores],
    output fence_ack_t fence_ack_o      [Cfg.NumCores],

    // Tag-policy commands
    input  logic cmd_valid_i,
    input  ppn_t cmd_hpa_first_i,
    input  ppn_t cmd_hpa_last_i,
    output logic cmd_ready_o,
    output logic cmd_done_o,

    // A waiter has passed its starving mark, and the hold that keeps new marks back
    input  logic walk_starving_i,
    output logic hold_o,

    // Operation and acknowledgments through the network
    output logic                    inv_valid_o,
    output inv_t                    inv_o,
    output epoch_t                  epoch_o,
    input  logic   [AckTargets-1:0] ack_i,

    // Events
    output logic start_o,
    output logic done_o
);

  localparam int unsigned Sources = Cfg.NumCores + 1;
  localparam int unsigned CommandSource = Cfg.NumCores;
  localparam int unsigned SourceWidth = $clog2(Sources);
  localparam int unsigned QueueDepth = Cfg.FenceQueueDepth;
  localparam int unsigned QueueIndexWidth = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  typedef logic [SourceWidth-1:0] source_t;
  typedef logic [QueueIndexWidth-1:0] queue_index_t;
  typedef logic [QueueCountWidth-1:0] queue_count_t;

  localparam queue_count_t QueueFull = queue_count_t'(QueueDepth);
  localparam queue_index_t QueueLast = queue_index_t'(QueueDepth - 1);
  localparam logic [AckTargets-1:0] AllAcked = '1;

  // Map a fence to its broadcast operation
  // The ID and the page offset of a fence are not part of the broadcast
  // verilator lint_off UNUSEDSIGNAL
  function automatic inv_t fence_operation(fence_req_t fence, core_id_t core);
    inv_t operation;
    operation            = '0;
    operation.global_op  = fence.global_op;
    operation.core       = core;
    operation.addr_valid = fence.addr_valid;
    operation.vpn        = fence.addr[XlenWidth-1:PageOffsetWidth];
    case (fence.op)
      FENCE_HFENCE_VVMA: begin
        operation.op         = INV_HFENCE_VVMA;
        operation.asid_valid = fence.asid_valid;
        operation.asid       = fence.asid;
        operation.vmid_valid = 1'b1;
        operation.vmid       = fence.vmid;
      end
      FENCE_HFENCE_GVMA: begin
        operation.op         = INV_HFENCE_GVMA;
        operation.vmid_valid = fence.vmid_valid;
        operation.vmid       = fence.vmid;
      end
      default: begin
        operation.op         = INV_SFENCE_VMA;
        operation.asid_valid = fence.asid_valid;
        operation.asid       = fence.asid;
      end
    endcase
    return operation;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Fence queue heads
  logic                        head_valid      [Cfg.NumCores];
  fence_req_t                  head            [Cfg.NumCores];
  logic                        queue_pop       [Cfg.NumCores];
  logic                        barrier         [Cfg.NumCores];

  // Command register
  logic                        command_open_q;
  logic                        command_valid_q;
  ppn_t                        command_first_q;
  ppn_t                        command_last_q;

  // Arbitration
  logic       [   Sources-1:0] request;
  logic       [   Sources-1:0] upper_request;
  logic       [   Sources-1:0] pick_from;
  source_t                     pointer_q;
  source_t                     grant;
  logic                        start;
  inv_t                        next_operation;

  // Operation in progress
  logic                        running_q;
  source_t                     source_q;
  inv_t                        operation_q;
  logic       [AckTargets-1:0] acked_q;
  logic                        complete;
  epoch_t                      epoch_q;
  logic                        start_q;
  logic                        done_q;

  // Starvation guard
  logic                        waiting;
  logic                        hold;
  logic                        hold_q;

  // Per-core fence queues
  for (genvar core = 0; core < Cfg.NumCores; core++) begin : gen_queue
    fence_req_t slot_q[QueueDepth];
    queue_index_t read_q;
    queue_index_t write_q;
    queue_count_t count_q;
    logic push;
    logic ack_valid_q;
    fence_ack_t ack_q;

    // Take the buffer head while there is room
    assign push = fence_valid_i[core] && count_q != QueueFull;
    assign fence_pop_o[core] = push;
    assign head_valid[core] = count_q != '0;
    assign head[core] = slot_q[read_q];

    // A barrier at the head has nothing older left in its core
    assign barrier[core] = head_valid[core] && head[core].op == FENCE_INVAL_IR;
    assign queue_pop[core] = barrier[core] || (complete && source_q == source_t'(core));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q  <= '0;
        write_q <= '0;
        count_q <= '0;
      end else begin
        if (push) write_q <= (write_q == QueueLast) ? '0 : write_q + 1'b1;
        if (queue_pop[core]) read_q <= (read_q == QueueLast) ? '0 : read_q + 1'b1;
        if (push != queue_pop[core]) count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) slot_q[write_q] <= fence_i[core];
    end

    // Acknowledge the popped fence
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ack_valid_q <= 1'b0;
      end else begin
        ack_valid_q <= queue_pop[core];
      end
    end

    always_ff @(posedge clk_i) begin
      if (queue_pop[core]) ack_q.id <= head[core].id;
    end

    assign fence_ack_valid_o[core] = ack_valid_q;
    assign fence_ack_o[core] = ack_q;
    assign request[core] = head_valid[core] && !barrier[core];
  end

  // Hold one command, open after reset
  assign cmd_ready_o = command_open_q && !command_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_open_q  <= 1'b0;
      command_valid_q <= 1'b0;
    end else begin
      command_open_q <= 1'b1;
      if (cmd_valid_i && cmd_ready_o) begin
        command_valid_q <= 1'b1;
      end else if (complete && source_q == source_t'(CommandSource)) begin
        command_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_valid_i && cmd_ready_o) begin
      command_first_q <= cmd_hpa_first_i;
      command_last_q  <= cmd_hpa_last_i;
    end
  end

  assign request[CommandSource] = command_valid_q;

  // Prefer sources at or above the pointer
  always_comb begin
    for (int unsigned source = 0; source < Sources; source++) begin
      upper_request[source] = request[source] && source >= int'(pointer_q);
    end
    pick_from = (upper_request != '0) ? upper_request : request;
  end

  // Take the lowest remaining source
  always_comb begin
    grant = '0;
    for (int source = Sources - 1; source >= 0; source--) begin
      if (pick_from[source]) grant = source_t'(source);
    end
  end

  // Hold the next operation until every starving waiter is answered. Waiters keep their marks
  // back while the hold is published, so the set only shrinks and the hold cannot last forever.
  assign waiting = !running_q && request != '0;
  assign hold = waiting && walk_starving_i;
  assign start = waiting && !walk_starving_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) hold_q <= 1'b0;
    else hold_q <= hold;
  end

  assign hold_o = hold_q;

  // Build the granted operation
  always_comb begin
    next_operation = '0;
    next_operation.op = INV_TAG_POLICY;
    next_operation.global_op = 1'b1;
    next_operation.hpa_first = command_first_q;
    next_operation.hpa_last = command_last_q;
    for (int unsigned core = 0; core < Cfg.NumCores; core++) begin
      if (grant == source_t'(core)) next_operation = fence_operation(head[core], core_id_t'(core));
    end
    next_operation.epoch = epoch_q + 1'b1;
  end

  // Complete once every target has acknowledged
  assign complete = running_q && (acked_q | ack_i) == AllAcked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      running_q <= 1'b0;
      source_q  <= '0;
      acked_q   <= '0;
      epoch_q   <= '0;
      start_q   <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      start_q <= start;
      done_q  <= complete;
      if (start) begin
        pointer_q <= (grant == source_t'(Sources - 1)) ? '0 : grant + 1'b1;
        running_q <= 1'b1;
        source_q  <= grant;
        acked_q   <= '0;
      end else if (complete) begin
        running_q <= 1'b0;
        epoch_q   <= epoch_q + 1'b1;
      end else if (running_q) begin
        acked_q <= acked_q | ack_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) operation_q <= next_operation;
  end

  assign inv_valid_o = running_q;
  assign inv_o       = operation_q;
  assign epoch_o     = epoch_q;
  assign cmd_done_o  = done_q && source_q == source_t'(CommandSource);
  assign start_o     = start_q;
  assign done_o      = done_q;

`ifndef SYNTHESIS
  localparam int unsigned ShadowDepth = 256;

  alp_shootdown_one_at_a_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !running_q);

  alp_shootdown_operation_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      running_q && !complete |=> running_q && $stable(
      operation_q
  ));

  alp_shootdown_operation_number :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |=> operation_q.epoch == epoch_q + 1'b1);

  alp_shootdown_gap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete |=> !running_q);

  alp_shootdown_ack_in_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_i != '0 |-> running_q);

  alp_shootdown_ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ack_i & acked_q) == '0);

  alp_shootdown_epoch_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni) complete |=> epoch_q == $past(
      operation_q.epoch
  ));

  alp_shootdown_epoch_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !complete |=> $stable(epoch_q));

  alp_shootdown_starve_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !walk_starving_i);

  alp_shootdown_hold_ends_in_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |=> hold || start);

  alp_shootdown_hold_published :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o == $past(hold));

  alp_shootdown_hold_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_o |-> waiting);

  alp_shootdown_command_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_hpa_first_i
  ) && $stable(
      cmd_hpa_last_i
  ));

  alp_shootdown_command_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i |-> cmd_hpa_first_i <= cmd_hpa_last_i);

  alp_shootdown_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      ack_i
  ) && !$isunknown(
      walk_starving_i
  ) && !$isunknown(
      cmd_valid_i
  ));

  // Shadow each core's accepted fence IDs to check one acknowledgment each, in order
  for (genvar core = 0; core < Cfg.NumCores; core++) begin : gen_fence_check
    fence_id_t shadow_id_q[ShadowDepth];
    logic [7:0] accepted_q;
    logic [7:0] answered_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        accepted_q <= '0;
        answered_q <= '0;
      end else begin
        if (fence_pop_o[core]) begin
          shadow_id_q[accepted_q] <= fence_i[core].id;
          accepted_q <= accepted_q + 1'b1;
        end
        if (fence_ack_valid_o[core]) answered_q <= answered_q + 1'b1;
      end
    end

    alp_shootdown_queue_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) gen_queue[core].count_q <= QueueFull);

    alp_shootdown_pop_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) queue_pop[core] |-> head_valid[core]);

    alp_shootdown_ack_after_completion :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        queue_pop[core] && !barrier[core] |-> complete);

    alp_shootdown_ack_outstanding :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fence_ack_valid_o[core] |-> answered_q != accepted_q);

    alp_shootdown_ack_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fence_ack_valid_o[core] |-> fence_ack_o[core].id == shadow_id_q[answered_q]);

    alp_shootdown_fence_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(fence_valid_i[core]));
  end
`endif

endmodule
