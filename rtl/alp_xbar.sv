// Core to slice crossbar
module alp_xbar
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t
) (
    input logic clk_i,
    // Assertions sample the reset in their disable condition
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET

    // Request links, core side
    input  logic      core_req_valid_i[Cfg.NumCores][Cfg.NumSlices],
    input  miss_req_t core_req_i      [Cfg.NumCores][Cfg.NumSlices],
    output logic      core_req_ready_o[Cfg.NumCores][Cfg.NumSlices],

    // Request links, slice side
    output logic      slice_req_valid_o[Cfg.NumSlices][Cfg.NumCores],
    output miss_req_t slice_req_o      [Cfg.NumSlices][Cfg.NumCores],
    input  logic      slice_req_pop_i  [Cfg.NumSlices][Cfg.NumCores],

    // Fill links, slice side
    input  logic     slice_fill_valid_i[Cfg.NumSlices][Cfg.NumCores],
    input  l1_fill_t slice_fill_i      [Cfg.NumSlices][Cfg.NumCores],
    output logic     slice_fill_ready_o[Cfg.NumSlices][Cfg.NumCores],

    // Fill links, core side
    output logic     core_fill_valid_o[Cfg.NumCores][Cfg.NumSlices],
    output l1_fill_t core_fill_o      [Cfg.NumCores][Cfg.NumSlices],
    input  logic     core_fill_pop_i  [Cfg.NumCores][Cfg.NumSlices]
);

  for (genvar core = 0; core < Cfg.NumCores; core++) begin : gen_core
    for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_slice

      // Request link, buffered at the slice
      alp_link_buf #(
          .Cfg   (Cfg),
          .data_t(miss_req_t)
      ) u_req_link (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .send_valid_i(core_req_valid_i[core][slice]),
          .send_i      (core_req_i[core][slice]),
          .send_ready_o(core_req_ready_o[core][slice]),
          .recv_valid_o(slice_req_valid_o[slice][core]),
          .recv_o      (slice_req_o[slice][core]),
          .recv_pop_i  (slice_req_pop_i[slice][core])
      );

      // Fill link, buffered at the core
      alp_link_buf #(
          .Cfg   (Cfg),
          .data_t(l1_fill_t)
      ) u_fill_link (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .send_valid_i(slice_fill_valid_i[slice][core]),
          .send_i      (slice_fill_i[slice][core]),
          .send_ready_o(slice_fill_ready_o[slice][core]),
          .recv_valid_o(core_fill_valid_o[core][slice]),
          .recv_o      (core_fill_o[core][slice]),
          .recv_pop_i  (core_fill_pop_i[core][slice])
      );

    end
  end

`ifndef SYNTHESIS
  // Check that each request reaches the slice it names
  for (genvar core = 0; core < Cfg.NumCores; core++) begin : gen_route_check
    for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_slice
      alp_xbar_req_slice :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          core_req_valid_i[core][slice] |->
          alp_slice_of(
          core_req_i[core][slice].vpn, Cfg.NumSlices
      ) == slice_id_t'(slice));

      alp_xbar_req_core :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          core_req_valid_i[core][slice] |-> core_req_i[core][slice].core == core_id_t'(core));
    end
  end
`endif

endmodule
