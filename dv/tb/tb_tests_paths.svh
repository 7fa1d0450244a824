// Hit, miss, merge and memory-path tests

// Lookups of one core that must hit the L1: answered two cycles after acceptance
task automatic expect_l1_hits(int core, vaddr_t vas[$], xlate_ctx_t ctx, access_e access,
                              string label);
  alp_lookup lookups[$];
  int reads = u_axi.read_count;
  foreach (vas[i]) lookups.push_back(push(core, port_for(access), vas[i], access, ctx));
  drain();
  foreach (lookups[i]) begin
    check(lookups[i].answer_cycle - lookups[i].accept_cycle == 2,
          $sformatf("%s: L1 hit at %h answered after %0d cycles, expected 2", label,
                    lookups[i].req.vaddr, lookups[i].answer_cycle - lookups[i].accept_cycle));
  end
  check(u_axi.read_count == reads, $sformatf("%s: %0d memory reads on L1 hits", label,
                                            u_axi.read_count - reads));
endtask

// Lookups of one core that must miss the L1 and hit the L2
task automatic expect_l2_hits(int core, vaddr_t vas[$], xlate_ctx_t ctx, access_e access,
                              string label);
  alp_lookup lookups[$];
  int reads = u_axi.read_count;
  longint hits = l2_hits;
  foreach (vas[i]) begin
    int before_reads = u_axi.read_count;
    lookups.push_back(push(core, port_for(access), vas[i], access, ctx));
    drain();
    if (u_axi.read_count != before_reads) begin
      $display("%s: %s lookup of %h walked (%0d reads)", test_name, label, vas[i],
               u_axi.read_count - before_reads);
    end
  end
  foreach (lookups[i]) begin
    check(lookups[i].answer_cycle - lookups[i].accept_cycle > 2,
          $sformatf("%s: %h still hit the L1 after eviction", label, lookups[i].req.vaddr));
  end
  check(u_axi.read_count == reads, $sformatf("%s: %0d memory reads on L2 hits", label,
                                            u_axi.read_count - reads));
  check(l2_hits - hits == vas.size(), $sformatf("%s: %0d L2 hit events for %0d lookups", label,
                                                l2_hits - hits, vas.size()));
endtask

