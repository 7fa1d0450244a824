// Crossbar link probe for the L2-hit benchmark
module alp_link_probe
  import alp_pkg::*;
  import alp_toptb_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t
) (
    input logic      clk_i,
    input logic      rst_ni,
    input logic      core_req_valid_i  [Cfg.NumCores][Cfg.NumSlices],
    input miss_req_t core_req_i        [Cfg.NumCores][Cfg.NumSlices],
    input logic      core_req_ready_o  [Cfg.NumCores][Cfg.NumSlices],
    input logic      slice_fill_valid_i[Cfg.NumSlices][Cfg.NumCores],
    input l1_fill_t  slice_fill_i      [Cfg.NumSlices][Cfg.NumCores],
    input logic      slice_fill_ready_o[Cfg.NumSlices][Cfg.NumCores]
);

  longint cycle;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (alp_link_stats::enabled) begin
        // Start a miss in the first cycle it is valid on its link
        for (int core = 0; core < Cfg.NumCores; core++) begin
          for (int slice = 0; slice < Cfg.NumSlices; slice++) begin
            automatic int key = core * L1MissMaskWidth + int'(core_req_i[core][slice].miss_id);
            if (core_req_valid_i[core][slice] && !alp_link_stats::miss_start.exists(key)) begin
              alp_link_stats::miss_start[key] = cycle;
              alp_link_stats::misses++;
            end
          end
        end

        // End every miss a fill answers, the cycle after its link transfer
        for (int slice = 0; slice < Cfg.NumSlices; slice++) begin
          for (int core = 0; core < Cfg.NumCores; core++) begin
            if (slice_fill_valid_i[slice][core] && slice_fill_ready_o[slice][core]) begin
              alp_link_stats::fills++;
              alp_link_stats::fill_cycles.push_back(cycle);
              if (alp_link_stats::first_cycle < 0) alp_link_stats::first_cycle = cycle;
              alp_link_stats::last_cycle = cycle;
              for (int miss = 0; miss < L1MissMaskWidth; miss++) begin
                automatic int key = core * L1MissMaskWidth + miss;
                if (slice_fill_i[slice][core].waiters[miss] &&
                    alp_link_stats::miss_start.exists(key)) begin
                  alp_link_stats::latencies.push_back(
                      int'(cycle + 1 - alp_link_stats::miss_start[key]));
                  alp_link_stats::miss_start.delete(key);
                end
              end
            end
          end
        end
      end
    end
  end

endmodule

bind alp_xbar alp_link_probe #(
    .Cfg(Cfg)
) u_link_probe (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .core_req_valid_i  (core_req_valid_i),
    .core_req_i        (core_req_i),
    .core_req_ready_o  (core_req_ready_o),
    .slice_fill_valid_i(slice_fill_valid_i),
    .slice_fill_i      (slice_fill_i),
    .slice_fill_ready_o(slice_fill_ready_o)
);
