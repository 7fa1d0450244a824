// Core front-end response properties
module alp_core_front_props
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter int unsigned ResponseBound = 4096,
    parameter int unsigned HoldBound =
        Cfg.RespWaitEntries + Cfg.NumSlices + 2 * ((Cfg.NumSlices + 2) / 3)
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup ports of both TLBs, DTLB first
    input logic        req_valid_i[L1Ports],
    input lookup_req_t req_i      [L1Ports],
    input logic        req_ready_i[L1Ports],
    input logic        rsp_valid_i[L1Ports],
    input lookup_rsp_t rsp_i      [L1Ports],

    // Fill buffers, and what may hold a fill back
    input logic     fill_valid_i[Cfg.NumSlices],
    input l1_fill_t fill_i      [Cfg.NumSlices],
    input logic     fill_pop_i  [Cfg.NumSlices],
    input logic     copy_ready_i[      NumTlbs],
    input logic     inv_valid_i,

    // Tag followed by the proofs, any value held from reset
    input req_tag_t watch_tag_i
);

  localparam int unsigned Tags = 1 << ReqTagWidth;
  localparam int unsigned AgeWidth = $clog2(ResponseBound + 1);

  typedef logic [AgeWidth-1:0] age_t;

  logic accept[L1Ports];

  for (genvar port = 0; port < L1Ports; port++) begin : gen_accept
    assign accept[port] = req_valid_i[port] && req_ready_i[port];
  end

`ifdef FORMAL
  // The harness checks the fill side on its own model of the buffer
  logic unused_fill;

  always_comb begin
    unused_fill = inv_valid_i ^ copy_ready_i[0] ^ copy_ready_i[ItlbIndex];
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      unused_fill ^= fill_valid_i[slice] ^ fill_pop_i[slice] ^ (^fill_i[slice].waiters);
    end
  end

  // Follow the watched tag from acceptance to its response
  logic watch_pending_q;
  age_t watch_age_q;
  logic watch_accept;
  int unsigned watch_answers;

  always_comb begin
    watch_accept  = 1'b0;
    watch_answers = 0;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (accept[port] && req_i[port].tag == watch_tag_i) watch_accept = 1'b1;
      if (rsp_valid_i[port] && rsp_i[port].tag == watch_tag_i) watch_answers++;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_pending_q <= 1'b0;
      watch_age_q <= '0;
    end else begin
      if (watch_pending_q && watch_age_q != age_t'(ResponseBound)) watch_age_q <= watch_age_q + 1'b1;
      if (watch_answers != 0) watch_pending_q <= 1'b0;
      if (watch_accept) begin
        watch_pending_q <= 1'b1;
        watch_age_q <= '0;
      end
    end
  end

  // One-expression forms for the property checker
  rsp_expected :
  assert property (@(posedge clk_i) !rst_ni || watch_answers == 0 || watch_pending_q);
  rsp_single :
  assert property (@(posedge clk_i) !rst_ni || watch_answers <= 1);
  rsp_in_time :
  assert property (@(posedge clk_i)
      !rst_ni || !watch_pending_q || watch_age_q < age_t'(ResponseBound));
`else
  // Tags accepted and not yet answered
  logic [Tags-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned port = 0; port < L1Ports; port++) begin
        if (rsp_valid_i[port]) outstanding_q[rsp_i[port].tag] <= 1'b0;
      end
      for (int unsigned port = 0; port < L1Ports; port++) begin
        if (accept[port]) outstanding_q[req_i[port].tag] <= 1'b1;
      end
    end
  end

  logic unused_watch;
  assign unused_watch = ^watch_tag_i;

  for (genvar port = 0; port < L1Ports; port++) begin : gen_checks
    // A response answers an outstanding tag
    alp_core_front_rsp_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        rsp_valid_i[port] |-> outstanding_q[rsp_i[port].tag]);

    // No two ports answer one tag together
    for (genvar other = port + 1; other < L1Ports; other++) begin : gen_pair
      alp_core_front_rsp_single :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          rsp_valid_i[port] && rsp_valid_i[other] |-> rsp_i[port].tag != rsp_i[other].tag);
    end

    // Every accepted lookup is answered within the bound
    property answered_in_time;
      req_tag_t tag;
      (accept[port], tag = req_i[port].tag) |-> ##[1:ResponseBound]
          (rsp_valid_i[0] && rsp_i[0].tag == tag) || (rsp_valid_i[1] && rsp_i[1].tag == tag) ||
          (rsp_valid_i[2] && rsp_i[2].tag == tag);
    endproperty
    alp_core_front_rsp_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) answered_in_time);
  end

  // A fill waits only while a fill on the links names a TLB whose copies are all in use, in
  // the first two cycles of an operation, or while a fill of another slice is taken
  logic any_pop;
  logic any_copy_wait;
  logic inv_seen_q;
  logic inv_second_q;
  logic op_start;
  logic [Cfg.NumSlices-1:0] copy_wait;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_seen_q   <= 1'b0;
      inv_second_q <= 1'b0;
    end else begin
      inv_seen_q   <= inv_valid_i;
      inv_second_q <= inv_valid_i && !inv_seen_q;
    end
  end

  assign op_start = (inv_valid_i && !inv_seen_q) || inv_second_q;

  for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_copy_wait
    assign copy_wait[slice] = fill_valid_i[slice] && (
        (fill_i[slice].waiters[L1MissPerTlb-1:0] != '0 && !copy_ready_i[0]) ||
        (fill_i[slice].waiters[2*L1MissPerTlb-1:L1MissPerTlb] != '0 && !copy_ready_i[ItlbIndex]));
  end

  always_comb begin
    any_pop = 1'b0;
    for (int unsigned slice = 0; slice < Cfg.NumSlices; slice++) begin
      if (fill_pop_i[slice]) any_pop = 1'b1;
    end
  end

  assign any_copy_wait = copy_wait != '0;

  // Every fill is held for at most HoldBound cycles in a row
  for (genvar slice = 0; slice < Cfg.NumSlices; slice++) begin : gen_fill_checks
    logic held;
    logic [$clog2(HoldBound + 2)-1:0] held_q;

    assign held = fill_valid_i[slice] && !fill_pop_i[slice];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) held_q <= '0;
      else if (!held) held_q <= '0;
      else if (int'(held_q) <= HoldBound) held_q <= held_q + 1'b1;
    end

    alp_core_front_fill_held_reason :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        held |-> any_copy_wait || op_start || any_pop);
    alp_core_front_fill_held_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held |-> int'(held_q) < HoldBound);
  end
`endif

endmodule
