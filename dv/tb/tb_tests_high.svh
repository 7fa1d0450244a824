// High-address L1 tests

localparam int HighPaLsb = 50;
localparam vaddr_t HighPaMask = ((vaddr_t'(1) << PaWidth) - 1) & ~((vaddr_t'(1) << HighPaLsb) - 1);

typedef struct {
  longint data_hits;
  longint data_misses;
  longint fetch_hits;
  longint fetch_misses;
  longint slice_hits;
  longint slice_misses;
} event_counts_t;

// Snapshot of the event counters
function automatic event_counts_t event_counts();
  event_counts_t counts;
  counts.data_hits = l1d_hits;
  counts.data_misses = l1d_misses;
  counts.fetch_hits = l1i_hits;
  counts.fetch_misses = l1i_misses;
  counts.slice_hits = l2_hits;
  counts.slice_misses = l2_misses;
  return counts;
endfunction

// Check the L1 events added since a snapshot
// An L1 hit is counted in its answer cycle, which can be the cycle in which drain
// returns, so the count is read two cycles later.
task automatic check_l1_events(event_counts_t earlier, int data_hits, int data_misses,
                               int fetch_hits, int fetch_misses, string label);
  event_counts_t now;
  string seen;
  string expected;
  wait_cycles(2);
  now = event_counts();
  now.data_hits -= earlier.data_hits;
  now.data_misses -= earlier.data_misses;
  now.fetch_hits -= earlier.fetch_hits;
  now.fetch_misses -= earlier.fetch_misses;
  seen = $sformatf("%0d/%0d/%0d/%0d", now.data_hits, now.data_misses, now.fetch_hits,
                   now.fetch_misses);
  expected = $sformatf("%0d/%0d/%0d/%0d", data_hits, data_misses, fetch_hits, fetch_misses);
  check(seen == expected, $sformatf(
        "%s: L1 events %s, expected %s (DTLB hits/misses, ITLB)", label, seen, expected));
endtask

// L1 hits that add nothing but L1 hit events
task automatic expect_quiet_hits(int core, vaddr_t vas[$], xlate_ctx_t ctx, access_e access,
                                 string label);
  event_counts_t earlier;
  longint slice_events;
  int count = vas.size();
  bit fetch = access == ACC_FETCH;
  wait_cycles(2);
  earlier = event_counts();
  expect_l1_hits(core, vas, ctx, access, label);
  check_l1_events(earlier, fetch ? 0 : count, 0, fetch ? count : 0, 0, {label, " repeats"});
  slice_events = (l2_hits - earlier.slice_hits) + (l2_misses - earlier.slice_misses);
  check(slice_events == 0, $sformatf("%s: %0d L2 events on L1 hits", label, slice_events));
endtask

// Check an answer against the model and the address the case intends
// Returns the size at which the model caches the translation.
function automatic page_size_e check_answer(alp_lookup lookup, paddr_t intended, string label);
  lookup_rsp_t predicted = model.predict(lookup.req, sb.ctrl, core_id_t'(lookup.core));
  string model_text = model.rsp_string(predicted);
  vaddr_t va = lookup.req.vaddr;
  string why = "never answered";
  bit matched = lookup.answered && model.rsp_match(predicted, lookup.seen, why);
  check(!predicted.fault && predicted.paddr == intended, $sformatf(
        "%s: model answers %h with %s, the case intends %h", label, va, model_text, intended));
  check(matched, $sformatf("%s: answer to %h: %s", label, va, why));
  return model.last_entry.size;
endfunction

// Bare pages equal in PA bits 49:12, one at a time on one TLB of a core
task automatic bare_alias_case(int core, bit fetch, priv_e priv, bit high_first, int group);
  alp_space space = new(mem, pool);
  access_e access = fetch ? ACC_FETCH : ACC_LOAD;
  vaddr_t low = (vaddr_t'(group) << 36) | (vaddr_t'($urandom_range(32'hff_ffff, 0)) << 12);
  vaddr_t high[$];
  vaddr_t order[$];
  vaddr_t repeats[$];
  string tlb = fetch ? "ITLB" : "DTLB";
  string mode = (priv == PRIV_M) ? "M" : "S";
  string label = $sformatf(
      "core %0d %s %s-mode Bare, %s page first", core, tlb, mode, high_first ? "high" : "low"
  );
  space.bare(priv);

  // Flip each of bits 55:50, then all of them
  for (int position = HighPaLsb; position < PaWidth; position++) begin
    high.push_back(low | (vaddr_t'(1) << position));
  end
  high.push_back(low | HighPaMask);
  if (high_first) begin
    for (int i = high.size() - 1; i >= 0; i--) order.push_back(high[i]);
    order.push_back(low);
  end else begin
    order.push_back(low);
    foreach (high[i]) order.push_back(high[i]);
  end

  // Look up each page once, each a fresh L1 miss
  foreach (order[i]) begin
    vaddr_t va = order[i] | vaddr_t'({$urandom_range(511, 0), 3'b000});
    string first = $sformatf("%s: first lookup of %h", label, va);
    event_counts_t earlier = event_counts();
    alp_lookup lookup = want(core, va, access, space.ctx, FAULT_NONE, label);
    drain();
    check_l1_events(earlier, 0, int'(!fetch), 0, int'(fetch), first);
    void'(check_answer(lookup, paddr_t'(va), label));
  end

  // Repeat every page from the L1
  foreach (order[i]) repeats.push_back(order[i] | vaddr_t'({$urandom_range(511, 0), 3'b000}));
  expect_quiet_hits(core, repeats, space.ctx, access, label);
endtask

