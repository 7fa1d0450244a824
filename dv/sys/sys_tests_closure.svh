// Closure cases at the top level

localparam int StarveWaitCycles = 8192;
localparam int StarveFillMargin = 64;
localparam int ClosureLatency = 80;

// Quiet time that the stream bounds rest on at 80-cycle memory. A test that asserts a bound
// also checks that no lookup waited longer than this after the last operation.
localparam int StreamQuietCycles = 4096;

// Lookup bound of the interface specification under single-page operations: the mark, one
// operation let go after it, and two quiet times
localparam int StarvedWalkBound = StarveWaitCycles + ShootdownTarget + 2 * StreamQuietCycles +
    StarveFillMargin;

// Check the starving rules of the interface specification on every lookup answered so far
task automatic check_starving_rules(int quiet_cycles);
  check(scoreboard.max_late_ops <= 1,
        $sformatf("%0d operations started after a lookup had waited %0d cycles, at most 1",
                  scoreboard.max_late_ops, StarveWaitCycles));
  check(scoreboard.max_quiet <= quiet_cycles,
        $sformatf("a lookup waited %0d cycles after the last operation, beyond the quiet time of %0d that the bound rests on",
                  scoreboard.max_quiet, quiet_cycles));
  phase($sformatf("starving rules: at most %0d operation started after a lookup's mark, longest wait after the last operation %0d cycles",
                  scoreboard.max_late_ops, scoreboard.max_quiet));
endtask

