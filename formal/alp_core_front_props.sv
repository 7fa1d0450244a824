// Core front-end response properties
module alp_core_front_props
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter int unsigned ResponseBound = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup ports of both TLBs, DTLB first
    input logic        req_valid_i[L1Ports],
    input lookup_req_t req_i      [L1Ports],
    input logic        req_ready_i[L1Ports],
    input logic        rsp_valid_i[L1Ports],
    input lookup_rsp_t rsp_i      [L1Ports],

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
`endif

endmodule
