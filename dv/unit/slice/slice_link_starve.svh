// Request-link wait behind parked misses

// Pop bound of a request link, parked or not, as proved with fill links that never stall, a
// walk time of W = 2 and no refusals. Rounds that hold core 0's fill link for up to six
// cycles check the pick order only, because the bound is not proved with stalled links.
localparam int StarveStall = 6;
localparam int StarveWalk = 2;
localparam int LinkAnyBound = 131 + 2 * StarveWalk;
localparam int LinkStarveRounds = 8;
localparam int LinkStarveHits = 4;
localparam int LinkStarveWalks = 3;
localparam int LinkStarveCycles = 5000;

// Wait of the target miss at the head of core 0's link, and the pops of core 1 meanwhile
bit link_target_armed;
vpn_t link_target_page;
longint link_target_since;
longint link_target_wait;
int link_target_passed;
int link_target_parked;
int link_stall_run;
bit link_stall_hold;
bit link_starve_on;
int link_passes[Cores][Cores];

always @(posedge clk) begin
  if (rst_n && link_target_armed) begin
    bit target_front;
    target_front = req_valid[0] && req[0].vpn == link_target_page;
    if (target_front && link_target_since < 0) link_target_since = cycle;
    if (target_front && dut.park_count != 0) link_target_parked++;
    if (target_front && req_pop[0]) begin
      link_target_wait  = cycle - link_target_since;
      link_target_armed = 1'b0;
    end else if (target_front && req_pop[1]) begin
      link_target_passed++;
    end
  end

  // Check that no link is popped twice while another waits and a miss is parked
  for (int core = 0; core < Cores; core++) begin
    if (!rst_n || !link_starve_on || !req_valid[core] || req_pop[core]) begin
      link_passes[core] = '{default: 0};
    end else begin
      for (int other = 0; other < Cores; other++) begin
        if (other != core && req_pop[other] && (dut.park_count != 0 || dut.retries_in_flight != 0)) begin
          link_passes[core][other]++;
          if (link_passes[core][other] == 2) begin
            fail($sformatf(
                 "link %0d popped twice while link %0d waited behind parked misses", other, core));
          end
        end
      end
    end
  end

  // Count the cycles in which the slice offers core 0 a fill that its link refuses
  if (!rst_n || !fill_valid[0] || fill_ready[0]) link_stall_run = 0;
  else link_stall_run++;
  if (link_starve_on && link_stall_run > StarveStall) begin
    fail($sformatf("fill link 0 refused a fill for %0d cycles", link_stall_run));
  end
end

// Hold core 0's fill link as long as the stall rule allows, so that its queue stays full
function automatic void link_starve_hold();
  hold_pop[0] = link_stall_hold && link_stall_run < StarveStall - 2;
endfunction

bit link_stall_round;

task automatic link_starve_round(int round, output longint wait_cycles, output int passed);
  vpn_t   hit_base;
  longint start;

  // Install the pages that core 0 will hit
  hit_base = leaf_of(PoolAsid2, SIZE_2M, 1).base + vpn_t'(16 * round);
  link_stall_hold = 1'b0;
  for (int index = 0; index < LinkStarveHits; index++) begin
    install(0, CtxSingleB, hit_base + vpn_t'(index));
  end

  // Fill the miss entries and the ring with walks of core 1
  start = cycle;
  while (cycle - start < 30) begin
    if (start_miss(1, CtxSingleB, stream_page, ACC_LOAD, 1'b0)) stream_page++;
    clocks(1);
  end

  // Hold core 0's fill link in even rounds, send its walks and hits, then the target
  link_stall_round = round % 2 == 0 && !$test$plusargs("ready_links");
  link_stall_hold = link_stall_round;
  link_target_page = hit_base + vpn_t'(15);
  link_target_since = -1;
  link_target_wait = -1;
  link_target_passed = 0;
  link_target_parked = 0;
  for (int index = 0; index < LinkStarveWalks; index++) begin
    if (start_miss(0, CtxSingleB, stream_page, ACC_LOAD, 1'b0)) stream_page++;
  end
  for (int index = 0; index < LinkStarveHits; index++) begin
    void'(start_miss(0, CtxSingleB, hit_base + vpn_t'(index), ACC_LOAD, 1'b0));
  end
  if (!start_miss(0, CtxSingleB, link_target_page, ACC_LOAD, 1'b0)) begin
    fail($sformatf("round %0d: core 0 has no free miss entry for the target", round));
  end
  link_target_armed = 1'b1;

  // Keep core 1 streaming while the target waits
  start = cycle;
  while (link_target_armed && cycle - start < LinkStarveCycles) begin
    if (start_miss(1, CtxSingleB, stream_page, ACC_LOAD, 1'b0)) stream_page++;
    link_starve_hold();
    clocks(1);
  end
  link_stall_hold = 1'b0;
  hold_pop[0] = 1'b0;
  drain($sformatf("link_starve round %0d", round));
  link_target_armed = 1'b0;

  wait_cycles = link_target_wait;
  passed = link_target_passed;
  $display(
      "link_starve: round %0d waited %0d cycles on its link, %0d with misses parked, %0d pops of core 1 meanwhile",
      round, wait_cycles, link_target_parked, passed);
  if (wait_cycles < 0) begin
    fail($sformatf("round %0d: target not popped within %0d cycles", round, LinkStarveCycles));
  end else if (!link_stall_round && wait_cycles >= LinkAnyBound) begin
    fail($sformatf(
         "round %0d: target waited %0d cycles on its link, bound %0d",
         round,
         wait_cycles,
         LinkAnyBound
         ));
  end
  if (link_target_parked == 0)
    fail($sformatf("round %0d: no miss parked while the target waited", round));
endtask

task automatic test_link_starve();
  longint worst_wait;
  int worst_passed;
  if (Cores != 2 || Cfg.SliceMissEntries != 2) begin
    fail("link_starve runs at two cores and two miss entries, as the proof does");
    return;
  end
  link_starve_on = 1'b1;
  pop_rate = 1000;
  walk_ready_rate = 1000;
  walk_min = StarveWalk;
  walk_max = StarveWalk;
  any_tlb = 1'b1;
  stream_page = StreamBase;
  worst_wait = 0;
  worst_passed = 0;
  $display("link_starve: pop bound %0d cycles at S = 0, W = %0d, R = 0", LinkAnyBound, StarveWalk);
  for (int round = 0; round < LinkStarveRounds; round++) begin
    longint wait_cycles;
    int passed;
    link_starve_round(round, wait_cycles, passed);
    if (wait_cycles > worst_wait) worst_wait = wait_cycles;
    if (passed > worst_passed) worst_passed = passed;
  end
  $display("link_starve: %0d rounds, worst wait %0d cycles, at most %0d pops of core 1 meanwhile",
           LinkStarveRounds, worst_wait, worst_passed);
endtask
