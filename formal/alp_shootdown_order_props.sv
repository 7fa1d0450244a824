// Shootdown completion properties
module alp_shootdown_order_props
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type fence_req_t = alp_pkg::fence_req_t,
    parameter type fence_ack_t = alp_pkg::fence_ack_t,
    parameter int unsigned Outstanding = 8,
    localparam int unsigned AckTargets = Cfg.NumCores + Cfg.NumSlices + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Core fence ports
    input logic       fence_valid_i    [Cfg.NumCores],
    input logic       fence_ready_i    [Cfg.NumCores],
    input fence_req_t fence_i          [Cfg.NumCores],
    input logic       fence_ack_valid_i[Cfg.NumCores],
    input fence_ack_t fence_ack_i      [Cfg.NumCores],

    // Tag-policy commands
    input logic cmd_valid_i,
    input logic cmd_ready_i,
    input ppn_t cmd_hpa_first_i,
    input ppn_t cmd_hpa_last_i,
    input logic cmd_done_i,

    // Channel as every target sees it, and the target acknowledgments
    input logic                  inv_valid_i,
    input inv_t                  inv_i,
    input logic [AckTargets-1:0] ack_i
);

  localparam int unsigned Cores = Cfg.NumCores;
  localparam int unsigned SlotWidth = $clog2(Outstanding + 1);
  localparam logic [AckTargets-1:0] AllAcked = '1;

  typedef logic [SlotWidth-1:0] slot_count_t;

  // Operation a fence asks for, written apart from the controller's own mapping
  function automatic logic operation_matches(inv_t op, fence_req_t fence, int unsigned core);
    logic same;
    same = op.global_op == fence.global_op && op.core == core_id_t'(core) &&
        op.addr_valid == fence.addr_valid &&
        (!fence.addr_valid || op.vpn == fence.addr[XlenWidth-1:PageOffsetWidth]);
    case (fence.op)
      FENCE_SFENCE_VMA:
      return same && op.op == INV_SFENCE_VMA && op.asid_valid == fence.asid_valid &&
          (!fence.asid_valid || op.asid == fence.asid) && !op.vmid_valid;
      FENCE_HFENCE_VVMA:
      return same && op.op == INV_HFENCE_VVMA && op.asid_valid == fence.asid_valid &&
          (!fence.asid_valid || op.asid == fence.asid) && op.vmid_valid && op.vmid == fence.vmid;
      FENCE_HFENCE_GVMA:
      return same && op.op == INV_HFENCE_GVMA && !op.asid_valid &&
          op.vmid_valid == fence.vmid_valid && (!fence.vmid_valid || op.vmid == fence.vmid);
      default: return 1'b0;
    endcase
  endfunction

  // Follow each operation as the targets see it
  logic valid_q;
  inv_t inv_q;
  logic [AckTargets-1:0] acked_q;
  logic first;
  logic all_acked_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      acked_q <= '0;
    end else begin
      valid_q <= inv_valid_i;
      acked_q <= inv_valid_i ? (acked_q | ack_i) : '0;
    end
  end

  always_ff @(posedge clk_i) inv_q <= inv_i;

  assign first = inv_valid_i && !valid_q;
  assign all_acked_now = inv_valid_i && (acked_q | ack_i) == AllAcked && acked_q != AllAcked;

  // Shadow every accepted fence of a core, oldest first
  logic sequence_error[Cores];
  logic presented_error[Cores];
  logic acknowledged_error[Cores];

  for (genvar core = 0; core < Cores; core++) begin : gen_core
    fence_req_t  fence_q       [Outstanding];
    logic        presented_q   [Outstanding];
    logic        done_q        [Outstanding];
    slot_count_t count_q;
    logic        accept;
    logic        ack;
    logic        is_operation;
    logic        present;
    logic        present_found;
    int unsigned present_slot;
    logic        done_found;
    int unsigned done_slot;

    assign accept = fence_valid_i[core] && fence_ready_i[core];
    assign ack = fence_ack_valid_i[core];
    assign is_operation = inv_i.op != INV_TAG_POLICY && inv_i.core == core_id_t'(core);
    assign present = first && is_operation;

    // Find the oldest operation not yet presented, and the one presented and not done
    always_comb begin
      present_found = 1'b0;
      present_slot  = 0;
      done_found    = 1'b0;
      done_slot     = 0;
      for (int slot = Outstanding - 1; slot >= 0; slot--) begin
        if (slot_count_t'(slot) < count_q && fence_q[slot].op != FENCE_INVAL_IR) begin
          if (!presented_q[slot]) begin
            present_found = 1'b1;
            present_slot  = slot;
          end
          if (presented_q[slot] && !done_q[slot]) begin
            done_found = 1'b1;
            done_slot  = slot;
          end
        end
      end
    end

    assign sequence_error[core] = (ack && (count_q == '0 ||
        fence_ack_i[core].id != fence_q[0].id)) || (accept && !ack &&
        count_q == slot_count_t'(Outstanding));
    assign presented_error[core] = present && (!present_found || !operation_matches(
        inv_i, fence_q[present_slot], core
    ));
    assign acknowledged_error[core] = ack && count_q != '0 && fence_q[0].op != FENCE_INVAL_IR &&
        !done_q[0];

    // Mark the operation on the channel, then retire the head and append
    logic        pop;
    slot_count_t write_slot;
    logic        marked_presented[Outstanding];
    logic        marked_done     [Outstanding];
    logic        next_presented  [Outstanding];
    logic        next_done       [Outstanding];
    fence_req_t  next_fence      [Outstanding];

    assign pop = ack && count_q != '0;
    assign write_slot = pop ? count_q - 1'b1 : count_q;

    always_comb begin
      for (int slot = 0; slot < Outstanding; slot++) begin
        marked_presented[slot] = presented_q[slot] || (present && present_found &&
            present_slot == slot);
        marked_done[slot] = done_q[slot] || (all_acked_now && is_operation && done_found &&
            done_slot == slot);
      end
      for (int slot = 0; slot < Outstanding; slot++) begin
        if (pop) begin
          next_presented[slot] = (slot + 1 < Outstanding) ? marked_presented[slot+1] : 1'b0;
          next_done[slot] = (slot + 1 < Outstanding) ? marked_done[slot+1] : 1'b0;
          next_fence[slot] = (slot + 1 < Outstanding) ? fence_q[slot+1] : fence_q[slot];
        end else begin
          next_presented[slot] = marked_presented[slot];
          next_done[slot] = marked_done[slot];
          next_fence[slot] = fence_q[slot];
        end
        if (accept && write_slot == slot_count_t'(slot)) begin
          next_presented[slot] = 1'b0;
          next_done[slot] = 1'b0;
          next_fence[slot] = fence_i[core];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
        for (int slot = 0; slot < Outstanding; slot++) begin
          presented_q[slot] <= 1'b0;
          done_q[slot] <= 1'b0;
        end
      end else begin
        count_q <= count_q + slot_count_t'(accept) - slot_count_t'(pop);
        for (int slot = 0; slot < Outstanding; slot++) begin
          presented_q[slot] <= next_presented[slot];
          done_q[slot] <= next_done[slot];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int slot = 0; slot < Outstanding; slot++) fence_q[slot] <= next_fence[slot];
    end
  end

  // Shadow the tag-policy command
  logic command_q;
  logic command_presented_q;
  logic command_done_q;
  ppn_t command_first_q;
  ppn_t command_last_q;
  logic command_accept;
  logic command_present;
  logic command_error;

  assign command_accept = cmd_valid_i && cmd_ready_i;
  assign command_present = first && inv_i.op == INV_TAG_POLICY;
  assign command_error = (command_accept && command_q && !cmd_done_i) || (command_present && !(command_q &&
      !command_presented_q && inv_i.global_op && inv_i.hpa_first == command_first_q &&
      inv_i.hpa_last == command_last_q)) || (cmd_done_i && !(command_q && command_done_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_q           <= 1'b0;
      command_presented_q <= 1'b0;
      command_done_q      <= 1'b0;
    end else begin
      if (command_present) command_presented_q <= 1'b1;
      if (all_acked_now && inv_i.op == INV_TAG_POLICY && command_presented_q) begin
        command_done_q <= 1'b1;
      end
      if (cmd_done_i) begin
        command_q           <= 1'b0;
        command_presented_q <= 1'b0;
        command_done_q      <= 1'b0;
      end
      if (command_accept) command_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (command_accept) begin
      command_first_q <= cmd_hpa_first_i;
      command_last_q  <= cmd_hpa_last_i;
    end
  end

  logic fence_wrong;
  logic fence_early;
  logic fence_order;

  always_comb begin
    fence_wrong = 1'b0;
    fence_early = 1'b0;
    fence_order = 1'b0;
    for (int unsigned core = 0; core < Cores; core++) begin
      fence_wrong = fence_wrong || presented_error[core];
      fence_early = fence_early || acknowledged_error[core];
      fence_order = fence_order || sequence_error[core];
    end
  end

`ifdef FORMAL
  shootdown_fence_presented :
  assert property (@(posedge clk_i) !rst_ni || !fence_wrong);
  shootdown_fence_after_acks :
  assert property (@(posedge clk_i) !rst_ni || !fence_early);
  shootdown_fence_order :
  assert property (@(posedge clk_i) !rst_ni || !fence_order);
  shootdown_command :
  assert property (@(posedge clk_i) !rst_ni || !command_error);
`else
  // Each fence is broadcast as asked, in order, and acknowledged once after its operation
  alp_shootdown_fence_presented :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fence_wrong);
  alp_shootdown_fence_after_acks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fence_early);
  alp_shootdown_fence_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !fence_order);
  alp_shootdown_command :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !command_error);
`endif

endmodule