// Superpages and Svnapot pages hit in the L1 and, after eviction, in the L2
task automatic superpage_case(alp_space space, string name);
  vaddr_t first[$];
  vaddr_t second[$];
  vaddr_t filler[$];
  page_size_e sizes[3] = '{SIZE_64K, SIZE_2M, SIZE_1G};
  int base = space.pages.size();
  for (int i = 0; i < 3; i++) begin
    vaddr_t va = space.canonical(vaddr_t'(i + 40 + base) << 30);
    space.map_page(va, random_ppn(), sizes[i], alp_pte_flags("VRWXAD"), sizes[i]);
    first.push_back(va + 12'h010);
    second.push_back(va + ((vaddr_t'(alp_size_pages(sizes[i])) - 1) << 12) + 12'h020);
  end
  for (int i = 0; i < 3 * Cfg.DtlbEntries; i++) begin
    vaddr_t va = space.canonical(vaddr_t'(50 + base) << 30) + (vaddr_t'(i) << 21) +
        (vaddr_t'(64 + i % 32) << 12);
    space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"));
    filler.push_back(va);
  end
  phase({name, ": first pieces walk"});
  foreach (first[i]) void'(push(0, 0, first[i], ACC_LOAD, space.ctx));
  foreach (first[i]) void'(push(1 % NumCores, ItlbPort, first[i], ACC_FETCH, space.ctx));
  drain();
  phase({name, ": other pieces hit the L1"});
  expect_l1_hits(0, second, space.ctx, ACC_LOAD, {name, " DTLB"});
  expect_l1_hits(1 % NumCores, second, space.ctx, ACC_FETCH, {name, " ITLB"});
  phase({name, ": evict the L1s"});
  foreach (filler[i]) begin
    void'(push(0, i % 2, filler[i], ACC_LOAD, space.ctx));
    void'(push(1 % NumCores, ItlbPort, filler[i], ACC_FETCH, space.ctx));
  end
  drain();
  phase({name, ": the same pages hit the L2"});
  begin
    vaddr_t l2_vas[$];
    // A 1 GiB page lives in the slice of each 2 MiB piece that missed there
    l2_vas.push_back(first[0] + 12'h100);
    l2_vas.push_back(second[1]);
    l2_vas.push_back(first[2] + 20'h5_5000);
    expect_l2_hits(0, l2_vas, space.ctx, ACC_LOAD, {name, " DTLB"});
  end
endtask

// Superpages and Svnapot in the L1 and the L2
task automatic test_superpages();
  alp_space sv39 = new(mem, pool);
  alp_space sv48 = new(mem, pool);
  alp_space guest = new(mem, pool);
  alp_page_pool guest_tables = new(ppn_t'(44'h10000), 64'h10000);
  start_test();
  sv39.single(AtpSv39, asid_t'(16'h0039));
  sv48.single(AtpSv48, asid_t'(16'h0048));
  guest.guest(AtpSv39, asid_t'(16'h0011), AtpSv48, vmid_t'(14'h0022), guest_tables);
  superpage_case(sv39, "Sv39");
  superpage_case(sv48, "Sv48");
  superpage_case(guest, "Sv39 over Sv48x4");
endtask

// Merged misses from every port and core
task automatic test_merges();
  alp_space bare_space = new(mem, pool);
  alp_space shared = new(mem, pool);
  alp_space single_core = new(mem, pool);
  vaddr_t va;
  int reads;
  start_test();
  bare_space.bare();
  shared.single(AtpSv39, asid_t'(16'h5a5a));
  single_core.single(AtpSv39, asid_t'(16'h5a5b));
  bubble_percent = 0;

  phase("every port of every core on one Bare page");
  va = vaddr_t'(56'h00_1234_5678_9000);
  for (int round = 0; round < 3; round++) begin
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) begin
        void'(push(core, port, va + vaddr_t'(round * 64 + port * 8), ACC_LOAD, bare_space.ctx));
      end
    end
  end
  drain();

  phase("every port of every core on one Sv39 page");
  va = shared.random_va(SIZE_4K);
  shared.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"));
  for (int round = 0; round < 3; round++) begin
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) begin
        void'(push(core, port, va + vaddr_t'(round * 64 + port * 8),
                   port == 1 ? ACC_STORE : ACC_LOAD, shared.ctx));
      end
    end
  end
  drain();

  phase("loads and a fetch of one core merge into one walk");
  va = single_core.random_va(SIZE_4K);
  single_core.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"));
  reads = u_axi.read_count;
  void'(push(0, 0, va + 8, ACC_LOAD, single_core.ctx));
  void'(push(0, 1, va + 16, ACC_LOAD, single_core.ctx));
  void'(push(0, ItlbPort, va + 24, ACC_FETCH, single_core.ctx));
  drain();
  $display("%s: %0d PTE reads for one page from three ports", test_name,
           u_axi.read_count - reads);
  check(u_axi.read_count - reads == Sv39Levels,
        $sformatf("%0d PTE reads for one page from three ports, expected one walk of %0d",
                  u_axi.read_count - reads, Sv39Levels));
endtask

// Miss entries, waiting buffers, slice miss entries and link credits all full
task automatic test_exhaustion();
  alp_space space = new(mem, pool);
  start_test();
  space.single(AtpSv48, asid_t'(16'hfeed));
  for (int i = 0; i < 512; i++) begin
    space.map_page(space.random_va(SIZE_4K), random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"));
  end
  axi_knobs.read_latency_min = 60;
  axi_knobs.read_latency_max = 100;
  bubble_percent = 0;
  stall_cycles = 0;
  phase("every port of every core misses on distinct pages under slow memory");
  for (int round = 0; round < 12; round++) begin
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) begin
        void'(push(core, port, space.random_lookup_va(), port == 1 ? ACC_STORE : ACC_LOAD,
                   space.ctx));
      end
    end
  end
  drain();
  $display("%s: %0d cycles of lookups waiting for ready", test_name, stall_cycles);
  check(stall_cycles > 0, "lookup ports never pushed back");
  axi_knobs.read_latency_min = 1;
  axi_knobs.read_latency_max = 12;
  phase("the same pages again with fast memory");
  for (int i = 0; i < 6 * NumCores; i++) begin
    push_random_port(i % NumCores, space.random_lookup_va(), random_access(), space.ctx);
  end
  drain();
endtask

