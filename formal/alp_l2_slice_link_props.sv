// L2 slice fill-link and walk-time properties
module alp_l2_slice_link_props
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter int unsigned FillStall = 4096,
    parameter int unsigned WalkLatency = 4096,
    parameter int unsigned WalkRefusal = 4096,
    parameter int unsigned UnparkedBound = 8192,
    parameter int unsigned LinkAnyBound = 8192,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned Walks = 1 << SliceMissIdWidth
) (
    input logic clk_i,
    input logic rst_ni,

    // Request and fill links
    input logic      req_valid_i [NumCores],
    input miss_req_t req_i       [NumCores],
    input logic      req_pop_i   [NumCores],
    input logic      fill_valid_i[NumCores],
    input l1_fill_t  fill_i      [NumCores],
    input logic      fill_ready_i[NumCores],

    // Walk requests and results
    input logic      walk_valid_i,
    input walk_req_t walk_i,
    input logic      walk_ready_i,
    input logic      result_valid_i,
    input walk_rsp_t result_i,

    // Misses parked in S4 or waiting in the slice, and the invalidation channel
    input logic      park_i,
    input logic      parked_i,
    input miss_req_t s4_req_i,
    input logic      inv_valid_i
);

  typedef logic [31:0] count_t;

  // A fill offered on a link is taken within FillStall cycles
  for (genvar core = 0; core < NumCores; core++) begin : gen_stall_checks
    logic   stalled;
    count_t stall_q;

    assign stalled = fill_valid_i[core] && !fill_ready_i[core];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) stall_q <= '0;
      else if (!stalled) stall_q <= '0;
      else if (stall_q != '1) stall_q <= stall_q + 1'b1;
    end

    alp_l2_slice_fill_stall :
    assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |-> stall_q < FillStall);
  end

  // The walk side presents some result while any walk is overdue, that is, taken WalkLatency
  // + 2 or more cycles ago and not yet presented
  logic [Walks-1:0] overdue;

  for (genvar index = 0; index < Walks; index++) begin : gen_walk_checks
    logic   owed_q;
    count_t age_q;
    logic   taken;
    logic   presented;

    assign taken = walk_valid_i && walk_ready_i && walk_i.miss_id == slice_miss_id_t'(index);
    assign presented = result_valid_i && result_i.miss_id == slice_miss_id_t'(index);
    assign overdue[index] = owed_q && !presented && age_q >= WalkLatency + 2;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q <= 1'b0;
        age_q  <= '0;
      end else begin
        if (presented) owed_q <= 1'b0;
        if (taken) owed_q <= 1'b1;
        if (taken) age_q <= 32'd1;
        else if (age_q != '1) age_q <= age_q + 1'b1;
      end
    end
  end

  alp_l2_slice_walk_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) overdue != '0 |-> result_valid_i);

  // A walk request is refused in a cycle only after at most WalkRefusal refused cycles
  logic   refused;
  count_t refused_q;

  assign refused = walk_valid_i && !walk_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) refused_q <= '0;
    else if (!refused) refused_q <= '0;
    else if (refused_q != '1) refused_q <= refused_q + 1'b1;
  end

  alp_l2_slice_walk_refusal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) refused |-> refused_q <= WalkRefusal);

  // A popped miss that never parks is filled within the bound, counted from the later of its
  // pop and the last cycle with an operation on the channel
  for (genvar core = 0; core < NumCores; core++) begin : gen_fill_checks
    for (genvar miss = 0; miss < L1MissMaskWidth; miss++) begin : gen_miss
      logic   pending_q;
      logic   parked_q;
      count_t age_q;
      logic   taken;
      logic   filled;
      logic   parked;

      assign taken = req_valid_i[core] && req_pop_i[core] &&
          req_i[core].miss_id == l1_miss_id_t'(miss);
      assign filled = fill_valid_i[core] && fill_ready_i[core] && fill_i[core].waiters[miss];
      assign parked = park_i && s4_req_i.core == core_id_t'(core) &&
          s4_req_i.miss_id == l1_miss_id_t'(miss);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pending_q <= 1'b0;
          parked_q  <= 1'b0;
          age_q     <= '0;
        end else begin
          if (filled) pending_q <= 1'b0;
          if (parked) parked_q <= 1'b1;
          if (taken || inv_valid_i) age_q <= '0;
          else if (age_q != '1) age_q <= age_q + 1'b1;
          if (taken) begin
            pending_q <= 1'b1;
            parked_q  <= 1'b0;
          end
        end
      end

      alp_l2_slice_unparked_fill_in_time :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pending_q && !parked_q && !parked |-> age_q < UnparkedBound);
    end
  end

  // A miss on a link is popped within the bound in every cycle, parked or not, counted from
  // the last operation on the channel, and while it waits every other link is popped at most
  // once in cycles with a miss parked or retried
  for (genvar core = 0; core < NumCores; core++) begin : gen_pop_checks
    logic waiting;
    count_t wait_q;
    logic [NumCores-1:0] passed_q;
    logic [NumCores-1:0] passed_now;

    assign waiting = req_valid_i[core] && !req_pop_i[core];

    always_comb begin
      for (int unsigned other = 0; other < NumCores; other++) begin
        passed_now[other] = parked_i && other != core && req_pop_i[other];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_q   <= '0;
        passed_q <= '0;
      end else if (!waiting) begin
        wait_q   <= '0;
        passed_q <= '0;
      end else begin
        if (inv_valid_i) wait_q <= '0;
        else if (wait_q != '1) wait_q <= wait_q + 1'b1;
        passed_q <= passed_q | passed_now;
      end
    end

    alp_l2_slice_link_any_pop_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waiting |-> wait_q < LinkAnyBound);

    alp_l2_slice_link_passed_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiting |-> (passed_q & passed_now) == '0);
  end

endmodule
