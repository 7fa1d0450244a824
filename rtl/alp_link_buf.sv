// Link receive buffer and credit counter
module alp_link_buf
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type data_t = logic,
    parameter int unsigned Depth = Cfg.LinkDepth,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Sender side
    input  logic  send_valid_i,
    input  data_t send_i,
    output logic  send_ready_o,

    // Receiver side
    output logic  recv_valid_o,
    output data_t recv_o,
    input  logic  recv_pop_i
);

  typedef logic [CountWidth-1:0] count_t;

  localparam count_t FullCount = count_t'(Depth);

  count_t credits_q;
  count_t count_q;
  count_t write_index;
  data_t  slot_q   [Depth];
  logic   push;
  logic   pop;

  assign send_ready_o = credits_q != '0;
  assign push = send_valid_i && send_ready_o;
  assign pop = recv_pop_i;

  // Count credits at the sender
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= FullCount;
    end else if (push != pop) begin
      credits_q <= push ? credits_q - 1'b1 : credits_q + 1'b1;
    end
  end

  // Count occupancy at the receiver
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  assign write_index = pop ? count_q - 1'b1 : count_q;

  // Shift towards the head, write behind the last entry
  for (genvar slot = 0; slot < Depth; slot++) begin : gen_slot
    if (slot + 1 < int'(Depth)) begin : gen_shift
      always_ff @(posedge clk_i) begin
        if (push && write_index == count_t'(slot)) begin
          slot_q[slot] <= send_i;
        end else if (pop) begin
          slot_q[slot] <= slot_q[slot+1];
        end
      end
    end else begin : gen_last
      always_ff @(posedge clk_i) begin
        if (push && write_index == count_t'(slot)) begin
          slot_q[slot] <= send_i;
        end
      end
    end
  end

  assign recv_valid_o = count_q != '0;
  assign recv_o = slot_q[0];

`ifndef SYNTHESIS
  alp_link_buf_credits_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credits_q <= FullCount);

  alp_link_buf_credits_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(credits_q) + int'(count_q) == int'(Depth));

  alp_link_buf_no_push_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> count_q != FullCount);

  alp_link_buf_pop_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) recv_pop_i |-> recv_valid_o);

  alp_link_buf_send_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      send_valid_i && !send_ready_o |=> send_valid_i && $stable(
      send_i
  ));

  alp_link_buf_head_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      recv_valid_o && !recv_pop_i |=> recv_valid_o && $stable(
      recv_o
  ));

  alp_link_buf_send_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(send_valid_i));

  alp_link_buf_pop_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(recv_pop_i));
`endif

endmodule
