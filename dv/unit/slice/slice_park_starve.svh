// Parked miss starvation probe

// The interface specification (Requests that meet, misses that find every miss entry of
// their slice busy) gives miss entries to held misses in the order the slice took them, so
// no miss popped after the target may take an entry first. The probe also asserts that the
// target is filled before the stream ends plus a drain allowance.
localparam int ParkSlots = 8;
localparam int StarveStreamCycles = 3000;
localparam int StarveHoldLimit = 16;

// The drain allows every L1 miss that can be outstanding the 44-cycle fill bound of an
// unparked slice miss in turn, because no new miss arrives to overtake them.
localparam int EntryLifetime = 44;
localparam longint DrainAllowance = longint'(Cores * MissIds * EntryLifetime);
localparam vpn_t StreamBase = 52'h70_0000;

// Target miss and what is seen of it
bit target_armed;
int target_core;
int target_id;
vpn_t target_page;
longint target_pop;
longint target_walk;
longint target_fill;
int target_overtakes;
int target_ahead;
int target_parks;
longint pop_time[longint];
vpn_t stream_page;

function automatic longint page_key(int core, vpn_t vpn);
  return (longint'(core) << VpnWidth) | longint'(vpn);
endfunction

// Walk requests leave in allocation order because the walk port is always ready, so a walk
// of a miss popped after the target, ahead of the target's own walk, is one overtake. A walk
// leaves in the cycle after its allocation, so one from two cycles after the target's pop
// on belongs to an entry taken after the target was popped.
always @(posedge clk) begin
  if (rst_n && target_armed) begin
    for (int core = 0; core < Cores; core++) begin
      if (req_pop[core]) begin
        pop_time[page_key(core, req[core].vpn)] = cycle;
        if (core == target_core && req[core].vpn == target_page && target_pop < 0) begin
          target_pop = cycle;
        end
      end
    end

    if (walk_valid && walk_ready && target_pop >= 0 && target_walk < 0) begin
      longint key;
      key = page_key(int'(walk.core), walk.vpn);
      if (int'(walk.core) == target_core && walk.vpn == target_page) target_walk = cycle;
      else if (pop_time.exists(key) && pop_time[key] > target_pop) target_overtakes++;
      else if (cycle >= target_pop + 2) target_ahead++;
    end

    if (fill_valid[target_core] && fill_ready[target_core] && target_fill < 0 &&
        fill[target_core].waiters[target_id]) begin
      target_fill = cycle;
    end

    if (dut.u_miss.park && int'(dut.u_miss.s4_req_i.core) == target_core &&
        dut.u_miss.s4_req_i.vpn == target_page) begin
      target_parks++;
    end
  end
end

// Place of the target in the park FIFO, -1 while it is not parked
function automatic int target_place();
  for (int place = 0; place < int'(dut.u_miss.park_count_q); place++) begin
    miss_req_t item;
    item = dut.u_miss.park_q[(int'(dut.u_miss.park_head_q)+place)%ParkSlots];
    if (int'(item.core) == target_core && item.vpn == target_page) return place;
  end
  return -1;
endfunction

// Send new misses to pages that nothing maps, so that each one walks and none merge
function automatic void feed_stream(int rate, bit skip_target_core);
  for (int core = 0; core < Cores; core++) begin
    if (skip_target_core && core == target_core) continue;
    if ($urandom_range(999) < rate) begin
      if (start_miss(core, CtxSingleB, stream_page, ACC_LOAD, 1'b0)) stream_page++;
    end
  end
endfunction

// One target against one release pattern. A gap of 0 draws each gap at random, and a gap
// below 0 follows the park FIFO and releases a walk while the target is parked behind
// another miss, or after StarveHoldLimit cycles so that every walk still finishes.
task automatic starve_round(int round, int gap, int rate, int lead, output longint wait_cycles,
                            output int overtakes, output int parks);
  int walks_before;
  int since_release;
  int next_gap;
  longint start;
  longint stream_end;
  string pattern;
  pattern = gap > 0 ? $sformatf("gap %0d", gap) : (gap == 0 ? "random gaps" : "adaptive");

  // Hold every miss entry with walks of the other cores
  target_core = round % Cores;
  target_page = leaf_of(PoolAsid2, SIZE_2M, 1).base + vpn_t'(round);
  target_pop = -1;
  target_walk = -1;
  target_fill = -1;
  target_overtakes = 0;
  target_ahead = 0;
  target_parks = 0;
  target_armed = 1'b1;
  walks_before = walk_requests;
  hold_walks = 1'b1;
  start = cycle;
  while (walk_requests - walks_before < Cfg.SliceMissEntries && cycle - start < 400) begin
    feed_stream(1000, Cores > 1);
    clocks(1);
  end
  if (walk_requests - walks_before < Cfg.SliceMissEntries) fail("miss entries did not fill");

  // Park a few stream misses, then the target
  for (int step = 0; step < lead; step++) begin
    feed_stream(rate, Cores > 1);
    clocks(1);
  end
  if (!start_miss(target_core, CtxSingleB, target_page, ACC_LOAD, 1'b0)) begin
    fail($sformatf("round %0d: core %0d has no free miss entry for the target", round, target_core
         ));
  end
  target_id = -1;
  for (int id = 0; id < MissIds; id++) begin
    if (l1[target_core][id].busy && l1[target_core][id].req.vpn == target_page) target_id = id;
  end

  // Stream misses around the target and release walks one at a time
  since_release = 0;
  next_gap = gap > 0 ? gap : $urandom_range(2, round % 2 != 0 ? 8 : 24);
  start = cycle;
  while (target_fill < 0 && cycle - start < StarveStreamCycles) begin
    bit free_one;
    feed_stream(rate, 1'b0);
    since_release++;
    if (gap >= 0) free_one = since_release >= next_gap;
    else free_one = (since_release >= 2 && target_place() >= 1) || since_release >= StarveHoldLimit;
    hold_walks = !free_one;
    if (free_one) begin
      since_release = 0;
      if (gap == 0) next_gap = $urandom_range(2, round % 2 != 0 ? 8 : 24);
    end
    clocks(1);
  end
  stream_end = cycle;

  // Drain and judge the target
  drain($sformatf("park_starve round %0d", round));
  target_armed = 1'b0;
  wait_cycles = target_fill - target_pop;
  overtakes = target_overtakes;
  parks = target_parks;
  $display("park_starve: round %0d, %s, rate %0d, lead %0d, target core %0d miss %0d", round,
           pattern, rate, lead, target_core, target_id);
  $display(
      "park_starve: round %0d waited %0d cycles, parked %0d times, %0d walks ahead, overtaken %0d times%s",
      round, wait_cycles, parks, target_ahead, overtakes,
           target_fill > stream_end ? ", filled in the drain" : "");
  if (target_pop < 0 || target_fill < 0) begin
    fail($sformatf("round %0d: target miss never filled", round));
  end else if (target_fill > stream_end + DrainAllowance) begin
    fail($sformatf(
         "round %0d: target filled %0d cycles after the stream ended, allowance %0d",
         round,
         target_fill - stream_end,
         DrainAllowance
         ));
  end
  if (overtakes != 0) begin
    fail($sformatf("round %0d: target overtaken %0d times", round, overtakes));
  end
  if (target_ahead >= ParkSlots) begin
    fail($sformatf("round %0d: %0d earlier misses took an entry after the target was popped",
                   round, target_ahead));
  end
  if (parks == 0) fail($sformatf("round %0d: the target was never parked", round));
endtask

task automatic test_park_starve();
  int gaps[] = '{2, 3, 4, 5, 6, 8, 12, 20, -1};
  int rates[] = '{1000, 300};
  int random_rates[] = '{1000, 600, 300, 150};
  int rounds;
  int round;
  int over_slots;
  longint worst_wait;
  int worst_overtakes;
  int worst_parks;
  if (leaf_of(PoolAsid2, SIZE_2M, 1).piece(0) != SIZE_4K) fail("park_starve needs 4 KiB pieces");
  pop_rate = 1000;
  walk_ready_rate = 1000;
  walk_min = 2;
  walk_max = 2;
  any_tlb = 1'b1;
  stream_page = StreamBase;
  round = 0;
  over_slots = 0;
  worst_wait = 0;
  worst_overtakes = 0;
  worst_parks = 0;
  $display("park_starve: drain allowance %0d cycles, %0d park slots", DrainAllowance, ParkSlots);

  // Run fixed and adaptive patterns with an early and a late target, then random gaps
  rounds = gaps.size() * rates.size() * 2 + random_rates.size() * 10;
  for (int index = 0; index < rounds; index++) begin
    int gap;
    int rate;
    int lead;
    longint wait_cycles;
    int overtakes;
    int parks;
    if (index < gaps.size() * rates.size() * 2) begin
      gap  = gaps[(index/2)%gaps.size()];
      rate = rates[index/(2*gaps.size())];
      lead = index % 2 != 0 ? $urandom_range(4, 12) : $urandom_range(0, 1);
    end else begin
      gap  = 0;
      rate = random_rates[(index-gaps.size()*rates.size()*2)/10];
      lead = $urandom_range(0, 12);
    end
    starve_round(round, gap, rate, lead, wait_cycles, overtakes, parks);
    if (wait_cycles > worst_wait) worst_wait = wait_cycles;
    if (overtakes > worst_overtakes) worst_overtakes = overtakes;
    if (parks > worst_parks) worst_parks = parks;
    if (overtakes != 0) over_slots++;
    round++;
  end
  $display("park_starve: %0d rounds, worst wait %0d cycles, most overtakes %0d, most parks %0d",
           round, worst_wait, worst_overtakes, worst_parks);
  $display("park_starve: %0d rounds overtook the target", over_slots);
endtask
