// Walk requests of pending miss entries under a slow walk side

// Each miss may see the walks of the entries held at its pop, of the parked misses ahead of
// it, and one walk of every other entry while its own entry is pending, before its own walk.
localparam int FairStreamCycles = 6000;
localparam int FairWalksAhead = ParkSlots + 2 * Cfg.SliceMissEntries;

int fair_walks;
int fair_worst;
int fair_misses;
bit fair_armed;
int fair_walks_at_pop[longint];

// Count the walk requests that leave between each miss's pop and its own walk request
always @(posedge clk) begin
  if (rst_n && fair_armed) begin
    for (int core = 0; core < Cores; core++) begin
      if (req_pop[core]) fair_walks_at_pop[page_key(core, req[core].vpn)] = fair_walks;
    end
    if (walk_valid && walk_ready) begin
      longint key;
      key = page_key(int'(walk.core), walk.vpn);
      if (fair_walks_at_pop.exists(key)) begin
        int ahead;
        ahead = fair_walks - fair_walks_at_pop[key];
        if (ahead > fair_worst) fair_worst = ahead;
        fair_walks_at_pop.delete(key);
        fair_misses++;
      end
      fair_walks++;
    end
  end
end

task automatic test_pending_fair();
  int rates[] = '{50, 100, 250};
  any_tlb = 1'b1;
  pop_rate = 1000;
  walk_min = 2;
  walk_max = 2;
  stream_page = StreamBase;
  $display("pending_fair: at most %0d walks ahead of a miss, %0d miss entries, %0d park slots",
           FairWalksAhead, Cfg.SliceMissEntries, ParkSlots);

  // Keep every entry busy while the walk side takes a request in few cycles
  foreach (rates[index]) begin
    longint start;
    walk_ready_rate = rates[index];
    fair_walks = 0;
    fair_worst = 0;
    fair_misses = 0;
    fair_walks_at_pop.delete();
    fair_armed = 1'b1;
    start = cycle;
    while (cycle - start < FairStreamCycles) begin
      feed_stream(1000, 1'b0);
      clocks(1);
    end
    walk_ready_rate = 1000;
    drain($sformatf("pending_fair at walk ready rate %0d", rates[index]));
    fair_armed = 1'b0;
    $display(
        "pending_fair: ready rate %0d, %0d walks, %0d misses walked, at most %0d walks ahead of one",
        rates[index], fair_walks, fair_misses, fair_worst);
    if (fair_misses < 10 * Cfg.SliceMissEntries) begin
      fail($sformatf("only %0d misses walked at ready rate %0d", fair_misses, rates[index]));
    end
    if (fair_worst > FairWalksAhead) begin
      fail($sformatf(
           "a miss saw %0d walk requests before its own at ready rate %0d, at most %0d",
           fair_worst,
           rates[index],
           FairWalksAhead
           ));
    end
  end
endtask