// Queue one lookup on a random port of a core
function automatic void push_random_port(int core, vaddr_t vaddr, access_e access,
                                         xlate_ctx_t ctx);
  int port = int'($urandom_range(PortsPerCore - 1, 0));
  void'(push(core, port, vaddr, (port == ItlbPort) ? ACC_FETCH : access, ctx));
endfunction

// An AXI error on one walk while many others are pending
task automatic test_axi_error();
  alp_space space = new(mem, pool);
  vaddr_t vas[$];
  alp_lookup victim;
  paddr_t leaf;
  start_test();
  space.single(AtpSv39, asid_t'(16'h0e77));
  for (int i = 0; i < 4 * NumCores + 16; i++) begin
    vaddr_t va = space.random_va(SIZE_4K);
    space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"));
    vas.push_back(va);
  end
  leaf = space.vs.host_addr(space.vs.pte_addr(vas[5], 0));
  axi_knobs.error_rules.push_back(alp_rule(leaf, leaf + 7, AxiRespSlverr));
  model.deny(leaf, leaf + 7, 1'b1, 1'b0);
  axi_knobs.read_latency_min = 30;
  axi_knobs.read_latency_max = 80;
  phase("walks to distinct pages, one leaf read answered with SLVERR");
  foreach (vas[i]) begin
    alp_lookup lookup = want(i % NumCores, vas[i] + 12'h40, ACC_LOAD, space.ctx,
                             i == 5 ? FAULT_ACCESS : FAULT_NONE, "walk among many");
    if (i == 5) victim = lookup;
  end
  drain();
  check(victim.answered && victim.seen.fault && victim.seen.cause == CAUSE_LOAD_ACCESS,
        "the lookup whose leaf read failed did not take an access fault");
  check(u_axi.error_count > 0, "the subordinate answered no error");
  model.clear_denials();
  axi_knobs.error_rules.delete();
endtask