// Most walk contexts seen busy in one cycle
int busy_peak;
always @(posedge clk) begin
  if (rst_n && int'(events.walks_busy) > busy_peak) busy_peak = int'(events.walks_busy);
end

// Word address of an AR beat
function automatic paddr_t ar_word();
  return {harness.axi_ar.addr[PaWidth-1:3], 3'b000};
endfunction

// Wait for the first AR of a word, returning its ID and cycle (-1 if none)
task automatic wait_read_issue(paddr_t word, int bound, output axi_id_t id, output longint issue);
  longint start = cycle;
  issue = -1;
  while (cycle - start < longint'(bound)) begin
    @(posedge clk);
    if (harness.axi_ar_valid && harness.axi_ar_ready && ar_word() == word) begin
      id = harness.axi_ar.id;
      issue = cycle;
      return;
    end
  end
endtask

// Wait for the R beat of the first read of a word (-1 if none)
task automatic wait_read_beat(paddr_t word, int bound, output longint beat);
  axi_id_t id;
  longint issue;
  longint start = cycle;
  beat = -1;
  wait_read_issue(word, bound, id, issue);
  if (issue < 0) return;
  while (cycle - start < longint'(bound)) begin
    @(posedge clk);
    if (harness.axi_r_valid && harness.axi_r_ready && harness.axi_r.id == id) begin
      beat = cycle;
      return;
    end
  end
endtask

// Expected access-fault cause of an access kind
function automatic cause_e access_cause(access_e access);
  case (access)
    ACC_FETCH: return CAUSE_FETCH_ACCESS;
    ACC_LOAD: return CAUSE_LOAD_ACCESS;
    default: return CAUSE_STORE_ACCESS;
  endcase
endfunction

// Fence latency as the benchmarks count it, from valid to acknowledgment
function automatic int fence_latency(sys_fence fence);
  return int'(fence.ack_cycle - (fence.present_cycle + 1));
endfunction

// AXI error on one walk while the other walk contexts and a fence are pending
task automatic test_axi_error_walks();
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  axi_error_round(0, AxiRespSlverr, 1'b0);
  axi_error_round(1, AxiRespDecerr, 1'b0);
  axi_error_round(2, AxiRespSlverr, 1'b1);
endtask

task automatic axi_error_round(int round, logic [1:0] response, bit guest);
  string name = (response == AxiRespSlverr) ? "SLVERR" : "DECERR";
  int walks = int'(Cfg.NumWalkers);
  int victim_index = walks / 2;
  int owner = victim_index % NumCores;
  int second = (owner + 1) % NumCores;
  int third = (owner + 2) % NumCores;
  sys_space space;
  sys_page pages[$];
  sys_lookup victims[$];
  sys_lookup others[$];
  sys_fence fence;
  paddr_t leaf;
  axi_id_t leaf_id;
  longint leaf_issue;
  int errors_before = u_axi.error_count;
  int busy_at_fence;
  longint error_beat;
  vaddr_t base = vaddr_t'(64'h4000_0000) + vaddr_t'(round) * 64'h4000_0000;

  // Map one page per walk context, each in its own 2 MiB region
  if (guest) space = new_guest(AtpSv39, asid_t'(16'h0E10 + round), AtpSv39, vmid_t'(14'h0E1));
  else space = new_single(AtpSv39, asid_t'(16'h0E10 + round));
  for (int i = 0; i < walks; i++) begin
    pages.push_back(space.map(base + vaddr_t'(i) * 64'h20_0000 + vaddr_t'(i) * 64'h1000, SIZE_4K,
                             alp_pte_flags("VRWXAD"), host_page(SIZE_4K), SIZE_4K));
  end
  leaf = space.vs.pte_addr(pages[victim_index].va, 0);
  if (guest) leaf = space.vs.host_addr(leaf);
  axi_knobs.error_rules.push_back(alp_rule(leaf, leaf + 7, response));
  model.deny(leaf, leaf + 7, 1'b1, 1'b0);
  axi_knobs.read_latency_min = 120;
  axi_knobs.read_latency_max = 160;
  axi_knobs.hold_error_reads = 1;
  scoreboard.forget_history();
  busy_peak = 0;

  // Send the failing page first so that its leaf read goes out while all walks run
  phase($sformatf("round %0d: %0d %s walks from %0d cores, leaf read of %h answered with %s",
                  round, walks, space.name, NumCores, pages[victim_index].va, name));
  victims.push_back(push(owner, 0, space.piece_va(pages[victim_index]), ACC_LOAD, space.ctx));
  victims.push_back(push(second, 1, space.piece_va(pages[victim_index]), ACC_LOAD, space.ctx));
  victims.push_back(push(third, ItlbPort, space.piece_va(pages[victim_index]), ACC_FETCH,
                         space.ctx));
  victims.push_back(push(second, 0, space.piece_va(pages[victim_index]), ACC_STORE, space.ctx));
  victims.push_back(push(second, 0, space.piece_va(pages[victim_index]), ACC_AMO, space.ctx));
  for (int i = 0; i < walks; i++) begin
    if (i == victim_index) continue;
    others.push_back(push(i % NumCores, (i / NumCores) % DtlbLookupPorts, space.piece_va(pages[i]),
                          ACC_LOAD, space.ctx));
  end

  // Fence the region of every walk while the failing read is outstanding
  wait_read_issue(leaf, 4000, leaf_id, leaf_issue);
  check(leaf_issue >= 0, $sformatf("round %0d: the failing leaf was never read", round));
  busy_at_fence = int'(events.walks_busy);
  if (guest) begin
    fence = send_fence(NumCores - 1, make_fence(FENCE_HFENCE_VVMA, 1'b1, 1'b1, pages[0].va, 1'b1,
                                                space.ctx.vsatp_asid, 1'b1, space.ctx.hgatp_vmid));
  end else begin
    fence = send_fence(NumCores - 1, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, pages[0].va, 1'b1,
                                                space.ctx.satp_asid));
  end

  // Let the failing read answer while the fence is in progress
  while (!fence.accepted) @(posedge clk);
  repeat (2) @(posedge clk);
  axi_knobs.hold_error_reads = 0;
  error_beat = -1;
  while (!fence.acked && cycle - fence.accept_cycle < FenceBound) begin
    @(posedge clk);
    if (error_beat < 0 && harness.axi_r_valid && harness.axi_r_ready && harness.axi_r.resp[1] &&
        harness.axi_r.id == leaf_id) begin
      error_beat = cycle;
    end
  end
  wait_fence(fence);
  phase($sformatf("round %0d: leaf read id %0d issued in cycle %0d, %0d walks busy, error answered in cycle %0d, fence accepted in cycle %0d and acknowledged in %0d cycles",
                  round, leaf_id, leaf_issue, busy_at_fence, error_beat, fence.accept_cycle,
                  fence_latency(fence)));
  check(error_beat > fence.accept_cycle && error_beat < fence.ack_cycle,
        $sformatf("round %0d: the error response came in cycle %0d, not while the fence was pending",
                  round, error_beat));
  check(busy_at_fence == walks, $sformatf("round %0d: %0d walk contexts busy when the fence was sent, expected %0d",
                                         round, busy_at_fence, walks));
  check(fence.acked && fence_latency(fence) <= ShootdownTarget,
        $sformatf("round %0d: fence acknowledged after %0d cycles with walks pending, bound %0d",
                  round, fence_latency(fence), ShootdownTarget));
  drain();

  // Only the failing page's requests fault, each with its own cause
  foreach (victims[i]) begin
    cause_e want = access_cause(victims[i].req.access);
    check(victims[i].answered && victims[i].seen.fault && victims[i].seen.cause == want,
          $sformatf("round %0d: core %0d access %0d to the failing page answered %s, expected cause %0d",
                    round, victims[i].core, victims[i].req.access,
                    model.rsp_string(victims[i].seen), want));
  end
  foreach (others[i]) begin
    check(others[i].answered && !others[i].seen.fault,
          $sformatf("round %0d: core %0d load of %h answered %s", round, others[i].core,
                    others[i].req.vaddr, model.rsp_string(others[i].seen)));
  end
  check(u_axi.error_count > errors_before, $sformatf("round %0d: the subordinate sent no %s",
                                                     round, name));
  phase($sformatf("round %0d: %0d walk contexts busy at most, leaf read %0d times, %0d error responses",
                  round, busy_peak, reads_of(leaf), u_axi.error_count - errors_before));

  // The other pages are cached now and must read as they are from every core
  for (int core = 0; core < NumCores; core++) begin
    foreach (pages[i]) if (i != victim_index) void'(probe(core, pages[i], ACC_LOAD, 0, "filled page",
                                                         int'(i % 2)));
  end
  drain();
  model.clear_denials();
  axi_knobs.error_rules.delete();
endtask

// Push the range of a tag-policy command, leaving only the push to do
task automatic arm_command(ppn_t first, longint unsigned count);
  paddr_t base = paddr_t'(first) << PageOffsetWidth;
  reg_set(RegCmdBaseLo, base[31:0]);
  reg_set(RegCmdBaseHi, 32'(base[PaWidth-1:32]));
  reg_set(RegCmdPagesLo, count[31:0]);
  reg_set(RegCmdPagesHi, 32'(count[43:32]));
endtask

// Push an armed command and record it for the tracker
task automatic fire_command(ppn_t first, longint unsigned count, output sys_command command);
  bit slverr;
  reg_write(RegCmdPush, 32'h1, slverr);
  check(!slverr, "tag-policy push refused");
  command = new();
  command.first = first;
  command.last = first + ppn_t'(count - 1);
  command.push_cycle = cycle;
  command.order = commands_pushed++;
  command.op_index = scoreboard.op_start(inv_of_command(command.first, command.last), cycle);
  commands.push_back(command);
endtask

// Invalidation between the leaf read and the tag join
task automatic test_leaf_tag_window();
  sys_space sv39;
  int span;
  int sweep_limit;
  int iteration = 0;
  int late_total = 0;
  start_test();
  axi_knobs.set_fixed_latency(24);
  chk_knobs.latency_min = 1;
  chk_knobs.latency_max = 1;
  chk_knobs.ready_percent = 100;
  set_ctrl_reg(1'b0, 1'b1);
  enable_tags();
  sv39 = new_single(AtpSv39, asid_t'(16'h0E20));
  scoreboard.forget_history();
  if (!$value$plusargs("window_limit=%d", sweep_limit)) sweep_limit = 80;

  // Measure the window from the leaf beat to the response with nothing in the way
  window_round(sv39, iteration++, 0, 0, span, late_total);
  check(span > 0 && span <= sweep_limit, $sformatf("leaf beat to response took %0d cycles", span));
  if (span > sweep_limit) span = sweep_limit;
  phase($sformatf("the fill reaches the core %0d cycles after the leaf beat", span));

  // Sweep both kinds of invalidation over every cycle of the window
  for (int kind = 1; kind <= 2; kind++) begin
    for (int offset = 0; offset <= span + 1; offset++) begin
      int unused;
      window_round(sv39, iteration++, kind, offset, unused, late_total);
    end
  end
  phase($sformatf("%0d iterations, %0d lookups accepted after an acknowledgment, all checked", iteration,
                  late_total));
endtask

// One iteration: kind 0 measures, 1 fences a changed PTE, 2 changes the summary and pushes a command
task automatic window_round(sys_space sv39, int iteration, int kind, int offset, output int span,
                            inout int late_total);
  ppn_t old_host = DataFirst + ppn_t'((2 * iteration + 1) * PagesPer2M) + ppn_t'(5);
  ppn_t new_host = DataFirst + ppn_t'((2 * iteration + 2) * PagesPer2M) + ppn_t'(9);
  ppn_t region_first = old_host & ~ppn_t'(PagesPer2M - 1);
  vaddr_t va = vaddr_t'(64'h8000_0000) + vaddr_t'(iteration) * 64'h20_0000;
  sys_page page;
  paddr_t leaf;
  longint beat;
  sys_lookup first;
  sys_lookup late[$];
  sys_fence fence;
  sys_command command;
  longint settled = -1;
  bit done = 0;
  int after = 0;
  int second = (NumCores > 1) ? 1 : 0;
  string what = (kind == 1) ? "SFENCE.VMA" : "tag-policy command";

  // Fresh page in a fresh region, so that its summary misses in the tag cache
  tags.set_region(region_of(old_host), alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1));
  tags.set_region(region_of(new_host), alp_tag_attr(TAG_ASYNC, GRANULE_64, 1'b0));
  page = sv39.map(va, SIZE_4K, alp_pte_flags("VRWXAD"), old_host);
  leaf = sv39.vs.pte_addr(va, 0);
  if (kind == 2) arm_command(region_first, 64'(PagesPer2M));

  // Start the walk and wait for the leaf beat
  first = push(0, 0, va + vaddr_t'(12'h010), ACC_LOAD, sv39.ctx);
  wait_read_beat(leaf, 4000, beat);
  check(beat >= 0, $sformatf("iteration %0d: the walk never read the leaf", iteration));
  span = 0;
  if (kind == 0) begin
    drain();
    span = int'(first.answer_cycle - beat);
    return;
  end

  // Invalidate at the offset while both cores keep looking the page up
  fork
    begin
      wait_cycles(offset);
      stamp();
      if (kind == 1) begin
        sv39.set_leaf(page, new_host, page.flags);
        fence = send_fence(0, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, va, 1'b1,
                                         sv39.ctx.satp_asid));
        wait_fence(fence);
        settled = fence.ack_cycle;
      end else begin
        tags.set_region(region_of(old_host), alp_tag_attr(TAG_STORE_ONLY, GRANULE_32, 1'b0));
        fire_command(region_first, 64'(PagesPer2M), command);
        wait_commands();
        if (command.done) settled = command.seen_done_cycle + 1;
      end
      wait_cycles(40);
      done = 1;
    end
    begin
      longint start = cycle;
      while (!done && cycle - start < 6000) begin
        if (cycle % 2 == 0) begin
          late.push_back(push(0, 1, va + vaddr_t'(12'h020), ACC_LOAD, sv39.ctx));
          late.push_back(push(second, 0, va + vaddr_t'(12'h030), ACC_LOAD, sv39.ctx));
        end
        @(posedge clk);
      end
    end
  join
  drain();

  // Lookups accepted from the acknowledgment on see the new translation and attributes
  check(settled >= 0, $sformatf("iteration %0d: %s at offset %0d never completed", iteration, what,
                                offset));
  foreach (late[k]) begin
    if (!late[k].answered || settled < 0 || late[k].accept_cycle < settled) continue;
    after++;
    check(late[k].matched_current,
          $sformatf("iteration %0d: %s at offset %0d, core %0d lookup accepted in cycle %0d after completion in %0d got %s",
                    iteration, what, offset, late[k].core, late[k].accept_cycle, settled,
                    model.rsp_string(late[k].seen)));
  end
  check(after > 0, $sformatf("iteration %0d: no lookup accepted after the %s completed", iteration,
                             what));
  late_total += after;
  phase($sformatf("%s %0d cycles after the leaf beat: first lookup %s, %0d lookups after completion",
                  what, offset, first.matched_current ? "new" : "old", after));
endtask

// S5: single-page HFENCE.GVMA stream from two cores while a third core walks
task automatic test_s5_gvma_stream();
  sys_space guest;
  sys_page unmap_pages[$];
  sys_page walk_pages[$];
  sys_lookup walks[$];
  int fencing[$];
  int walker;
  int walk_count;
  int per_core;
  int sent[$];
  bit walks_done = 0;
  bit walks_gave_up = 0;
  int stuck_walks = 0;
  longint stream_end = -1;
  int worst = 0;
  int fences_during = 0;
  longint stream_start;
  start_test();
  axi_knobs.set_fixed_latency(ClosureLatency);
  set_ctrl_reg(1'b0, 1'b1);
  if (!$value$plusargs("walk_count=%d", walk_count)) walk_count = 12;
  if (!$value$plusargs("unmap_pages=%d", per_core)) per_core = 1500;
  if (NumCores >= 3) begin
    fencing = '{0, 1};
    walker = 2;
  end else begin
    fencing = '{0};
    walker = NumCores - 1;
  end
  guest = new_guest(AtpSv48, asid_t'(16'h0E30), AtpSv48, vmid_t'(14'h0E3));
  for (int i = 0; i < per_core * fencing.size(); i++) begin
    unmap_pages.push_back(guest.map(vaddr_t'(64'h1000_0000) + vaddr_t'(i) * 64'h1000, SIZE_4K,
                                    alp_pte_flags("VRWXAD"), host_page(SIZE_4K), SIZE_4K));
  end
  for (int i = 0; i < walk_count; i++) begin
    walk_pages.push_back(guest.map(vaddr_t'(64'h80_0000_0000) + vaddr_t'(i) * 64'h4000_0000 +
                                   vaddr_t'(i) * 64'h20_1000, SIZE_4K, alp_pte_flags("VRWXAD"),
                                   host_page(SIZE_4K), SIZE_4K));
  end
  scoreboard.forget_history();

  // Warm some of the pages that will be unmapped
  phase("warm the first pages to unmap");
  foreach (fencing[f]) begin
    for (int i = 0; i < 8; i++) void'(probe(fencing[f], unmap_pages[f * per_core + i], ACC_LOAD, 0,
                                            "before the unmap", i % 2));
  end
  drain();

  // Unmap one page per fence, back to back, until the walker core is done
  phase($sformatf("cores %0d unmap with one HFENCE.GVMA per page, core %0d walks %0d pages, bound %0d cycles",
                  fencing.size(), walker, walk_count, StarvedWalkBound));
  foreach (fencing[f]) sent.push_back(0);
  stream_start = cycle;
  fork
    begin
      longint limit = longint'((walk_count / 4 + 1) * StarvedWalkBound);
      foreach (walk_pages[i]) begin
        while (scoreboard.pending(walker) >= 4 && cycle - stream_start < limit) @(posedge clk);
        walks.push_back(probe(walker, walk_pages[i], ACC_LOAD, 0, "walk under the stream",
                              int'(i % 2)));
        @(posedge clk);
      end
      while ((queued() > 0 || scoreboard.pending(walker) > 0) && cycle - stream_start < limit) begin
        @(posedge clk);
      end
      stuck_walks = scoreboard.pending(walker);
      walks_gave_up = queued() > 0 || stuck_walks > 0;
      walks_done = 1;
    end
    begin
      int start_acks = fences_acked;
      while (!walks_done && sent[0] < per_core) begin
        foreach (fencing[f]) begin
          int core = fencing[f];
          if (fence_queue[core].size() == 0 && sent[f] < per_core) begin
            sys_page page = unmap_pages[f * per_core + sent[f]];
            pte_t g_flags = page.g_flags;
            stamp();
            g_flags.v = 1'b0;
            guest.set_g_leaf(page, page.host, g_flags);
            void'(send_fence(core, make_fence(FENCE_HFENCE_GVMA, 1'b1, 1'b1, page.gpa, 1'b0, '0,
                                              1'b1, guest.ctx.hgatp_vmid)));
            sent[f]++;
          end
        end
        @(posedge clk);
      end
      stream_end = cycle;
      fences_during = fences_acked - start_acks;
    end
  join_any
  wait fork;
  drain_fences(2 * StarvedWalkBound);
  drain();

  // Every walk finished while the stream was still running, each within the bound
  foreach (walks[i]) begin
    int latency = int'(walks[i].answer_cycle - walks[i].accept_cycle);
    paddr_t leaf = guest.vs.host_addr(guest.vs.pte_addr(walk_pages[i].va, 0));
    if (walks[i].answered && latency > worst) worst = latency;
    phase($sformatf("walk %0d: answered after %0d cycles, VS leaf read %0d times", i, latency,
                    reads_of(leaf)));
    check(walks[i].answered && latency <= StarvedWalkBound,
          $sformatf("walk %0d of core %0d (va %h) answered %0d after %0d cycles, bound %0d", i,
                    walker, walks[i].req.vaddr, walks[i].answered, latency, StarvedWalkBound));
    check(walks[i].answered && !walks[i].seen.fault,
          $sformatf("walk %0d of core %0d answered %s", i, walker, model.rsp_string(walks[i].seen)));
  end
  check_starving_rules(StreamQuietCycles);
  check(!walks_gave_up, $sformatf("%0d walks of core %0d still unanswered after %0d cycles of the stream",
                                  stuck_walks, walker, stream_end - stream_start));
  check(stream_end >= 0 && sent[0] < per_core,
        $sformatf("the stream of %0d fences ended before the walks finished", sent[0]));
  phase($sformatf("%0d walks answered within %0d cycles, %0d and %0d fences sent, %0d acknowledged during the walks",
                  walks.size(), worst, sent[0], (sent.size() > 1) ? sent[1] : 0, fences_during));

  // Unmapped pages fault from every core, the walked pages still translate
  phase("strict lookups of unmapped and walked pages");
  for (int core = 0; core < NumCores; core++) begin
    foreach (fencing[f]) begin
      for (int i = 0; i < 4; i++) void'(probe(core, unmap_pages[f * per_core + i], ACC_LOAD, 0,
                                              "unmapped page", i % 2));
    end
    for (int i = 0; i < 4 && i < walk_pages.size(); i++) begin
      void'(probe(core, walk_pages[i], ACC_LOAD, 0, "walked page", i % 2));
    end
  end
  drain();
