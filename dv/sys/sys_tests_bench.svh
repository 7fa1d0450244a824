// Benchmarks

localparam int MemoryLatency = 80;
localparam real UpperReadBound = 0.05;

// 2 MiB virtual region that lives in one slice, distinct for every call
function automatic vaddr_t region_in_slice(int slice, ref int next_region);
  forever begin
    vaddr_t va = vaddr_t'(next_region++) << 21;
    if (int'(alp_slice_of(va[XlenWidth-1:PageOffsetWidth], NumSlices)) == slice) return va;
  end
endfunction

// L2-hit workload: every core sweeps more pages than its DTLB holds, spread over
// the slices and the sets. The first half of the cores translate single-stage,
// the rest two-stage.
task automatic build_l2hit_workload(output sys_space single, output sys_space guest,
                                    input bit with_tags);
  int next_region = 64;
  int pages_per_slice = 128 / NumSlices;
  single = new_single(AtpSv39, asid_t'(16'hBE0C));
  guest = new_guest(AtpSv39, asid_t'(16'hBE0D), AtpSv39, vmid_t'(14'h0B0));
  for (int core = 0; core < NumCores; core++) begin
    sys_space space = (core < (NumCores + 1) / 2) ? single : guest;
    cyclic_vas[core].delete();
    cyclic_ctx[core] = space.ctx;
    for (int slice = 0; slice < NumSlices; slice++) begin
      vaddr_t region = region_in_slice(slice, next_region);
      for (int page = 0; page < pages_per_slice; page++) begin
        int slot = (core * 16 + page) % 128;
        vaddr_t va = region + (vaddr_t'(slot) << PageOffsetWidth);
        sys_page mapped = space.map(va, SIZE_4K, alp_pte_flags("VRWXAD"), host_page(SIZE_4K),
                                    SIZE_4K);
        if (with_tags) tags.set_region(region_of(mapped.host), random_attr());
        cyclic_vas[core].push_back(va);
      end
    end
    cyclic_vas[core].shuffle();
    cyclic_pos[core] = 0;
    cyclic_sweep[core] = 0;
  end
endtask

// Bring every workload page into the L2 with fast memory, then set 80-cycle memory
task automatic warm_workload();
  axi_knobs.set_fixed_latency(2);
  chk_knobs.latency_min = 1;
  chk_knobs.latency_max = 1;
  chk_knobs.ready_percent = 100;
  for (int core = 0; core < NumCores; core++) begin
    for (int i = 0; i < cyclic_vas[core].size(); i++) begin
      void'(push(core, int'(i % DtlbLookupPorts), cyclic_vas[core][i], ACC_LOAD, cyclic_ctx[core]));
    end
  end
  drain();
  axi_knobs.set_fixed_latency(MemoryLatency);
endtask

// Lookups and responses per cycle over a window of the running workload
task automatic measure_rate(int cycles, output real lookups_per_cycle,
                            output real answers_per_cycle);
  longint lookups_before = l2_lookups;
  int answers_before = scoreboard.answered;
  wait_cycles(cycles);
  lookups_per_cycle = real'(l2_lookups - lookups_before) / real'(cycles);
  answers_per_cycle = real'(scoreboard.answered - answers_before) / real'(cycles);
endtask

