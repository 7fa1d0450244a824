// Memory port properties
module alp_mem_port_props
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type mem_rsp_t = alp_pkg::mem_rsp_t,
    parameter type axi_aw_t = alp_pkg::axi_aw_t,
    parameter type axi_w_t = alp_pkg::axi_w_t,
    parameter type axi_b_t = alp_pkg::axi_b_t,
    parameter type axi_ar_t = alp_pkg::axi_ar_t,
    parameter type axi_r_t = alp_pkg::axi_r_t,
    parameter int unsigned SourceWidth = MemSrcIdWidth,
    parameter int unsigned ResponseBound = 4096,
    parameter bit CheckWalkRefusal = 1'b0,
    parameter int unsigned WalkRefusal = 6
) (
    input logic clk_i,
    input logic rst_ni,

    // Requesters
    input logic     walk_req_valid_i,
    input mem_req_t walk_req_i,
    input logic     walk_req_ready_i,
    input logic     walk_rsp_valid_i,
    input mem_rsp_t walk_rsp_i,
    input logic     tag_req_valid_i,
    input mem_req_t tag_req_i,
    input logic     tag_req_ready_i,
    input logic     tag_rsp_valid_i,
    input mem_rsp_t tag_rsp_i,

    // AXI5 manager
    input logic    axi_aw_valid_i,
    input axi_aw_t axi_aw_i,
    input logic    axi_aw_ready_i,
    input logic    axi_b_valid_i,
    input axi_b_t  axi_b_i,
    input logic    axi_b_ready_i,
    input logic    axi_ar_valid_i,
    input axi_ar_t axi_ar_i,
    input logic    axi_ar_ready_i,
    input logic    axi_r_valid_i,
    input axi_r_t  axi_r_i,
    input logic    axi_r_ready_i
);

  localparam int unsigned Requesters = 2;
  localparam int unsigned Sources = 1 << SourceWidth;
  localparam int unsigned AgeWidth = $clog2(ResponseBound + 1);
  localparam int unsigned CountWidth = $clog2(Sources + 1);

  typedef logic [SourceWidth-1:0] source_t;
  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [AxiIdWidth-1:0] id_t;

  logic    accept          [Requesters];
  source_t accept_source   [Requesters];
  logic    answer          [Requesters];
  source_t answer_source   [Requesters];
  logic    answer_expected [Requesters];
  logic    count_ok        [Requesters];
  logic    within_bound    [Requesters];

  // Requester ports as arrays
  assign accept[0] = walk_req_valid_i && walk_req_ready_i;
  assign accept[1] = tag_req_valid_i && tag_req_ready_i;
  assign accept_source[0] = source_t'(walk_req_i.src);
  assign accept_source[1] = source_t'(tag_req_i.src);
  assign answer[0] = walk_rsp_valid_i;
  assign answer[1] = tag_rsp_valid_i;
  assign answer_source[0] = source_t'(walk_rsp_i.src);
  assign answer_source[1] = source_t'(tag_rsp_i.src);

  // Track every accepted request until its response
  for (genvar requester = 0; requester < Requesters; requester++) begin : gen_requester
    logic   [Sources-1:0] pending_q;
    age_t                 age_q          [Sources];
    count_t               outstanding_q;
    logic   [Sources-1:0] late;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q     <= '0;
        outstanding_q <= '0;
        for (int unsigned source = 0; source < Sources; source++) age_q[source] <= '0;
      end else begin
        outstanding_q <= outstanding_q + count_t'(accept[requester]) -
            count_t'(answer[requester]);
        for (int unsigned source = 0; source < Sources; source++) begin
          if (pending_q[source] && age_q[source] != age_t'(ResponseBound)) begin
            age_q[source] <= age_q[source] + age_t'(1);
          end
          if (answer[requester] && answer_source[requester] == source_t'(source)) begin
            pending_q[source] <= 1'b0;
          end
          if (accept[requester] && accept_source[requester] == source_t'(source)) begin
            pending_q[source] <= 1'b1;
            age_q[source] <= '0;
          end
        end
      end
    end

    always_comb begin
      for (int unsigned source = 0; source < Sources; source++) begin
        late[source] = pending_q[source] && age_q[source] >= age_t'(ResponseBound);
      end
    end

    assign answer_expected[requester] = !answer[requester] ||
        pending_q[answer_source[requester]];
    assign count_ok[requester] = !answer[requester] || outstanding_q != '0;
    assign within_bound[requester] = late == '0;
  end

  // Outstanding AXI IDs
  logic [Cfg.AxiIds-1:0] read_owed_q;
  logic [Cfg.AxiIds-1:0] write_owed_q;
  logic                  ar_take;
  logic                  aw_take;
  logic                  r_take;
  logic                  b_take;
  logic                  ar_id_free;
  logic                  aw_id_free;
  logic                  ids_apart;

  assign ar_take = axi_ar_valid_i && axi_ar_ready_i;
  assign aw_take = axi_aw_valid_i && axi_aw_ready_i;
  assign r_take  = axi_r_valid_i && axi_r_ready_i;
  assign b_take  = axi_b_valid_i && axi_b_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_owed_q  <= '0;
      write_owed_q <= '0;
    end else begin
      for (int unsigned id = 0; id < Cfg.AxiIds; id++) begin
        if (r_take && axi_r_i.id == id_t'(id)) read_owed_q[id] <= 1'b0;
        if (b_take && axi_b_i.id == id_t'(id)) write_owed_q[id] <= 1'b0;
        if ((ar_take && axi_ar_i.id == id_t'(id)) || (aw_take && axi_aw_i.id == id_t'(id))) begin
          read_owed_q[id] <= 1'b1;
        end
        if (aw_take && axi_aw_i.id == id_t'(id)) write_owed_q[id] <= 1'b1;
      end
    end
  end

  assign ar_id_free = !ar_take || (int'(axi_ar_i.id) < int'(Cfg.AxiIds) &&
      !read_owed_q[axi_ar_i.id] && !write_owed_q[axi_ar_i.id]);
  assign aw_id_free = !aw_take || (int'(axi_aw_i.id) < int'(Cfg.AxiIds) &&
      !read_owed_q[axi_aw_i.id] && !write_owed_q[axi_aw_i.id]);
  assign ids_apart = !(ar_take && aw_take) || axi_ar_i.id != axi_aw_i.id;

  // Count the cycles in a row that an offered walk request is refused
  localparam int unsigned RefusedWidth = $clog2(WalkRefusal + 2);

  logic                    walk_refused;
  logic [RefusedWidth-1:0] walk_refused_q;
  logic                    walk_refusal_ok;

  assign walk_refused = walk_req_valid_i && !walk_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) walk_refused_q <= '0;
    else if (!walk_refused) walk_refused_q <= '0;
    else if (32'(walk_refused_q) <= WalkRefusal) walk_refused_q <= walk_refused_q + 1'b1;
  end

  assign walk_refusal_ok = !CheckWalkRefusal || !walk_refused ||
      32'(walk_refused_q) < WalkRefusal;

`ifdef FORMAL
  // One-expression forms for the property checker
  walk_rsp_expected :
  assert property (@(posedge clk_i) !rst_ni || answer_expected[0]);
  tag_rsp_expected :
  assert property (@(posedge clk_i) !rst_ni || answer_expected[1]);
  walk_rsp_counted :
  assert property (@(posedge clk_i) !rst_ni || count_ok[0]);
  tag_rsp_counted :
  assert property (@(posedge clk_i) !rst_ni || count_ok[1]);
  walk_rsp_in_time :
  assert property (@(posedge clk_i) !rst_ni || within_bound[0]);
  tag_rsp_in_time :
  assert property (@(posedge clk_i) !rst_ni || within_bound[1]);
  ar_id_unused :
  assert property (@(posedge clk_i) !rst_ni || ar_id_free);
  aw_id_unused :
  assert property (@(posedge clk_i) !rst_ni || aw_id_free);
  ar_aw_ids_apart :
  assert property (@(posedge clk_i) !rst_ni || ids_apart);
  walk_req_taken :
  assert property (@(posedge clk_i) !rst_ni || walk_refusal_ok);
`else
  for (genvar requester = 0; requester < Requesters; requester++) begin : gen_checks
    // One response per accepted request
    alp_mem_port_rsp_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        answer[requester] |-> gen_requester[requester].pending_q[answer_source[requester]]);
    alp_mem_port_rsp_counted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        answer[requester] |-> gen_requester[requester].outstanding_q != '0);

    // No request waits past the bound
    property answered_in_time;
      source_t source;
      (accept[requester], source = accept_source[requester]) |-> ##[1:ResponseBound]
          answer[requester] && answer_source[requester] == source;
    endproperty
    alp_mem_port_rsp_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) answered_in_time);
  end

  // An ID is issued only when free
  alp_mem_port_ar_id_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_take |-> !read_owed_q[axi_ar_i.id] && !write_owed_q[axi_ar_i.id]);
  alp_mem_port_aw_id_unused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_take |-> !read_owed_q[axi_aw_i.id] && !write_owed_q[axi_aw_i.id]);
  alp_mem_port_ar_aw_ids_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_take && aw_take |-> axi_ar_i.id != axi_aw_i.id);

  // Report the longest run of refusals seen
  int unsigned walk_refused_run;
  int unsigned walk_refused_most;
  int unsigned walk_refused_runs;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_refused_run  <= 0;
      walk_refused_most <= 0;
      walk_refused_runs <= 0;
    end else if (walk_refused) begin
      walk_refused_run <= walk_refused_run + 1;
      if (walk_refused_run + 1 > walk_refused_most) walk_refused_most <= walk_refused_run + 1;
      if (walk_refused_run == 0) walk_refused_runs <= walk_refused_runs + 1;
    end else begin
      walk_refused_run <= 0;
    end
  end

  final begin
    if (CheckWalkRefusal) begin
      $display("%m: %0d walk request refusals, the longest %0d cycles against a bound of %0d",
               walk_refused_runs, walk_refused_most, WalkRefusal);
    end
  end

  // A walk request refused for WalkRefusal cycles in a row is taken in the next
  if (CheckWalkRefusal) begin : gen_walk_refusal
    alp_mem_port_walk_req_taken :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        walk_refused [* WalkRefusal] |=> !walk_req_valid_i || walk_req_ready_i);
  end
`endif

endmodule