endtask

// Two pieces of a 512 GiB leaf, a fence at its base, then both pieces again
// Odd rounds follow a local fence from core 0, which leaves core 1's L1
// alone, so their first loads are judged by the tracker. The leaf moves
// through three targets, so a piece left from any earlier round is caught.
task automatic terapage_round(int round, sys_page page, int pieces[$], fence_req_t local_req,
                              ppn_t next_ppn, bit g_leaf);
  sys_space space = spaces[page.space];
  sys_fence fence;
  bit current = (round % 2 == 0);
  phase($sformatf("round %0d: %s pieces %0d and %0d of the 512 GiB leaf at %h", round, space.name,
                  pieces[0], pieces[1], g_leaf ? page.gpa : page.va));
  load_pieces(0, page, '{pieces[0]}, current, "first piece");
  load_pieces((NumCores > 1) ? 1 : 0, page, '{pieces[1]}, current, "second piece");
  drain();
  load_pieces(0, page, pieces, current, "both pieces");
  drain();
  stamp();
  if (g_leaf) space.set_g_leaf(page, next_ppn, page.g_flags);
  else space.set_leaf(page, next_ppn, page.flags);
  fence_base(round, local_req, fence);
  probe_pieces(fence, page, '{pieces[1], pieces[0]}, "piece after the fence at the base");
  drain();
endtask

// 512 GiB VS-stage leaves, single-stage Sv48 and two-stage Sv48 over Sv48x4
task automatic test_terapage_vs();
  sys_space sv48;
  sys_space two;
  sys_page single_page;
  sys_page guest_page;
  ppn_t hosts[$] = '{ppn_t'(44'h800_0000), ppn_t'(44'h1000_0000), ppn_t'(44'h1800_0000)};
  ppn_t gppns[$];
  int pieces[$] = '{3 * PagesPer1G + 5, 300 * PagesPer1G + 7};
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  sv48 = new_single(AtpSv48, asid_t'(16'h0E40));
  two = new_guest(AtpSv48, asid_t'(16'h0E41), AtpSv48, vmid_t'(14'h0E4));
  single_page = sv48.map(vaddr_t'(64'h0000_0080_0000_0000), SIZE_512G, alp_pte_flags("VRWXAD"),
                         hosts[0]);
  guest_page = two.map(vaddr_t'(64'h0000_0080_0000_0000), SIZE_512G, alp_pte_flags("VRWXAD"),
                       hosts[0], SIZE_1G);

  // Further guest ranges, each one 512 GiB G leaf, to remap the VS leaf to
  gppns.push_back(guest_page.ppn);
  for (int i = 1; i < hosts.size(); i++) begin
    gppns.push_back(two.take_gppn(alp_size_pages(SIZE_512G)));
    two.g.map(vaddr_t'(gppns[i]) << PageOffsetWidth, hosts[i], SIZE_512G,
              alp_pte_flags("VRWXUAD"));
  end
  scoreboard.forget_history();
  for (int round = 0; round < 4; round++) begin
    terapage_round(round, single_page, pieces,
                   make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, single_page.va, 1'b1,
                              sv48.ctx.satp_asid), hosts[(round + 1) % 3], 1'b0);
  end
  for (int round = 0; round < 4; round++) begin
    terapage_round(round, guest_page, pieces,
                   make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b1, guest_page.va, 1'b1,
                              two.ctx.vsatp_asid, 1'b1, two.ctx.hgatp_vmid),
                   gppns[(round + 1) % 3], 1'b0);
  end
endtask

// 512 GiB G-stage leaves, G-stage only and under 1 GiB VS-stage pages
task automatic test_terapage_g();
  sys_space gonly;
  sys_space two;
  sys_page gonly_page;
  sys_page low;
  sys_page high;
  ppn_t hosts[$] = '{ppn_t'(44'h800_0000), ppn_t'(44'h1000_0000), ppn_t'(44'h1800_0000)};
  vaddr_t high_va = vaddr_t'(64'h0000_0001_4000_0000);
  int pieces[$] = '{3 * PagesPer1G + 5, 300 * PagesPer1G + 7};
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  gonly = new_guest(AtpBare, '0, AtpSv48, vmid_t'(14'h0E5));
  two = new_guest(AtpSv48, asid_t'(16'h0E51), AtpSv48, vmid_t'(14'h0E6));
  gonly_page = gonly.map(vaddr_t'(64'h0000_0100_0000_0000), SIZE_512G, alp_pte_flags("VRWXUAD"),
                         hosts[0]);

  // Two 1 GiB VS pages over one G leaf, 300 GiB apart inside it
  low = two.map(vaddr_t'(64'h0000_0000_4000_0000), SIZE_1G, alp_pte_flags("VRWXAD"), hosts[0],
                SIZE_512G);
  two.vs.map(high_va, low.ppn + ppn_t'(300 * PagesPer1G), SIZE_1G, alp_pte_flags("VRWXAD"));
  high = new();
  high.space = two.index;
  high.va = high_va;
  high.size = SIZE_1G;
  high.flags = alp_pte_flags("VRWXAD");
  high.ppn = low.ppn + ppn_t'(300 * PagesPer1G);
  high.has_g = 1;
  high.gpa = low.gpa + (vaddr_t'(300 * PagesPer1G) << PageOffsetWidth);
  high.g_size = SIZE_512G;
  high.g_flags = low.g_flags;
  high.host = low.host + ppn_t'(300 * PagesPer1G);
  scoreboard.forget_history();

  for (int round = 0; round < 4; round++) begin
    terapage_round(round, gonly_page, pieces,
                   make_fence(FENCE_HFENCE_GVMA, 1'b0, 1'b1, gonly_page.gpa, 1'b0, '0, 1'b1,
                              gonly.ctx.hgatp_vmid), hosts[(round + 1) % 3], 1'b1);
  end
  for (int round = 0; round < 4; round++) begin
    sys_fence fence;
    ppn_t next = hosts[(round + 1) % 3];
    bit current = (round % 2 == 0);
    phase($sformatf("round %0d: VS 1 GiB pages at %h and %h over one 512 GiB G leaf at gpa %h",
                    round, low.va, high.va, low.gpa));
    load_pieces(0, low, '{5}, current, "low page");
    load_pieces((NumCores > 1) ? 1 : 0, high, '{7}, current, "high page");
    drain();
    load_pieces(0, high, '{9}, current, "high page");
    drain();
    stamp();
    two.set_g_leaf(low, next, low.g_flags);
    high.host = next + ppn_t'(300 * PagesPer1G);
    fence_base(round, make_fence(FENCE_HFENCE_GVMA, 1'b0, 1'b1, low.gpa, 1'b0, '0, 1'b1,
                                 two.ctx.hgatp_vmid), fence);
    probe_pieces(fence, high, '{7, 9}, "VS page 300 GiB into the G leaf after the fence");
    probe_pieces(fence, low, '{5}, "VS page at the G leaf base after the fence");

    // A core whose L1 never held the page reads it from the slice after a local fence
    if (round == 0 && NumCores > 2) load_pieces(2, high, '{7, 9}, 1'b1, "slice copy after the fence");
    drain();
  end
endtask

// A global page changed, fenced with an ASID first and then without
task automatic test_global_asid_fence();
  sys_space sv39;
  string names[$] = '{"valid page made invalid", "execute-only page made readable",
                      "read-only page made writable"};
  pte_t old_flags[$] = '{alp_pte_flags("VRWXGAD"), alp_pte_flags("VXGAD"), alp_pte_flags("VRXGAD")};
  pte_t new_flags[$] = '{alp_pte_flags("RWXGAD"), alp_pte_flags("VRWXGAD"), alp_pte_flags("VRWXGAD")};
  access_e kinds[$] = '{ACC_LOAD, ACC_LOAD, ACC_STORE};
  int old_before = 0;
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  sv39 = new_single(AtpSv39, asid_t'(16'h0E50));
  foreach (names[c]) begin
    for (int form = 0; form < 2; form++) begin
      sys_page page = sv39.map(vaddr_t'(64'h10_2000_0000) + vaddr_t'(4 * c + 2 * form) * 64'h20_0000,
                               SIZE_4K, old_flags[c], host_page(SIZE_4K));
      sys_fence fence;
      int old_after_asid;
      scoreboard.forget_history();
      phase($sformatf("%s, ASID fence %s an address", names[c], (form == 0) ? "with" : "without"));

      // Cache the global entry in every L1 and the slice
      for (int pass = 0; pass < 2; pass++) begin
        for (int core = 0; core < NumCores; core++) begin
          void'(probe(core, page, kinds[c], 0, "before the change", pass));
          if (page.flags.x) void'(probe(core, page, ACC_FETCH, 0, "before the change"));
        end
        drain();
      end

      // An SFENCE.VMA that names the ASID leaves a global page, so either answer stands
      stamp();
      sv39.set_leaf(page, page.ppn, new_flags[c]);
      fence_and_wait(NumCores - 1, make_fence(FENCE_SFENCE_VMA, 1'b1, form == 0, page.va, 1'b1,
                                              sv39.ctx.satp_asid), fence);
      old_before = scoreboard.old_answers;
      for (int pass = 0; pass < 2; pass++) begin
        for (int core = 0; core < NumCores; core++) begin
          void'(push(core, pass, sv39.piece_va(page, 0), kinds[c], sv39.ctx));
        end
        drain();
      end
      old_after_asid = scoreboard.old_answers - old_before;

      // Without an ASID the fence settles it, and only the new page is seen
      fence_and_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b1, form == 0, page.va), fence);
      for (int pass = 0; pass < 2; pass++) begin
        for (int core = 0; core < NumCores; core++) begin
          void'(probe(core, page, kinds[c], 0, "after the fence without an ASID", pass));
          void'(probe(core, page, ACC_FETCH, 0, "after the fence without an ASID"));
        end
        drain();
      end
      phase($sformatf("%s: %0d of %0d lookups after the ASID fence kept the old translation",
                      names[c], old_after_asid, 2 * NumCores));
    end
  end
  check(scoreboard.strict_answers > 0, "no strict lookup was answered");
endtask
