// AXI ID and fill-link pressure tests

localparam int AxiIdCount = 1 << AxiIdWidth;

// Track the AXI IDs held at the ports
// An AtomicCompare holds its ID until both R and B have been taken.
logic [AxiIdCount-1:0] ids_read_held;
logic [AxiIdCount-1:0] ids_write_held;
int ids_held;
int ids_peak;
longint ids_peak_cycles;
int ids_at_error_max;
int ids_errors_seen;

always @(posedge clk) begin
  if (!rst_n) begin
    ids_read_held = '0;
    ids_write_held = '0;
    ids_held = 0;
  end else begin
    automatic logic [AxiIdCount-1:0] read_next = ids_read_held;
    automatic logic [AxiIdCount-1:0] write_next = ids_write_held;
    automatic int count = 0;
    if (harness.axi_r_valid && harness.axi_r_ready) begin
      if (harness.axi_r.resp[1]) begin
        ids_errors_seen++;
        if (ids_held > ids_at_error_max) ids_at_error_max = ids_held;
      end
      if (harness.axi_r.last) read_next[harness.axi_r.id] = 1'b0;
    end
    if (harness.axi_b_valid && harness.axi_b_ready) write_next[harness.axi_b.id] = 1'b0;
    if (harness.axi_ar_valid && harness.axi_ar_ready) read_next[harness.axi_ar.id] = 1'b1;
    if (harness.axi_aw_valid && harness.axi_aw_ready) write_next[harness.axi_aw.id] = 1'b1;
    for (int id = 0; id < AxiIdCount; id++) count += int'(read_next[id] || write_next[id]);
    ids_read_held = read_next;
    ids_write_held = write_next;
    ids_held = count;
    if (count > ids_peak) begin
      ids_peak = count;
      ids_peak_cycles = 0;
    end
    if (count == ids_peak) ids_peak_cycles++;
  end
end

