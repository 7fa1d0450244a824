// Slice miss entry pending pick properties
module alp_l2_miss_props #(
    parameter int unsigned Entries = 8,
    parameter int unsigned IndexWidth = 3,
    parameter bit CheckTime = 1'b0,
    parameter int unsigned WalkRefusal = 0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [   Entries-1:0] pending_i,
    input logic                  load_pending_i,
    input logic [IndexWidth-1:0] pending_index_i
);

  // A pending entry is loaded after at most one load of each other entry, and loads follow each
  // other within WalkRefusal + 2 cycles. The walk register holds the entry's own last request
  // when seven others are ahead of it, and that request has been refused once already.
  localparam int unsigned PassedBound = Entries - 1;
  localparam int unsigned WaitBound = Entries * (WalkRefusal + 2) - 2;
  localparam int unsigned PassedWidth = $clog2(Entries + 1);
  localparam int unsigned WaitWidth = $clog2(WaitBound + 2);

  typedef logic [PassedWidth-1:0] passed_t;
  typedef logic [WaitWidth-1:0] wait_t;

  passed_t passed_q[Entries];
  wait_t   waited_q[Entries];
  logic    loaded  [Entries];
  logic    fair    [Entries];
  logic    in_time [Entries];

  // Count the loads of other entries and the cycles while each entry is pending
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry
    assign loaded[entry] = load_pending_i && pending_index_i == IndexWidth'(entry);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[entry] <= '0;
        waited_q[entry] <= '0;
      end else if (!pending_i[entry] || loaded[entry]) begin
        passed_q[entry] <= '0;
        waited_q[entry] <= '0;
      end else begin
        if (load_pending_i && 32'(passed_q[entry]) <= PassedBound) begin
          passed_q[entry] <= passed_q[entry] + 1'b1;
        end
        if (32'(waited_q[entry]) <= WaitBound) waited_q[entry] <= waited_q[entry] + 1'b1;
      end
    end

    assign fair[entry] = 32'(passed_q[entry]) <= PassedBound;
    assign in_time[entry] = !CheckTime || !pending_i[entry] || 32'(waited_q[entry]) <= WaitBound;
  end

`ifdef FORMAL
  // One-expression forms for the property checker
  logic all_fair;
  logic all_in_time;

  always_comb begin
    all_fair = 1'b1;
    all_in_time = 1'b1;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      all_fair = all_fair && fair[entry];
      all_in_time = all_in_time && in_time[entry];
    end
  end

  pending_fair :
  assert property (@(posedge clk_i) !rst_ni || all_fair);
  pending_in_time :
  assert property (@(posedge clk_i) !rst_ni || all_in_time);
`else
  // Report the longest waits seen
  int unsigned loads_checked;
  int unsigned most_passed;
  int unsigned most_waited;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loads_checked <= 0;
      most_passed   <= 0;
      most_waited   <= 0;
    end else if (load_pending_i) begin
      loads_checked <= loads_checked + 1;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (loaded[entry] && 32'(passed_q[entry]) > most_passed)
          most_passed <= 32'(passed_q[entry]);
        if (loaded[entry] && 32'(waited_q[entry]) > most_waited)
          most_waited <= 32'(waited_q[entry]);
      end
    end
  end

  final begin
    if (CheckTime) begin
      $display("%m: %0d pending loads, at most %0d other loads and %0d cycles ahead of one",
               loads_checked, most_passed, most_waited);
    end else begin
      $display("%m: %0d pending loads, at most %0d other loads ahead of one", loads_checked,
               most_passed);
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_checks
    // Loaded before an eighth load of another entry
    alp_l2_miss_pending_fair_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pending_i[entry] && load_pending_i && 32'(passed_q[entry]) == PassedBound |->
        loaded[entry]);

    // Loaded within the wait bound
    if (CheckTime) begin : gen_time
      alp_l2_miss_pending_in_time :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          pending_i[entry] |-> 32'(waited_q[entry]) <= WaitBound);
    end
  end
`endif

endmodule
