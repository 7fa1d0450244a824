// Memory port free list
module alp_mem_pool #(
    parameter alp_pkg::alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter int unsigned Entries = Cfg.AxiIds,
    parameter int unsigned Releases = 2,
    localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                  clk_i,
    // The assertions' disable condition counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                  avail_o,
    output logic [IndexWidth-1:0] index_o,
    input  logic                  take_i,
    input  logic                  release_valid_i[Releases],
    input  logic [IndexWidth-1:0] release_index_i[Releases],
    output logic [   Entries-1:0] busy_o
);

  logic [Entries-1:0] busy_q;
  logic [Entries-1:0] busy_d;

  // Pick the lowest free entry
  always_comb begin
    index_o = '0;
    for (int unsigned entry = Entries; entry > 0; entry--) begin
      if (!busy_q[entry-1]) index_o = IndexWidth'(entry - 1);
    end
  end

  assign avail_o = ~&busy_q;
  assign busy_o  = busy_q;

  // Mark the taken entry, clear released ones
  always_comb begin
    busy_d = busy_q;
    if (take_i) busy_d[index_o] = 1'b1;
    for (int unsigned port = 0; port < Releases; port++) begin
      if (release_valid_i[port]) busy_d[release_index_i[port]] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) busy_q <= '0;
    else busy_q <= busy_d;
  end

`ifndef SYNTHESIS
  alp_mem_pool_take_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> avail_o);

  for (genvar port = 0; port < Releases; port++) begin : gen_release_checks
    alp_mem_pool_release_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_valid_i[port] |-> busy_q[release_index_i[port]]);

    alp_mem_pool_release_not_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        release_valid_i[port] && take_i |-> release_index_i[port] != index_o);

    for (genvar other = port + 1; other < Releases; other++) begin : gen_pairs
      alp_mem_pool_release_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          release_valid_i[port] && release_valid_i[other]
          |-> release_index_i[port] != release_index_i[other]);
    end
  end
`endif

endmodule