// Host address of an address in a page the test mapped
function automatic paddr_t mapped_paddr(vaddr_t va, vaddr_t page_va, ppn_t ppn, page_size_e size);
  ppn_t base = ppn & ~ppn_t'(alp_size_pages(size) - 1);
  return paddr_t'({base, 12'h000}) + paddr_t'(va - page_va);
endfunction

// Walk pages of one half on both TLBs, then hit them
// Each half runs on its own, to keep the pages in flight well below the 16 entries of
// the smallest DTLB.
task automatic half_round(alp_space space, int core, string name, vaddr_t pages[$], ppn_t ppns[$],
                          page_size_e sizes[$]);
  vaddr_t repeats[$];
  alp_lookup loads[$];
  alp_lookup fetches[$];
  event_counts_t earlier;

  // Walk each page once
  phase({name, ": walk"});
  earlier = event_counts();
  foreach (pages[i]) begin
    vaddr_t va = pages[i] + vaddr_t'({$urandom_range(511, 0), 3'b000});
    loads.push_back(want(core, va, ACC_LOAD, space.ctx, FAULT_NONE, {name, " walk"}));
    fetches.push_back(want(core, va, ACC_FETCH, space.ctx, FAULT_NONE, {name, " walk"}));
  end
  drain();
  check_l1_events(earlier, 0, pages.size(), 0, pages.size(), {name, " walks"});

  // Check answers and the entry size the model gives
  foreach (pages[i]) begin
    paddr_t intended = mapped_paddr(loads[i].req.vaddr, pages[i], ppns[i], sizes[i]);
    page_size_e cached = check_answer(loads[i], intended, {name, " DTLB walk"});
    void'(check_answer(fetches[i], intended, {name, " ITLB walk"}));
    check(cached == sizes[i], $sformatf(
          "%s: model caches %h as size %0d, the case intends %0d", name, pages[i], cached, sizes[i]
          ));
  end

  // Hit the same pieces, and other pieces of 2 MiB pages
  foreach (pages[i]) begin
    repeats.push_back(pages[i] + vaddr_t'({$urandom_range(511, 0), 3'b000}));
    if (sizes[i] == SIZE_2M) begin
      repeats.push_back(pages[i] + (vaddr_t'($urandom_range(511, 1)) << 12) + 64'h040);
    end
  end
  phase({name, ": repeat from the L1"});
  expect_quiet_hits(core, repeats, space.ctx, ACC_LOAD, {name, " DTLB"});
  expect_quiet_hits(core, repeats, space.ctx, ACC_FETCH, {name, " ITLB"});
endtask

// Upper-half and lower-half pages with the same low bits
task automatic upper_half_case(alp_space space, int core, string name);
  vaddr_t upper_bit = vaddr_t'(1) << (space.va_bits - 1);
  vaddr_t region = space.canonical(space.random_va(SIZE_1G) | upper_bit);
  vaddr_t pages[2][$];
  ppn_t ppns[2][$];
  page_size_e sizes[2][$];

  // Map one 2 MiB and four 4 KiB pages in each half
  for (int slot = 0; slot < 5; slot++) begin
    page_size_e size = (slot == 0) ? SIZE_2M : SIZE_4K;
    vaddr_t page = (size == SIZE_4K) ? vaddr_t'($urandom_range(511, 0)) : '0;
    vaddr_t upper = region + (vaddr_t'(slot) << 21) + (page << 12);
    for (int half = 0; half < 2; half++) begin
      vaddr_t va = (half == 1) ? (upper & (upper_bit - 1)) : upper;
      ppn_t   ppn = random_ppn();
      space.map_page(va, ppn, size, alp_pte_flags("VRWXAD"), size);
      pages[half].push_back(va);
      ppns[half].push_back(ppn);
      sizes[half].push_back(size);
    end
  end

  // Check the stimulus
  for (int half = 0; half < 2; half++) begin
    foreach (pages[half][i]) begin
      vaddr_t va = pages[half][i];
      string  which = (half == 0) ? "upper" : "lower";
      check(space.canonical(va) == va && va[XlenWidth-1] == (half == 0), $sformatf(
            "%s: page %h is not a canonical %s-half address", name, va, which));
    end
  end

  half_round(space, core, {name, " upper half"}, pages[0], ppns[0], sizes[0]);
  half_round(space, core, {name, " lower half"}, pages[1], ppns[1], sizes[1]);
endtask

// Bare aliases in PA bits 55:50 and L1 hits on upper-half virtual addresses
task automatic test_high_addresses();
  alp_space sv39 = new(mem, pool);
  alp_space sv48 = new(mem, pool);
  alp_space guest = new(mem, pool);
  alp_page_pool guest_tables = new(ppn_t'(44'h10000), 64'h10000);
  priv_e privs[2] = '{PRIV_M, PRIV_S};
  int group = 0;
  start_test();

  // Bare aliases on every core
  for (int core = 0; core < NumCores; core++) begin
    phase($sformatf("core %0d: Bare pages that differ only in PA bits 55:50", core));
    for (int fetch = 0; fetch < 2; fetch++) begin
      foreach (privs[p]) begin
        for (int high_first = 0; high_first < 2; high_first++) begin
          bare_alias_case(core, fetch != 0, privs[p], high_first != 0, group);
          group++;
        end
      end
    end
  end

  // Upper-half spaces
  sv39.single(AtpSv39, asid_t'(16'h0139));
  sv48.single(AtpSv48, asid_t'(16'h0148));
  guest.guest(AtpSv48, asid_t'(16'h0150), AtpSv48, vmid_t'(14'h0150), guest_tables);
  upper_half_case(sv39, 0, "Sv39");
  upper_half_case(sv48, 3 % NumCores, "Sv48");
  upper_half_case(guest, (NumCores - 1), "Sv48 over Sv48x4");
endtask
