// Invalidation channel
module alp_inv_net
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

    // Operation from the shootdown controller
    input  logic                    ctrl_inv_valid_i,
    input  inv_t                    ctrl_inv_i,
    input  epoch_t                  ctrl_epoch_i,
    output logic   [AckTargets-1:0] ctrl_ack_o,

    // Fence requests to the controller and acknowledgments back
    output logic       ctrl_fence_valid_o    [Cfg.NumCores],
    output fence_req_t ctrl_fence_o          [Cfg.NumCores],
    input  logic       ctrl_fence_pop_i      [Cfg.NumCores],
    input  logic       ctrl_fence_ack_valid_i[Cfg.NumCores],
    input  fence_ack_t ctrl_fence_ack_i      [Cfg.NumCores],

    // Operation as every target sees it
    output logic   inv_valid_o,
    output inv_t   inv_o,
    output epoch_t epoch_o,

    // Target acknowledgments
    input logic core_ack_i [ Cfg.NumCores],
    input logic slice_ack_i[Cfg.NumSlices],
    input logic walk_ack_i,
    input logic tag_ack_i,

    // Core fence ports
    output logic       core_fence_ready_o    [Cfg.NumCores],
    input  logic       core_fence_valid_i    [Cfg.NumCores],
    input  fence_req_t core_fence_i          [Cfg.NumCores],
    output logic       core_fence_ack_valid_o[Cfg.NumCores],
    output fence_ack_t core_fence_ack_o      [Cfg.NumCores]
);

  localparam int unsigned AckSliceBase = Cfg.NumCores;
  localparam int unsigned AckWalk = Cfg.NumCores + Cfg.NumSlices;
  localparam int unsigned AckTag = AckWalk + 1;

  logic [AckTargets-1:0] ack_vector;

  // Register the broadcast once for every target
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_valid_o <= 1'b0;
      epoch_o     <= '0;
    end else begin
      inv_valid_o <= ctrl_inv_valid_i;
      epoch_o     <= ctrl_epoch_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctrl_inv_valid_i) inv_o <= ctrl_inv_i;
  end

  // Collect the acknowledgments
  for (genvar core = 0; core < Cfg.NumCores; core++) begin : gen_core_ack
    assign ack_vector[core] = core_ack_i[core];
  end

  for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_slice_ack
    assign ack_vector[AckSliceBase+slice] = slice_ack_i[slice];
  end

  assign ack_vector[AckWalk] = walk_ack_i;
  assign ack_vector[AckTag]  = tag_ack_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_ack_o <= '0;
    end else begin
      ctrl_ack_o <= ack_vector;
    end
  end

  // Open the fence ports one cycle after reset
  logic fence_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_open_q <= 1'b0;
    end else begin
      fence_open_q <= 1'b1;
    end
  end

  for (genvar core = 0; core < Cfg.NumCores; core++) begin : gen_fence
    logic fence_valid;
    logic fence_ready;

    // Queue fence requests towards the controller
    assign fence_valid = core_fence_valid_i[core] && fence_open_q;
    assign core_fence_ready_o[core] = fence_ready && fence_open_q;

    alp_link_buf #(
        .Cfg   (Cfg),
        .data_t(fence_req_t)
    ) u_fence_buf (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .send_valid_i(fence_valid),
        .send_i      (core_fence_i[core]),
        .send_ready_o(fence_ready),
        .recv_valid_o(ctrl_fence_valid_o[core]),
        .recv_o      (ctrl_fence_o[core]),
        .recv_pop_i  (ctrl_fence_pop_i[core])
    );

    // Register fence acknowledgments towards the core
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        core_fence_ack_valid_o[core] <= 1'b0;
      end else begin
        core_fence_ack_valid_o[core] <= ctrl_fence_ack_valid_i[core];
      end
    end

    always_ff @(posedge clk_i) begin
      if (ctrl_fence_ack_valid_i[core]) core_fence_ack_o[core] <= ctrl_fence_ack_i[core];
    end

  end

`ifndef SYNTHESIS
  logic   [AckTargets-1:0] acked_q;
  epoch_t                  last_epoch_q;
  logic                    last_valid_q;
  logic                    op_started;
  logic                    epoch_moved;

  // Track which targets have answered the operation they see
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acked_q <= '0;
    end else if (!inv_valid_o) begin
      acked_q <= '0;
    end else begin
      acked_q <= acked_q | ack_vector;
    end
  end

  // Track the controller between cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_epoch_q <= '0;
      last_valid_q <= 1'b0;
    end else begin
      last_epoch_q <= ctrl_epoch_i;
      last_valid_q <= ctrl_inv_valid_i;
    end
  end

  assign op_started  = ctrl_inv_valid_i && !last_valid_q;
  assign epoch_moved = ctrl_epoch_i != last_epoch_q;

  alp_inv_net_ack_in_operation :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_vector != '0 |-> inv_valid_o);

  alp_inv_net_ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ack_vector & acked_q) == '0);

  alp_inv_net_op_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ctrl_inv_valid_i && last_valid_q |-> $stable(
      ctrl_inv_i
  ));

  alp_inv_net_op_number :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_started |-> ctrl_inv_i.epoch == ctrl_epoch_i + 1'b1);

  alp_inv_net_epoch_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      epoch_moved |-> ctrl_epoch_i == last_epoch_q + 1'b1 && !ctrl_inv_valid_i);

  alp_inv_net_ack_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(ack_vector));

  for (genvar core = 0; core < Cfg.NumCores; core++) begin : gen_fence_check
    alp_inv_net_fence_ack_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
        ctrl_fence_ack_valid_i[core]
    ));
  end
`endif

endmodule
