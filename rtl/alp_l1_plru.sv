// L1 tree pseudo-LRU
module alp_l1_plru #(
    // Taken for the common parameter list only
    /* verilator lint_off UNUSEDPARAM */
    parameter alp_pkg::alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned Entries = 48,
    parameter int unsigned Touches = 3,
    localparam int unsigned IndexWidth = $clog2(Entries)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  touch_valid_i[Touches],
    input  logic [IndexWidth-1:0] touch_index_i[Touches],
    output logic [IndexWidth-1:0] victim_o
);

  localparam int unsigned Levels = IndexWidth;
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned Nodes = Leaves - 1;

  // A node whose right subtree holds no entry always points left
  function automatic logic [Nodes-1:0] usable_nodes();
    logic [Nodes-1:0] usable;
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned offset = 0; offset < (1 << level); offset++) begin
        int unsigned span;
        int unsigned right_first;
        span = Leaves >> level;
        right_first = offset * span + span / 2;
        usable[(1<<level)-1+offset] = right_first < Entries;
      end
    end
    return usable;
  endfunction

  localparam logic [Nodes-1:0] Usable = usable_nodes();

  logic [Nodes-1:0] tree_q;
  logic [Nodes-1:0] tree_d;

  // Point every node on a touched path away from the touched leaf. Each node takes the
  // last touch in port order whose path runs through it, so the touches apply in
  // parallel rather than one after the other.
  always_comb begin
    tree_d = tree_q;
    for (int unsigned level = 0; level < Levels; level++) begin
      for (int unsigned offset = 0; offset < (1 << level); offset++) begin
        for (int unsigned touch_port = 0; touch_port < Touches; touch_port++) begin
          if (touch_valid_i[touch_port] &&
              (int'(touch_index_i[touch_port]) >> (Levels - level)) == int'(offset)) begin
            tree_d[(1<<level)-1+offset] = !touch_index_i[touch_port][Levels-1-level];
          end
        end
      end
    end
    tree_d = tree_d & Usable;
  end

  // Follow the node bits to the victim
  always_comb begin
    int unsigned node;
    node = 0;
    victim_o = '0;
    for (int unsigned level = 0; level < Levels; level++) begin
      victim_o[Levels-1-level] = tree_q[node];
      node = 2 * node + 1 + int'(tree_q[node]);
    end
  end

  // Hold the tree while no touch is valid
  logic touch_any;

  always_comb begin
    touch_any = 1'b0;
    for (int unsigned touch_port = 0; touch_port < Touches; touch_port++) begin
      touch_any = touch_any || touch_valid_i[touch_port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_q <= '0;
    end else if (touch_any) begin
      tree_q <= tree_d;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Entries >= 2)
    else $fatal(1, "alp_l1_plru needs at least two entries");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(victim_o) < Entries);
  for (genvar touch_port = 0; touch_port < Touches; touch_port++) begin : gen_touch_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     touch_valid_i[touch_port] |-> int'(touch_index_i[touch_port]) < Entries);
  end
`endif

endmodule
