// L2-hit benchmark

// Region numbers (VA bits 63:21) of one slice, distinct for every caller
function automatic vaddr_t region_for_slice(int slice, ref int next_region);
  while (1) begin
    vaddr_t va = vaddr_t'(next_region++) << 21;
    if (int'(alp_slice_of(va[XlenWidth-1:PageOffsetWidth], Cfg.NumSlices)) == slice) return va;
  end
endfunction

// Tell whether some core has no lookup left to present
function automatic bit core_idle(int cores);
  for (int core = 0; core < cores; core++) begin
    bit idle = 1;
    for (int port = 0; port < DtlbLookupPorts; port++) begin
      if (port_queue[core][port].size() > 0 || presented[core][port] != null) idle = 0;
    end
    if (idle) return 1;
  end
  return 0;
endfunction

// L2-hit benchmark: eight cores, DTLB misses only, pages resident in the L2
task automatic test_bench_l2hit();
  alp_space space = new(mem, pool);
  vaddr_t core_pages[NumCores][$];
  int pages_per_slice = 32;
  int sweeps;
  int next_region = 1;
  real fills_per_cycle;
  real whole_run;
  longint all_busy_end;
  int median;
  int unloaded;
  if (!$value$plusargs("sweeps=%d", sweeps)) sweeps = 4;
  start_test();
  space.single(AtpSv39, asid_t'(16'hbe0c));
  axi_knobs.set_fixed_latency(80);
  chk_knobs.latency_min = 1;
  chk_knobs.latency_max = 1;
  chk_knobs.ready_percent = 100;
  bubble_percent = 0;

  // Give each core pages spread evenly over the slices and the sets
  for (int core = 0; core < NumCores; core++) begin
    for (int slice = 0; slice < Cfg.NumSlices; slice++) begin
      vaddr_t region = region_for_slice(slice, next_region);
      for (int page = 0; page < pages_per_slice; page++) begin
        vaddr_t va = region + (vaddr_t'((core * 16 + page) % 128) << 12);
        space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"));
        core_pages[core].push_back(va);
      end
    end
    core_pages[core].shuffle();
  end

  phase("warm the L2 with every page, 80-cycle memory");
  for (int core = 0; core < NumCores; core++) begin
    for (int i = 0; i < core_pages[core].size(); i++) begin
      void'(push(core, i % 2, core_pages[core][i], ACC_LOAD, space.ctx));
    end
  end
  drain();

  phase($sformatf("%0d sweeps of DTLB misses that hit the L2", sweeps));
  alp_link_stats::clear();
  alp_link_stats::enabled = 1;
  begin
    int reads = u_axi.read_count;
    for (int sweep = 0; sweep < sweeps; sweep++) begin
      for (int core = 0; core < NumCores; core++) begin
        for (int i = 0; i < core_pages[core].size(); i++) begin
          void'(push(core, i % 2, core_pages[core][i] + vaddr_t'(sweep * 8), ACC_LOAD, space.ctx));
        end
      end
    end
    // The steady state ends when the first core has no lookup left to send
    while (!core_idle(NumCores)) @(posedge clk);
    all_busy_end = cycle;
    drain();
    alp_link_stats::enabled = 0;
    check(u_axi.read_count == reads, $sformatf("%0d memory reads in the L2-hit phase",
                                              u_axi.read_count - reads));
  end
  whole_run = real'(alp_link_stats::fills) /
      real'(alp_link_stats::last_cycle - alp_link_stats::first_cycle + 1);
  fills_per_cycle = real'(alp_link_stats::fills_between(alp_link_stats::first_cycle,
                                                         all_busy_end)) /
      real'(all_busy_end - alp_link_stats::first_cycle + 1);
  median = alp_link_stats::median();
  $display("%s: %0d misses, %0d fills in %0d cycles (%0.2f per cycle over the whole run)",
           test_name, alp_link_stats::misses, alp_link_stats::fills,
           alp_link_stats::last_cycle - alp_link_stats::first_cycle + 1, whole_run);
  check(alp_link_stats::latencies.size() > 0, "no miss was measured on the links");
  check_target("l2hit_rate",
               $sformatf("fills per cycle %0.2f while every core sends misses", fills_per_cycle),
               fills_per_cycle, L2HitRateTarget, AT_LEAST);
  if (median >= 0) begin
    check_target("l2hit_latency", $sformatf("median miss-to-fill latency %0d cycles", median),
                 median, L2HitLatencyTarget, AT_MOST);
  end

  phase("one miss alone");
  alp_link_stats::clear();
  alp_link_stats::enabled = 1;
  begin
    vaddr_t lone = core_pages[0][0] + 12'h100;
    for (int i = 0; i < 3 * Cfg.DtlbEntries; i++) begin
      void'(push(0, 0, core_pages[0][1 + i % (core_pages[0].size() - 1)], ACC_LOAD, space.ctx));
    end
    drain();
    alp_link_stats::clear();
    void'(push(0, 0, lone, ACC_LOAD, space.ctx));
    drain();
  end
  alp_link_stats::enabled = 0;
  unloaded = (alp_link_stats::latencies.size() == 1) ? alp_link_stats::latencies[0] : -1;
  $display("%s: unloaded miss-to-fill latency %0d cycles, required 5", test_name, unloaded);
  check(unloaded == 5, $sformatf("unloaded L2-hit latency %0d cycles (%0d misses measured), required 5",
                                 unloaded, alp_link_stats::latencies.size()));
endtask
