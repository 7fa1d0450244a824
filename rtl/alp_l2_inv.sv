// L2 invalidation control
module alp_l2_inv
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    localparam int unsigned History = Cfg.InvHistory + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Invalidation channel
    input  logic   inv_valid_i,
    input  inv_t   inv_i,
    output logic   inv_ack_o,
    input  epoch_t epoch_i,

    // Flash clear in the first cycle of an operation, never in an install's write cycle
    output logic flash_o,
    input  logic start_hold_i,

    // Set reads through S1
    output logic       read_valid_o,
    output set_index_t read_set_o,
    input  logic       read_grant_i,
    input  logic       others_waiting_i,
    input  logic       reads_in_flight_i,

    // Epoch state
    output logic   busy_o,
    output epoch_t applied_epoch_o,
    output logic   hist_valid_o   [History],
    output inv_t   hist_o         [History]
);

  localparam int unsigned Sets = Cfg.L2Sets;
  localparam int unsigned ThrottleSlots = SweepWindow - 1;

  logic busy_q;
  logic acked_q;
  logic reads_left_q;
  logic sweep_q;
  set_index_t sweep_set_q;
  logic [ThrottleSlots-1:0] sweep_slots_q;
  logic hist_valid_q[History];
  inv_t hist_q[History];

  logic start;
  inv_read_e start_read;
  logic sweep;
  logic throttle_ok;
  logic want;
  logic last_read;

  assign start = inv_valid_i && !busy_q && !acked_q && !start_hold_i;
  assign start_read = inv_read_of(inv_i);
  assign sweep = start ? start_read == INV_READ_SWEEP : sweep_q;
  // Read sets from the cycle after the start, to keep the channel off the S1 grants
  assign want = busy_q && reads_left_q;

  // Limit the sweep's share of S1 while other work waits
  assign throttle_ok = unsigned'($countones(sweep_slots_q)) < SweepSlotsPerWindow;

  assign read_valid_o = want && (!sweep || throttle_ok || !others_waiting_i);
  assign read_set_o = (sweep && !start) ? sweep_set_q : (start && sweep ? '0 : inv_set_of(inv_i));
  assign last_read = !sweep || (read_set_o == set_index_t'(Sets - 1));

  assign flash_o = start;
  assign busy_o = start || busy_q;
  assign inv_ack_o = busy_q && !start && !reads_left_q && !reads_in_flight_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
      acked_q <= 1'b0;
      reads_left_q <= 1'b0;
      sweep_q <= 1'b0;
      sweep_set_q <= '0;
      sweep_slots_q <= '0;
    end else begin
      sweep_slots_q <= {sweep_slots_q[ThrottleSlots-2:0], read_grant_i && sweep};

      if (start) begin
        busy_q <= 1'b1;
        sweep_q <= start_read == INV_READ_SWEEP;
        reads_left_q <= start_read != INV_READ_NONE;
        sweep_set_q <= '0;
      end

      if (read_grant_i) begin
        sweep_set_q <= read_set_o + 1'b1;
        if (last_read) reads_left_q <= 1'b0;
      end

      if (inv_ack_o) begin
        busy_q  <= 1'b0;
        acked_q <= 1'b1;
      end else if (!inv_valid_i) begin
        acked_q <= 1'b0;
      end
    end
  end

  // Keep acknowledged operations, newest first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < History; slot++) hist_valid_q[slot] <= 1'b0;
    end else if (inv_ack_o) begin
      hist_valid_q[0] <= 1'b1;
      for (int unsigned slot = 1; slot < History; slot++)
      hist_valid_q[slot] <= hist_valid_q[slot-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (inv_ack_o) begin
      hist_q[0] <= inv_i;
      for (int unsigned slot = 1; slot < History; slot++) hist_q[slot] <= hist_q[slot-1];
    end
  end

  assign hist_valid_o = hist_valid_q;
  assign hist_o = hist_q;

  // Stamp reads after the acknowledgment with the operation's number
  assign applied_epoch_o = (acked_q && inv_valid_i) ? inv_i.epoch : epoch_i;

`ifndef SYNTHESIS
  alp_l2_inv_ack_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ack_o |=> !inv_ack_o);

  alp_l2_inv_ack_while_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) inv_ack_o |-> inv_valid_i);

  alp_l2_inv_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q && inv_valid_i |-> $stable(inv_i));

  alp_l2_inv_grant_wanted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_grant_i |-> read_valid_o);

  alp_l2_inv_throttle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_grant_i && sweep && others_waiting_i |-> throttle_ok);

  alp_l2_inv_epoch_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> inv_i.epoch == epoch_i + 1'b1);
`endif

endmodule
