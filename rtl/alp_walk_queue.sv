// Walk output queue
module alp_walk_queue
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type data_t = logic,
    parameter int unsigned Depth = Cfg.LinkDepth,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   push_i,
    input  data_t                  push_data_i,
    output logic                   valid_o,
    output data_t                  data_o,
    input  logic                   pop_i,
    output logic  [CountWidth-1:0] count_o
);

  data_t                  slots_q [Depth];
  logic  [  PtrWidth-1:0] head_q;
  logic  [  PtrWidth-1:0] tail_q;
  logic  [CountWidth-1:0] count_q;

  function automatic logic [PtrWidth-1:0] advance(logic [PtrWidth-1:0] pointer);
    return (pointer == PtrWidth'(Depth - 1)) ? '0 : pointer + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (push_i) tail_q <= advance(tail_q);
      if (pop_i) head_q <= advance(head_q);
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) slots_q[tail_q] <= push_data_i;
  end

  assign valid_o = count_q != '0;
  assign data_o  = slots_q[head_q];
  assign count_o = count_q;

`ifndef SYNTHESIS
  alp_walk_queue_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push_i && !pop_i |-> int'(count_q) < int'(Depth));

  alp_walk_queue_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i |-> valid_o);
`endif

endmodule
