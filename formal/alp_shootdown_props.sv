// Shootdown channel properties
module alp_shootdown_props
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    localparam int unsigned AckTargets = Cfg.NumCores + Cfg.NumSlices + 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Channel as every target sees it, and the target acknowledgments
    input logic                    inv_valid_i,
    input inv_t                    inv_i,
    input epoch_t                  epoch_i,
    input logic   [AckTargets-1:0] ack_i
);

  localparam logic [AckTargets-1:0] AllAcked = '1;

  // Follow each operation as the targets see it
  logic valid_q;
  inv_t inv_q;
  epoch_t epoch_q;
  logic [AckTargets-1:0] acked_q;
  logic first;
  logic leave;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      epoch_q <= '0;
      acked_q <= '0;
    end else begin
      valid_q <= inv_valid_i;
      epoch_q <= epoch_i;
      acked_q <= inv_valid_i ? (acked_q | ack_i) : '0;
    end
  end

  always_ff @(posedge clk_i) inv_q <= inv_i;

  assign first = inv_valid_i && !valid_q;
  assign leave = valid_q && !inv_valid_i;

  // Channel rules
  logic unstable;
  logic left_early;
  logic misnumbered;
  logic epoch_jump;

  assign unstable = valid_q && inv_valid_i && inv_i != inv_q;
  assign left_early = leave && acked_q != AllAcked;
  assign misnumbered = first && inv_i.epoch != epoch_i + 1'b1;
  assign epoch_jump = epoch_i != epoch_q + epoch_t'(leave);

`ifdef FORMAL
  shootdown_stable :
  assert property (@(posedge clk_i) !rst_ni || !unstable);
  shootdown_held :
  assert property (@(posedge clk_i) !rst_ni || !left_early);
  shootdown_numbered :
  assert property (@(posedge clk_i) !rst_ni || !misnumbered);
  shootdown_epoch_step :
  assert property (@(posedge clk_i) !rst_ni || !epoch_jump);
`else
  // One stable operation at a time, held until every target has acknowledged it
  alp_shootdown_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inv_valid_i && valid_q |-> inv_i == inv_q);
  alp_shootdown_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q && !inv_valid_i |-> acked_q == AllAcked);

  // Numbered one past the counter, which steps as the operation leaves
  alp_shootdown_numbered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inv_valid_i && !valid_q |-> inv_i.epoch == epoch_i + 1'b1);
  alp_shootdown_epoch_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      epoch_i == epoch_q + epoch_t'(valid_q && !inv_valid_i));
`endif

endmodule