// Wait until no walk has been busy for a while, so every workload page is back in the L2
// Memory answers fast meanwhile to shorten the run, and 80-cycle memory is back
// before the workload settles again.
task automatic wait_walks_idle(int quiet = 100, int bound = 30000);
  longint start = cycle;
  int idle = 0;
  axi_knobs.set_fixed_latency(2);
  while (idle < quiet && cycle - start < longint'(bound)) begin
    @(posedge clk);
    idle = (events.walks_busy == 0) ? idle + 1 : 0;
  end
  axi_knobs.set_fixed_latency(MemoryLatency);
  check(idle >= quiet, $sformatf("walks still busy after %0d cycles of the L2-hit workload", bound));
  wait_cycles(200);
endtask

// R9: single-page global fences of each kind under the L2-hit workload
task automatic test_bench_shootdown();
  sys_space single;
  sys_space guest;
  real lookups_per_cycle;
  real answers_per_cycle;
  string kinds[3] = '{"SFENCE.VMA", "HFENCE.VVMA", "HFENCE.GVMA"};
  int worst[3] = '{0, 0, 0};
  int busy_worst = 0;
  int reps;
  if (!$value$plusargs("reps=%d", reps)) reps = 4;
  start_test();
  build_l2hit_workload(single, guest, 1'b0);
  scoreboard.forget_history();
  phase("warm the L2 with every workload page");
  warm_workload();
  cyclic_on = 1;
  wait_cycles(300);
  measure_rate(400, lookups_per_cycle, answers_per_cycle);
  phase($sformatf("L2-hit workload: %0.2f slice lookups and %0.2f responses per cycle",
                  lookups_per_cycle, answers_per_cycle));
  for (int rep = 0; rep < reps; rep++) begin
    for (int kind = 0; kind < 3; kind++) begin
      sys_page page = (kind == 0) ? single.pages[rep * 7 % single.pages.size()] :
          guest.pages[rep * 5 % guest.pages.size()];
      fence_req_t req;
      sys_fence fence;
      int latency;
      int core = $urandom_range(NumCores - 1, 0);
      wait_walks_idle();
      case (kind)
        0: req = make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, page.va, 1'b1, single.ctx.satp_asid);
        1: req = make_fence(FENCE_HFENCE_VVMA, 1'b1, 1'b1, page.va, 1'b1, guest.ctx.vsatp_asid,
                            1'b1, guest.ctx.hgatp_vmid);
        default: req = make_fence(FENCE_HFENCE_GVMA, 1'b1, 1'b1, page.gpa, 1'b0, '0, 1'b1,
                                  guest.ctx.hgatp_vmid);
      endcase
      fence_and_wait(core, req, fence);
      latency = int'(fence.ack_cycle - (fence.present_cycle + 1));
      if (latency > worst[kind]) worst[kind] = latency;
      phase($sformatf("%s from core %0d: valid to acknowledgment %0d cycles", fence_string(req),
                      core, latency));
    end
  end

  // Without waiting for the guest pages to return to the L2, walks are in flight
  phase("HFENCE.GVMA every 120 cycles while the guest cores walk again");
  for (int rep = 0; rep < reps; rep++) begin
    sys_page page = guest.pages[(rep * 11 + 3) % guest.pages.size()];
    sys_fence fence;
    int latency;
    fence_and_wait(rep % NumCores, make_fence(FENCE_HFENCE_GVMA, 1'b1, 1'b1, page.gpa, 1'b0, '0,
                                              1'b1, guest.ctx.hgatp_vmid), fence);
    latency = int'(fence.ack_cycle - (fence.present_cycle + 1));
    if (latency > busy_worst) busy_worst = latency;
    phase($sformatf("HFENCE.GVMA with %0d walks busy: valid to acknowledgment %0d cycles",
                    events.walks_busy, latency));
    wait_cycles(120);
  end
  measure_rate(400, lookups_per_cycle, answers_per_cycle);
  phase($sformatf("L2-hit workload afterwards: %0.2f slice lookups and %0.2f responses per cycle",
                  lookups_per_cycle, answers_per_cycle));
  cyclic_on = 0;
  drain();
  for (int kind = 0; kind < 3; kind++) begin
    check_target("shootdown_cycles", $sformatf("single-page global %s acknowledged within %0d cycles",
                                               kinds[kind], worst[kind]),
                 worst[kind], ShootdownTarget, AT_MOST);
  end
  $display("%s: HFENCE.GVMA while the guest walks again acknowledged within %0d cycles (reported, not a target)",
           test_name, busy_worst);
endtask

// R11: a 1 GiB tag-policy invalidation under the L2-hit workload
task automatic test_bench_tag_policy();
  sys_space single;
  sys_space guest;
  real peak_lookups;
  real peak_answers;
  int worst_cycles = 0;
  real worst_ratio = 1.0;
  real worst_answer_ratio = 1.0;
  int reps;
  if (!$value$plusargs("reps=%d", reps)) reps = 3;
  start_test();
  build_l2hit_workload(single, guest, 1'b1);
  program_tag_table(SummaryBase, 64'(TagRegions), 1'b1);
  scoreboard.forget_history();
  phase("warm the L2 with every workload page, tagging on");
  warm_workload();
  cyclic_on = 1;
  wait_cycles(300);
  measure_rate(500, peak_lookups, peak_answers);
  phase($sformatf("L2-hit workload: %0.2f slice lookups and %0.2f responses per cycle",
                  peak_lookups, peak_answers));
  for (int rep = 0; rep < reps; rep++) begin
    bit slverr;
    sys_command command;
    longint lookups_before;
    int answers_before;
    longint dones_before = shootdown_dones;
    longint start;
    int duration;
    real lookups_during;
    real answers_during;
    ppn_t first = ppn_t'(44'h40000) + ppn_t'(rep * PagesPer1G) % ppn_t'(2 * PagesPer1G);

    // Range of page tables only, so the workload's own entries stay resident
    push_command(first, 64'(PagesPer1G), slverr, command);
    check(!slverr, "1 GiB command refused");
    lookups_before = l2_lookups;
    answers_before = scoreboard.answered;
    start = cycle;
    while (shootdown_dones == dones_before && cycle - start < 5000) @(posedge clk);
    check(shootdown_dones != dones_before, "1 GiB command not done 5000 cycles after its push");
    duration = int'(last_shootdown_done - command.push_cycle);
    lookups_during = real'(l2_lookups - lookups_before) / real'(cycle - start);
    answers_during = real'(scoreboard.answered - answers_before) / real'(cycle - start);
    if (duration > worst_cycles) worst_cycles = duration;
    if (lookups_during / peak_lookups < worst_ratio) worst_ratio = lookups_during / peak_lookups;
    if (answers_during / peak_answers < worst_answer_ratio) begin
      worst_answer_ratio = answers_during / peak_answers;
    end
    phase($sformatf("1 GiB command at page %h: done %0d cycles after the push, %0.2f lookups and %0.2f responses per cycle meanwhile",
                    first, duration, lookups_during, answers_during));
    wait_commands();
    wait_cycles(200);
  end
  cyclic_on = 0;
  drain();
  check_target("tag_sweep_cycles",
               $sformatf("1 GiB tag-policy invalidation finished within %0d cycles", worst_cycles),
               worst_cycles, TagSweepTarget, AT_MOST);
  check_target("tag_lookup_share",
               $sformatf("slice lookups kept %0.2f of their workload rate", worst_ratio),
               worst_ratio, TagLookupShareTarget, AT_LEAST);
  $display("%s: responses kept %0.2f of their workload rate (%0.2f lookups per slice per cycle before)",
           test_name, worst_answer_ratio, peak_lookups / real'(NumSlices));
endtask

// Map one random guest page of the walk benchmark
// The page's 2 MiB guest region is backed by a 2 MiB G-stage page when
// huge_g is set, otherwise the page alone by a 4 KiB one.
function automatic void map_walk_page(alp_pt_builder vs, alp_pt_builder g, vaddr_t va,
                                      vaddr_t gpa, paddr_t host, bit huge_g,
                                      ref bit g_regions[longint]);
  vs.map(va, ppn_t'(gpa >> PageOffsetWidth), SIZE_4K, alp_pte_flags("VRWXAD"));
  if (huge_g) begin
    longint region = longint'(gpa >> 21);
    if (!g_regions.exists(region)) begin
      g.map(gpa & ~vaddr_t'(21'h1FFFFF), ppn_t'((host & ~paddr_t'(21'h1FFFFF)) >> PageOffsetWidth),
            SIZE_2M, alp_pte_flags("VRWXUAD"));
      g_regions[region] = 1;
    end
  end else begin
    g.map(gpa, ppn_t'(host >> PageOffsetWidth), SIZE_4K, alp_pte_flags("VRWXUAD"));
  end
  tags.set_region(region_of(ppn_t'(host >> PageOffsetWidth)),
                  alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1));
endfunction

// Reads seen on AR of any word of one 4 KiB page (Sv48x4 roots are 16 KiB)
function automatic int page_reads(paddr_t addr);
  int count = 0;
  paddr_t first = addr & ~paddr_t'(12'hFFF);
  for (int word = 0; word < 512; word++) count += reads_of(first + paddr_t'(word * 8));
  return count;
endfunction

// Run lookups spread over every core and port, return cycles per response
task automatic run_walks(vaddr_t vas[$], xlate_ctx_t ctx, output real cycles_per_fill,
                         output real reads_per_walk);
  longint first_answer = -1;
  longint last_answer = -1;
  int answers_before = scoreboard.answered;
  int reads_before = u_axi.read_count;
  longint class_before[4] = read_classes;
  longint busy_before = walk_busy_cycles;
  longint start = cycle;
  int total = vas.size();
  foreach (vas[i]) begin
    int core = int'(i % NumCores);
    void'(push(core, int'((i / NumCores) % DtlbLookupPorts), vas[i] + vaddr_t'($urandom_range(511, 0) * 8),
               ACC_LOAD, ctx));
  end
  while (scoreboard.answered - answers_before < total) begin
    @(posedge clk);
    if (first_answer < 0 && scoreboard.answered > answers_before) first_answer = cycle;
    if (cycle % 4096 == 0) begin
      phase($sformatf("%0d of %0d walks answered", scoreboard.answered - answers_before, total));
    end
  end
  last_answer = cycle;
  drain();
  cycles_per_fill = real'(last_answer - first_answer) / real'(total - 1);
  reads_per_walk = real'(u_axi.read_count - reads_before) / real'(total);
  phase($sformatf("per walk: %0.2f reads of G-stage or spread tables, %0.2f of the 64 MiB table range, %0.2f tag summaries, %0.2f other; %0.1f walk contexts busy on average",
                  real'(read_classes[0] - class_before[0]) / real'(total),
                  real'(read_classes[1] - class_before[1]) / real'(total),
                  real'(read_classes[2] - class_before[2]) / real'(total),
                  real'(read_classes[3] - class_before[3]) / real'(total),
                  real'(walk_busy_cycles - busy_before) / real'(last_answer - start + 1)));
endtask

// Warm the walk caches, then measure walks and the upper-level table reads
// The upper pages must stay in the walk caches once they are warm.
task automatic measure_walks(string label, vaddr_t warm[$], vaddr_t measured[$], xlate_ctx_t ctx,
                             paddr_t upper_pages[$], string upper_names[$], bit assert_upper,
                             output real cycles_per_fill, output real reads_per_walk);
  int upper_before[$];
  phase($sformatf("%s: warm the walk caches with %0d walks", label, warm.size()));
  run_walks(warm, ctx, cycles_per_fill, reads_per_walk);
  phase($sformatf("%s: %0d measured walks", label, measured.size()));
  foreach (upper_pages[i]) upper_before.push_back(page_reads(upper_pages[i]));
  run_walks(measured, ctx, cycles_per_fill, reads_per_walk);
  foreach (upper_pages[i]) begin
    real per_walk = real'(page_reads(upper_pages[i]) - upper_before[i]) / real'(measured.size());
    phase($sformatf("%s: %s table page %h read %0.2f times per walk", label, upper_names[i],
                    upper_pages[i] & ~paddr_t'(12'hFFF), per_walk));
    if (assert_upper) begin
      check(per_walk < UpperReadBound, $sformatf("%s: %s table page read %0.2f times per walk",
                                                 label, upper_names[i], per_walk));
    end
  end
endtask

// R10: walks over a 16 GiB guest footprint under Sv48x4
// The guest runs on every core with ASIDs and VMIDs shared between cores, so the walk caches
// hold one copy of its upper levels. The same guest with private IDs is reported beside it.
task automatic test_bench_walks();
  localparam vaddr_t Footprint = 64'h4_0000_0000;
  localparam vaddr_t GuestData = 64'h10_0000_0000;
  localparam paddr_t HostData = 56'h4_0000_0000;
  localparam vaddr_t TableGpa = vaddr_t'(GuestTableRange);
  localparam int unsigned TableRangePages = 16384;
  localparam int unsigned Runs = 2;
  alp_page_pool vs_pool;
  alp_pt_builder vs;
  alp_pt_builder g;
  xlate_ctx_t ctx;
  bit g_regions[longint];
  bit used[longint];
  vaddr_t warm[Runs][$];
  vaddr_t measured[Runs][$];
  paddr_t upper_pages[$];
  string upper_names[$] = '{"VS root", "VS level 2", "G root", "G level 2 for the data",
                            "G level 1 for the tables"};
  real cycles_per_fill;
  real reads_per_walk;
  real private_cycles;
  real private_reads;
  real strict_cycles;
  real strict_reads;
  int warm_count;
  int measure_count;
  int private_count;
  int strict_count;
  if (!$value$plusargs("walks=%d", measure_count)) measure_count = 1024;
  if (!$value$plusargs("private_walks=%d", private_count)) private_count = 512;
  if (!$value$plusargs("strict_walks=%d", strict_count)) strict_count = 256;
  warm_count = 256;
  start_test();
  axi_knobs.set_fixed_latency(MemoryLatency);
  chk_knobs.latency_min = 1;
  chk_knobs.latency_max = 1;
  chk_knobs.ready_percent = 100;

  // Guest tables in one 64 MiB range, mapped one to one by 2 MiB G-stage pages
  g = new(mem, pool, AtpSv48, 1);
  vs_pool = new(ppn_t'(TableGpa >> PageOffsetWidth), 64'(TableRangePages));
  vs = new(mem, vs_pool, AtpSv48, 0);
  for (int r = 0; r < TableRangePages / PagesPer2M; r++) begin
    vaddr_t base = TableGpa + vaddr_t'(r) * 64'h20_0000;
    g.map(base, ppn_t'(base >> PageOffsetWidth), SIZE_2M, alp_pte_flags("VRWXUAD"));
  end
  ctx = ctx_guest(AtpSv48, vs.root(), asid_t'(16'h00C1), AtpSv48, g.root(), vmid_t'(14'h0C1));

  // Random 4 KiB guest pages over the footprint, a fresh set for each run
  for (int run = 0; run < Runs; run++) begin
    int count = (run == 0) ? measure_count : private_count;
    for (int i = 0; i < warm_count + count; i++) begin
      vaddr_t va;
      do va = vaddr_t'({$urandom, $urandom}) % Footprint & ~vaddr_t'(12'hFFF);
      while (used.exists(longint'(va >> PageOffsetWidth)));
      used[longint'(va >> PageOffsetWidth)] = 1;
      map_walk_page(vs, g, va, GuestData + va, HostData + paddr_t'(va), 1'b1, g_regions);
      if (i < warm_count) warm[run].push_back(va);
      else measured[run].push_back(va);
    end
  end
  upper_pages.push_back(paddr_t'(vs.root()) << PageOffsetWidth);
  upper_pages.push_back(vs.pte_addr(measured[0][0], 2));
  upper_pages.push_back(paddr_t'(g.root()) << PageOffsetWidth);
  upper_pages.push_back(g.pte_addr(GuestData + measured[0][0], 2));
  upper_pages.push_back(g.pte_addr(TableGpa, 1));

  // Benchmark: IDs shared between cores
  set_ctrl_reg(1'b0, 1'b1);
  program_tag_table(SummaryBase, 64'(TagRegions), 1'b1);
  scoreboard.forget_history();
  measure_walks("shared IDs", warm[0], measured[0], ctx, upper_pages, upper_names, 1'b1,
                cycles_per_fill, reads_per_walk);
  check_target("walk_cycles", $sformatf("one fill every %0.1f cycles (%0.2f memory reads per walk)",
                                        cycles_per_fill, reads_per_walk),
               cycles_per_fill, WalkFillTarget, AT_MOST);

  // Same guest with private IDs, where each core keeps its own walk-cache entries
  set_ctrl_reg(1'b1, 1'b0);
  scoreboard.forget_history();
  measure_walks("private IDs", warm[1], measured[1], ctx, upper_pages, upper_names, 1'b0,
                private_cycles, private_reads);
  check_target("walk_cycles", $sformatf("private IDs, one fill every %0.1f cycles (%0.2f memory reads per walk)",
                                        private_cycles, private_reads),
               private_cycles, WalkFillTarget, AT_MOST, 1'b1);

  // Strictest reading: 4 KiB pages in both stages, tables spread over the footprint
  begin
    alp_page_pool spread_pool;
    alp_pt_builder spread_vs;
    alp_pt_builder spread_g;
    xlate_ctx_t spread_ctx;
    bit gpa_used[longint];
    bit va_used[longint];
    vaddr_t strict_warm[$];
    vaddr_t strict_measured[$];
    localparam vaddr_t SpreadGuest = 64'h20_0000_0000;
    localparam paddr_t SpreadHost = 56'h6_0000_0000;
    spread_g = new(mem, pool, AtpSv48, 1);
    spread_pool = new(ppn_t'(SpreadGuest >> PageOffsetWidth), 64'h400_0000);
    spread_vs = new(mem, spread_pool, AtpSv48, 0);
    spread_vs.attach_gstage(spread_g, alp_pte_flags("VRWUAD"));
    spread_ctx = ctx_guest(AtpSv48, spread_vs.root(), asid_t'(16'h00C2), AtpSv48, spread_g.root(),
                           vmid_t'(14'h0C2));
    for (int i = 0; i < 128 + strict_count; i++) begin
      vaddr_t va;
      vaddr_t gpa;
      longint table_page;
      do va = vaddr_t'({$urandom, $urandom}) % Footprint & ~vaddr_t'(12'hFFF);
      while (va_used.exists(longint'(va >> PageOffsetWidth)));
      va_used[longint'(va >> PageOffsetWidth)] = 1;
      do gpa = SpreadGuest + (vaddr_t'({$urandom, $urandom}) % Footprint & ~vaddr_t'(12'hFFF));
      while (gpa_used.exists(longint'(gpa >> PageOffsetWidth)));
      gpa_used[longint'(gpa >> PageOffsetWidth)] = 1;
      do table_page = longint'((SpreadGuest >> PageOffsetWidth) +
                               (vaddr_t'({$urandom, $urandom}) % (Footprint >> PageOffsetWidth)));
      while (gpa_used.exists(table_page) || gpa_used.exists(table_page + 1));
      gpa_used[table_page] = 1;
      spread_pool.next_ppn = ppn_t'(table_page);
      map_walk_page(spread_vs, spread_g, va, gpa, SpreadHost + paddr_t'(gpa - SpreadGuest), 1'b0,
                    g_regions);
      if (i < 128) strict_warm.push_back(va);
      else strict_measured.push_back(va);
    end
    scoreboard.forget_history();
    phase("strictest reading: 4 KiB pages in both stages, tables spread over the footprint");
    run_walks(strict_warm, spread_ctx, strict_cycles, strict_reads);
    run_walks(strict_measured, spread_ctx, strict_cycles, strict_reads);
    check_target("walk_cycles", $sformatf("strictest reading, one fill every %0.1f cycles (%0.2f memory reads per walk)",
                                          strict_cycles, strict_reads),
                 strict_cycles, WalkFillTarget, AT_MOST, 1'b1);
  end
endtask
