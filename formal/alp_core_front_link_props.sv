// Fill link credit properties
module alp_core_front_link_props
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter int unsigned CreditStall =
        Cfg.RespWaitEntries + Cfg.NumSlices + 2 * ((Cfg.NumSlices + 2) / 3) + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Credit of each fill link at its slice
    input logic fill_ready_i[Cfg.NumSlices][Cfg.NumCores]
);

  typedef logic [$clog2(CreditStall + 2)-1:0] count_t;

  // Every fill link lacks a credit for at most CreditStall cycles in a row
  for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_slice
    for (genvar core = 0; core < Cfg.NumCores; core++) begin : gen_core
      count_t run_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) run_q <= '0;
        else if (fill_ready_i[slice][core]) run_q <= '0;
        else if (int'(run_q) <= CreditStall) run_q <= run_q + 1'b1;
      end

      alp_core_front_fill_credit_in_time :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !fill_ready_i[slice][core] |-> int'(run_q) < CreditStall);
    end
  end

endmodule