// Every walk context waits on slow memory, with A/D updates and errors among them
// The memory port may hold at most one access per walk context and per tag
// context, so with tag attributes off the walkers alone bound the IDs held.
task automatic test_axi_ids();
  alp_space spaces[NumCores];
  vaddr_t pages[NumCores][$];
  vaddr_t error_pages[$];
  alp_lookup victims[$];
  vaddr_t loads[NumCores][$];
  vaddr_t fetches[NumCores][$];
  int bound = (Cfg.AxiIds < Cfg.NumWalkers) ? Cfg.AxiIds : Cfg.NumWalkers;
  int atomics;

  start_test();
  ids_peak = 0;
  ids_peak_cycles = 0;
  ids_at_error_max = 0;
  ids_errors_seen = 0;

  // Map fresh pages, A clear on half of them and D clear on every one
  for (int core = 0; core < NumCores; core++) begin
    spaces[core] = new(mem, pool);
    spaces[core].single(AtpSv39, asid_t'(16'h6100 + core));
    for (int page = 0; page < 16; page++) begin
      vaddr_t va = spaces[core].random_va(SIZE_4K);
      spaces[core].map_page(va, random_ppn(), SIZE_4K,
                            alp_pte_flags(page % 2 == 0 ? "VRWX" : "VRWXA"));
      pages[core].push_back(va);
    end
  end

  // Answer the leaf read of four pages with an error
  for (int index = 0; index < 4; index++) begin
    int core = (3 * index + 1) % NumCores;
    vaddr_t va = pages[core][8 + index];
    paddr_t leaf = spaces[core].vs.host_addr(spaces[core].vs.pte_addr(va, 0));
    axi_knobs.error_rules.push_back(alp_rule(leaf, leaf + 7,
                                             index % 2 ? AxiRespDecerr : AxiRespSlverr));
    model.deny(leaf, leaf + 7, 1'b1, 1'b0);
    error_pages.push_back(va);
  end

  // Slow memory with reordering
  axi_knobs.read_latency_min = 150;
  axi_knobs.read_latency_max = 250;
  axi_knobs.write_latency_min = 150;
  axi_knobs.write_latency_max = 250;
  axi_knobs.response_gap_max = 40;
  axi_knobs.ar_ready_percent = 100;
  axi_knobs.aw_ready_percent = 100;
  axi_knobs.w_ready_percent = 100;

  phase($sformatf("%0d walks against memory of 150 to 250 cycles, %0d AXI IDs, %0d walkers",
                  16 * NumCores, Cfg.AxiIds, Cfg.NumWalkers));
  atomics = u_axi.atomic_count;
  for (int page = 0; page < 16; page++) begin
    for (int core = 0; core < NumCores; core++) begin
      vaddr_t va = pages[core][page];
      bit error_page = 0;
      foreach (error_pages[i]) if (error_pages[i] == va) error_page = 1;
      if (page % 4 == 3) begin
        alp_lookup lookup = want(core, va + 12'h10, ACC_STORE, spaces[core].ctx,
                                 error_page ? FAULT_ACCESS : FAULT_NONE, "store walk");
        if (error_page) victims.push_back(lookup);
      end else begin
        alp_lookup lookup = want(core, va + 12'h20, ACC_LOAD, spaces[core].ctx,
                                 error_page ? FAULT_ACCESS : FAULT_NONE, "load walk");
        if (error_page) victims.push_back(lookup);
      end
    end
  end
  drain();

  phase($sformatf("peak of %0d AXI IDs held, for %0d cycles; %0d at the worst error, %0d errors",
                  ids_peak, ids_peak_cycles, ids_at_error_max, ids_errors_seen));
  check(ids_peak <= Cfg.AxiIds, $sformatf("%0d AXI IDs held at once, only %0d exist", ids_peak,
                                          Cfg.AxiIds));
  check(ids_peak <= Cfg.NumWalkers + Cfg.TagContexts,
        $sformatf("%0d AXI IDs held at once by %0d walkers and %0d tag contexts", ids_peak,
                  Cfg.NumWalkers, Cfg.TagContexts));
  check(ids_peak >= bound, $sformatf("at most %0d AXI IDs held at once, expected %0d", ids_peak,
                                     bound));
  check(ids_errors_seen == error_pages.size(),
        $sformatf("%0d error responses, expected %0d", ids_errors_seen, error_pages.size()));
  if (bound > 8) begin
    check(ids_at_error_max > 8, $sformatf("at most %0d AXI IDs held at an error response",
                                          ids_at_error_max));
  end
  check(u_axi.atomic_count > atomics, "no A/D update was issued");
  foreach (victims[i]) begin
    check(victims[i].answered && victims[i].seen.fault &&
          victims[i].seen.cause == model.cause_of(FAULT_ACCESS, victims[i].req.access),
          $sformatf("lookup of %h did not take an access fault", victims[i].req.vaddr));
  end
  model.clear_denials();
  axi_knobs.error_rules.delete();

  // Walk more pages than the L1 holds, then look them up again
  // Each core loads from one 2 MiB region and fetches from the next, which
  // lives in another slice. In the second pass each core runs alone, so two
  // slices answer it at their full rate while it takes one fill per cycle.
  axi_knobs.set_fixed_latency(4);
  phase("loads and fetches over 64 pages per TLB, fast memory");
  for (int core = 0; core < NumCores; core++) begin
    vaddr_t region = spaces[core].canonical(vaddr_t'(core + 1) << 30);
    loads[core] = {};
    fetches[core] = {};
    for (int page = 0; page < 64; page++) begin
      vaddr_t offset = vaddr_t'(core * 64 + page) << PageOffsetWidth;
      spaces[core].map_page(region + offset, random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"));
      spaces[core].map_page(region + (vaddr_t'(1) << 21) + offset, random_ppn(), SIZE_4K,
                            alp_pte_flags("VRWXAD"));
      loads[core].push_back(region + offset);
      fetches[core].push_back(region + (vaddr_t'(1) << 21) + offset);
    end
  end
  for (int pass = 0; pass <= NumCores; pass++) begin
    int hits = l2_hits;
    for (int core = 0; core < NumCores; core++) begin
      if (pass > 0 && core != pass - 1) continue;
      for (int page = 0; page < 64; page++) begin
        void'(want(core, loads[core][page] + 12'h40, ACC_LOAD, spaces[core].ctx, FAULT_NONE,
                   "load pass"));
        void'(want(core, fetches[core][page] + 12'h80, ACC_FETCH, spaces[core].ctx, FAULT_NONE,
                   "fetch pass"));
      end
    end
    drain();
    if (pass == 0) phase("every core walked its pages");
    else phase($sformatf("core %0d alone: %0d L2 hits", pass - 1, l2_hits - hits));
  end
  check(l2_hits > 0, "no lookup hit in the slices");
endtask
