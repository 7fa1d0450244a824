// Core front-end response bound under invalidations
module alp_core_front_inv_props
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter int unsigned QuietBound = 4096
) (
    input logic clk_i,
    input logic rst_ni,

    // Lookup ports of both TLBs, DTLB first
    input logic        req_valid_i[L1Ports],
    input lookup_req_t req_i      [L1Ports],
    input logic        req_ready_i[L1Ports],
    input logic        rsp_valid_i[L1Ports],
    input lookup_rsp_t rsp_i      [L1Ports],

    // Invalidation channel as the core sees it
    input logic inv_valid_i,

    // Tag followed by the proofs, any value held from reset
    input req_tag_t watch_tag_i
);

  localparam int unsigned Tags = 1 << ReqTagWidth;
  localparam int unsigned AgeWidth = $clog2(QuietBound + 1);

  typedef logic [AgeWidth-1:0] age_t;

  logic accept[L1Ports];

  for (genvar port = 0; port < L1Ports; port++) begin : gen_accept
    assign accept[port] = req_valid_i[port] && req_ready_i[port];
  end

  // Count the wait of a lookup from the later of its acceptance and the last cycle in which
  // an operation was on the channel, because an operation may refuse the fill of any round
`ifdef FORMAL
  logic watch_pending_q;
  age_t watch_age_q;
  logic watch_accept;
  logic watch_answered;

  always_comb begin
    watch_accept   = 1'b0;
    watch_answered = 1'b0;
    for (int unsigned port = 0; port < L1Ports; port++) begin
      if (accept[port] && req_i[port].tag == watch_tag_i) watch_accept = 1'b1;
      if (rsp_valid_i[port] && rsp_i[port].tag == watch_tag_i) watch_answered = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_pending_q <= 1'b0;
      watch_age_q <= '0;
    end else begin
      if (watch_answered) watch_pending_q <= 1'b0;
      if (watch_accept) watch_pending_q <= 1'b1;
      if (watch_accept || inv_valid_i) watch_age_q <= '0;
      else if (watch_pending_q && watch_age_q != age_t'(QuietBound)) begin
        watch_age_q <= watch_age_q + 1'b1;
      end
    end
  end

  rsp_after_inv :
  assert property (@(posedge clk_i)
      !rst_ni || !watch_pending_q || watch_age_q < age_t'(QuietBound));
`else
  logic [Tags-1:0] outstanding_q;
  age_t            quiet_age_q[Tags];
  logic [Tags-1:0] late;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      for (int unsigned tag = 0; tag < Tags; tag++) quiet_age_q[tag] <= '0;
    end else begin
      for (int unsigned tag = 0; tag < Tags; tag++) begin
        if (inv_valid_i) quiet_age_q[tag] <= '0;
        else if (outstanding_q[tag] && quiet_age_q[tag] != age_t'(QuietBound)) begin
          quiet_age_q[tag] <= quiet_age_q[tag] + 1'b1;
        end
      end
      for (int unsigned port = 0; port < L1Ports; port++) begin
        if (rsp_valid_i[port]) outstanding_q[rsp_i[port].tag] <= 1'b0;
      end
      for (int unsigned port = 0; port < L1Ports; port++) begin
        if (accept[port]) begin
          outstanding_q[req_i[port].tag] <= 1'b1;
          quiet_age_q[req_i[port].tag]   <= '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned tag = 0; tag < Tags; tag++) begin
      late[tag] = outstanding_q[tag] && quiet_age_q[tag] == age_t'(QuietBound);
    end
  end

  logic unused_watch;
  assign unused_watch = ^watch_tag_i;

  // Every outstanding lookup is answered within the bound of the quiet channel
  alp_core_front_rsp_after_inv :
  assert property (@(posedge clk_i) disable iff (!rst_ni) late == '0);
`endif

endmodule