// An AtomicCompare A update that loses to a software PTE write
task automatic test_ad_race();
  alp_space space = new(mem, pool);
  vaddr_t va;
  paddr_t leaf;
  pte_t new_pte;
  alp_lookup lookup;
  int atomics;
  int swaps;
  start_test();
  space.single(AtpSv39, asid_t'(16'h0a0d));
  for (int variant = 0; variant < 2; variant++) begin
    va = space.random_va(SIZE_4K);
    space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWX"));
    leaf = space.vs.host_addr(space.vs.pte_addr(va, 0));
    new_pte = alp_pte_flags(variant == 0 ? "VRWXA" : "VRWX");
    new_pte.ppn = random_ppn();
    u_axi.arm_race(RACE_BEFORE_ATOMIC, 0, leaf, leaf, new_pte);
    atomics = u_axi.atomic_count;
    swaps = u_axi.atomic_swaps;
    phase($sformatf("software remaps the page before the A update (new A = %0d)", 1 - variant));
    lookup = want(variant % NumCores, va + 12'h88, ACC_LOAD, space.ctx, FAULT_NONE, "A update race");
    drain();
    check(u_axi.atomic_count - atomics >= variant + 1,
          $sformatf("%0d AtomicCompares issued, expected at least %0d", u_axi.atomic_count - atomics,
                    variant + 1));
    check(u_axi.atomic_swaps - swaps == variant,
          $sformatf("%0d AtomicCompares swapped, expected %0d", u_axi.atomic_swaps - swaps,
                    variant));
    check(lookup.answered && !lookup.seen.fault &&
          lookup.seen.paddr[PaWidth-1:12] == new_pte.ppn,
          $sformatf("translation %h does not use the new PTE's page %h", lookup.seen.paddr,
                    new_pte.ppn));
    begin
      pte_t now = pte_t'(mem.read64(leaf));
      check(now.ppn == new_pte.ppn, "the software write was overwritten");
      check(now.a, "A is not set in the new PTE");
    end
  end
endtask

// Svadu sets A and D, Svade faults; a load merged with a store keeps its own outcome
task automatic test_svadu_svade();
  alp_space adu = new(mem, pool);
  alp_space ade = new(mem, pool);
  vaddr_t vas[$];
  bit is_adu[$];
  bit stores[$];
  pte_t old_leaf[$];
  start_test();
  adu.single(AtpSv39, asid_t'(16'h0ad0), PRIV_S, 1'b1);
  ade.single(AtpSv48, asid_t'(16'h0ade), PRIV_S, 1'b0);
  phase("loads and stores to pages with A and D clear or set");
  for (int i = 0; i < 32; i++) begin
    alp_space space = (i % 2) ? ade : adu;
    pte_t leaf = alp_pte_flags("VRWX");
    vaddr_t va = space.random_va(SIZE_4K);
    access_e access = ((i / 2) % 2) ? ACC_STORE : ACC_LOAD;
    leaf.a = (i / 4) % 2;
    leaf.d = (i / 8) % 2;
    space.map_page(va, random_ppn(), SIZE_4K, leaf);
    vas.push_back(va);
    is_adu.push_back(!(i % 2));
    stores.push_back(access == ACC_STORE);
    old_leaf.push_back(leaf);
    void'(want(i % NumCores, va, access, space.ctx,
               ((i % 2) && (!leaf.a || (access == ACC_STORE && !leaf.d))) ? FAULT_PAGE :
               FAULT_NONE, $sformatf("A=%0d D=%0d store=%0d Svadu=%0d", leaf.a, leaf.d,
                                     access == ACC_STORE, !(i % 2))));
  end
  drain();
  foreach (vas[i]) begin
    alp_space space = is_adu[i] ? adu : ade;
    pte_t now = pte_t'(space.vs.read_raw(vas[i], 0));
    bit want_a = old_leaf[i].a || is_adu[i];
    bit want_d = old_leaf[i].d || (is_adu[i] && stores[i]);
    check(now.a == want_a && now.d == want_d,
          $sformatf("PTE of %h has A=%0d D=%0d, expected A=%0d D=%0d", vas[i], now.a, now.d,
                    want_a, want_d));
  end

  phase("load, store and fetch merged on one page under Svade with D=0");
  for (int i = 0; i < 4; i++) begin
    vaddr_t va = ade.random_va(SIZE_4K);
    ade.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXA"));
    void'(want(i % NumCores, va + 8, ACC_LOAD, ade.ctx, FAULT_NONE, "merged load", 1'b0, 0));
    void'(want(i % NumCores, va + 16, ACC_STORE, ade.ctx, FAULT_PAGE, "merged store", 1'b0, 1));
    void'(want(i % NumCores, va + 24, ACC_FETCH, ade.ctx, FAULT_NONE, "merged fetch"));
  end
  drain();

  phase("load then store to one page two cycles apart, Svadu and Svade");
  for (int i = 0; i < 4; i++) begin
    alp_space space = (i % 2) ? ade : adu;
    vaddr_t va = space.random_va(SIZE_4K);
    space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXA"));
    void'(want(i % NumCores, va + 8, ACC_LOAD, space.ctx, FAULT_NONE, "load first", 1'b0, 0));
    wait_cycles(2);
    void'(want(i % NumCores, va + 16, ACC_STORE, space.ctx, (i % 2) ? FAULT_PAGE : FAULT_NONE,
               "store two cycles later", 1'b0, 1));
    drain();
  end
endtask

// Merged load, store and fetch each keep their own outcome
task automatic test_merged_outcomes();
  alp_space space = new(mem, pool);
  alp_space adu = new(mem, pool);
  alp_page_pool guest_tables = new(ppn_t'(44'h10000), 64'h10000);
  pte_t g_no_write = alp_pte_flags("VRXUAD");
  pte_t g_no_exec = alp_pte_flags("VRWUAD");
  start_test();
  space.guest(AtpSv39, asid_t'(16'h0044), AtpSv39, vmid_t'(14'h0044), guest_tables);
  adu.single(AtpSv39, asid_t'(16'h0045));
  for (int i = 0; i < 4; i++) begin
    int core = i % NumCores;
    vaddr_t va = space.random_va(SIZE_4K);
    space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"), SIZE_4K, g_no_write);
    phase("merged lookups on a page the G stage does not let be written");
    void'(want(core, va + 8, ACC_LOAD, space.ctx, FAULT_NONE, "merged load, G W=0", 1'b0, 0));
    void'(want(core, va + 16, ACC_STORE, space.ctx, FAULT_GUEST, "merged store, G W=0", 1'b0, 1));
    void'(want(core, va + 24, ACC_FETCH, space.ctx, FAULT_NONE, "merged fetch, G W=0"));
    drain();

    va = space.random_va(SIZE_4K);
    space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"), SIZE_4K, g_no_exec);
    phase("merged lookups on a page the G stage does not let be executed");
    void'(want(core, va + 8, ACC_LOAD, space.ctx, FAULT_NONE, "merged load, G X=0", 1'b0, 0));
    void'(want(core, va + 16, ACC_STORE, space.ctx, FAULT_NONE, "merged store, G X=0", 1'b0, 1));
    void'(want(core, va + 24, ACC_FETCH, space.ctx, FAULT_GUEST, "merged fetch, G X=0"));
    drain();

    va = adu.random_va(SIZE_4K);
    adu.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXA"));
    begin
      paddr_t leaf = adu.vs.host_addr(adu.vs.pte_addr(va, 0));
      chk_knobs.atomic_rules.push_back(alp_rule(leaf, leaf + 7, AxiRespOkay, -1, -1,
                                                1 << CHK_PTE_UPDATE));
      model.deny(leaf, leaf + 7, 1'b0, 1'b1);
    end
    phase("merged lookups on a page whose D update the check port refuses");
    void'(want(core, va + 8, ACC_LOAD, adu.ctx, FAULT_NONE, "merged load, D refused", 1'b0, 0));
    void'(want(core, va + 16, ACC_STORE, adu.ctx, FAULT_ACCESS, "merged store, D refused", 1'b0,
               1));
    void'(want(core, va + 24, ACC_FETCH, adu.ctx, FAULT_NONE, "merged fetch, D refused"));
    drain();
  end
endtask

// Hypervisor write-protects a guest page: a store after a load takes a guest-page fault
task automatic test_guest_write_protect();
  alp_space space = new(mem, pool);
  alp_page_pool guest_tables = new(ppn_t'(44'h10000), 64'h10000);
  start_test();
  space.guest(AtpSv39, asid_t'(16'h0042), AtpSv39, vmid_t'(14'h0042), guest_tables);
  for (int i = 0; i < 4; i++) begin
    vaddr_t va = space.random_va(SIZE_4K);
    space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"), SIZE_4K,
                   alp_pte_flags("VRXUAD"));
    phase($sformatf("guest load then store to write-protected page %0d", i));
    void'(want(i % NumCores, va + 8, ACC_LOAD, space.ctx, FAULT_NONE, "load", 1'b0, 0));
    drain();
    void'(want(i % NumCores, va + 16, ACC_STORE, space.ctx, FAULT_GUEST, "store after load", 1'b0, 1));
    void'(want(i % NumCores, va + 24, ACC_AMO, space.ctx, FAULT_GUEST, "AMO after load", 1'b0, 0));
    drain();
  end
endtask

// Bare, Sv39 and Sv48 spaces with 16-bit ASIDs over the same addresses
task automatic test_asids();
  alp_space spaces[$];
  asid_t asids[6] = '{16'h0000, 16'hffff, 16'h8001, 16'h0001, 16'h7ffe, 16'h1000};
  vaddr_t vas[$];
  vaddr_t global_va;
  ppn_t global_ppn = random_ppn();
  start_test();
  for (int i = 0; i < 6; i++) begin
    alp_space space = new(mem, pool);
    space.single(i % 2 ? AtpSv48 : AtpSv39, asids[i]);
    spaces.push_back(space);
  end
  begin
    alp_space machine = new(mem, pool);
    alp_space bare_s = new(mem, pool);
    machine.bare(PRIV_M);
    bare_s.bare(PRIV_S);
    spaces.push_back(machine);
    spaces.push_back(bare_s);
  end
  for (int i = 0; i < 24; i++) vas.push_back(spaces[0].random_va(SIZE_4K) & 64'h0000_003f_ffff_f000);
  global_va = vaddr_t'(64'h0000_0012_3456_7000);
  for (int i = 0; i < 6; i++) begin
    pte_t global_leaf = alp_pte_flags("VRWXGAD");
    foreach (vas[k]) spaces[i].map_page(vas[k], random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"));
    spaces[i].map_page(global_va, global_ppn, SIZE_4K, global_leaf);
  end
  phase("random context switches on every lookup");
  for (int round = 0; round < 3; round++) begin
    for (int i = 0; i < 40 * NumCores; i++) begin
      alp_space space = spaces[$urandom_range(spaces.size() - 1, 0)];
      vaddr_t va = ($urandom_range(7, 0) == 0) ? global_va : vas[$urandom_range(vas.size() - 1, 0)];
      push_random_port(i % NumCores, va + vaddr_t'($urandom_range(4095, 0)), random_access(80),
                       space.ctx);
    end
    drain();
  end
endtask
