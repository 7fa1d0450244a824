// Shared IDs with differing Svadu and Svpbmt enables

// Loads of one page from two cores in the same cycle, the first under the first context
function automatic void load_pair(int first_core, vaddr_t va, xlate_ctx_t first_ctx,
                                  xlate_ctx_t second_ctx, string first_label,
                                  string second_label, output sys_lookup first,
                                  output sys_lookup second);
  first  = push(first_core, 0, va, ACC_LOAD, first_ctx, 1'b0, first_label);
  second = push(1 - first_core, 0, va, ACC_LOAD, second_ctx, 1'b0, second_label);
endfunction

// Check that a lookup was answered with a fault of the given cause, or without a fault
function automatic void expect_outcome(sys_lookup lookup, bit fault, cause_e cause, string what);
  check(lookup.answered, $sformatf("%s at %h was not answered", what, lookup.req.vaddr));
  if (!lookup.answered) return;
  if (fault) begin
    check(lookup.seen.fault && lookup.seen.cause == cause,
          $sformatf("%s at %h: expected cause %0d, seen fault %0b cause %0d", what,
                    lookup.req.vaddr, cause, lookup.seen.fault, lookup.seen.cause));
  end else begin
    check(!lookup.seen.fault, $sformatf("%s at %h: expected a translation, seen cause %0d", what,
                                        lookup.req.vaddr, lookup.seen.cause));
  end
endfunction

// Two cores share an ASID, one under Svade and one under Svadu, and load pages with A = 0
task automatic test_shared_adue();
  localparam int Pages = 8;
  sys_space space;
  xlate_ctx_t svade_ctx;
  xlate_ctx_t svadu_ctx;
  sys_page pages[$];
  sys_lookup svade[Pages];
  sys_lookup svadu[Pages];
  if (NumCores < 2) begin
    phase("needs two cores, nothing to test");
    return;
  end
  start_test();

  // Hold every A update back until the Svade walk of the same page has read its PTE
  axi_knobs.set_fixed_latency(80);
  axi_knobs.write_latency_min = 400;
  axi_knobs.write_latency_max = 400;
  set_ctrl_reg(1'b0, 1'b1);

  space = new_single(AtpSv39, asid_t'(16'h0093), 1'b0);
  svade_ctx = space.ctx;
  svadu_ctx = space.ctx;
  svadu_ctx.adue = 1'b1;
  for (int i = 0; i < Pages; i++) begin
    pages.push_back(space.map(vaddr_t'(64'h6000_0000) + vaddr_t'(i) * 64'h20_1000, SIZE_4K,
                              alp_pte_flags("VRW"), host_page(SIZE_4K)));
  end
  scoreboard.forget_history();

  // Alternate the cores, so that either enable may reach the slice first
  phase("each page: a Svade and a Svadu load in the same cycle from two cores");
  for (int i = 0; i < Pages; i++) begin
    load_pair(i % 2, pages[i].va, svade_ctx, svadu_ctx, "Svade load", "Svadu load", svade[i],
              svadu[i]);
    drain();
  end

  phase("Svade loads fault, Svadu loads translate and set A once");
  for (int i = 0; i < Pages; i++) begin
    paddr_t leaf_addr = space.vs.pte_addr(pages[i].va, 0);
    pte_t leaf = pte_t'(mem.read64(leaf_addr));
    expect_outcome(svade[i], 1'b1, CAUSE_LOAD_PAGE, "Svade load");
    expect_outcome(svadu[i], 1'b0, CAUSE_LOAD_PAGE, "Svadu load");
    check(leaf.a, $sformatf("A of the leaf at %h is clear after the Svadu walk", leaf_addr));
    check(updates_of(leaf_addr) == 1,
          $sformatf("leaf at %h updated %0d times, expected once", leaf_addr,
                    updates_of(leaf_addr)));
  end
endtask

// Two cores share an ASID, one with Svpbmt on and one with it off, and load NC pages
task automatic test_shared_pbmte();
  localparam int Pages = 8;
  sys_space space;
  xlate_ctx_t on_ctx;
  xlate_ctx_t off_ctx;
  pte_t flags;
  sys_page together[$];
  sys_page after[$];
  sys_lookup off_first[Pages];
  sys_lookup on_first[Pages];
  sys_lookup on_fill[Pages];
  sys_lookup off_later[Pages];
  sys_lookup on_again[Pages];
  if (NumCores < 2) begin
    phase("needs two cores, nothing to test");
    return;
  end
  start_test();
  set_ctrl_reg(1'b0, 1'b1);

  space = new_single(AtpSv39, asid_t'(16'h0094));
  on_ctx = space.ctx;
  off_ctx = space.ctx;
  off_ctx.pbmte = 1'b0;
  flags = alp_pte_flags("VRWAD");
  flags.pbmt = PBMT_NC;
  for (int i = 0; i < Pages; i++) begin
    together.push_back(space.map(vaddr_t'(64'h7000_0000) + vaddr_t'(i) * 64'h20_1000, SIZE_4K,
                                 flags, host_page(SIZE_4K)));
    after.push_back(space.map(vaddr_t'(64'h7800_0000) + vaddr_t'(i) * 64'h20_1000, SIZE_4K, flags,
                              host_page(SIZE_4K)));
  end
  scoreboard.forget_history();

  phase("each page: loads with PBMTE clear and set in the same cycle from two cores");
  for (int i = 0; i < Pages; i++) begin
    load_pair(i % 2, together[i].va, off_ctx, on_ctx, "PBMTE clear", "PBMTE set", off_first[i],
              on_first[i]);
    drain();
  end

  phase("each page: a load with PBMTE set fills the slice, then loads from the other core");
  for (int i = 0; i < Pages; i++) begin
    int filler = i % 2;
    on_fill[i] = push(filler, 0, after[i].va, ACC_LOAD, on_ctx, 1'b0, "PBMTE set, first");
    drain();
    off_later[i] = push(1 - filler, 0, after[i].va, ACC_LOAD, off_ctx, 1'b0, "PBMTE clear, later");
    drain();
    on_again[i] = push(1 - filler, 1, after[i].va, ACC_LOAD, on_ctx, 1'b0, "PBMTE set, later");
    drain();
  end

  phase("loads with PBMTE clear fault, loads with it set translate to NC");
  for (int i = 0; i < Pages; i++) begin
    sys_lookup translated[3] = '{on_first[i], on_fill[i], on_again[i]};
    expect_outcome(off_first[i], 1'b1, CAUSE_LOAD_PAGE, "load with PBMTE clear");
    expect_outcome(off_later[i], 1'b1, CAUSE_LOAD_PAGE, "later load with PBMTE clear");
    foreach (translated[k]) begin
      expect_outcome(translated[k], 1'b0, CAUSE_LOAD_PAGE, "load with PBMTE set");
      if (translated[k].answered && !translated[k].seen.fault) begin
        check(translated[k].seen.pbmt == PBMT_NC,
              $sformatf("load with PBMTE set at %h: memory type %0d, expected NC",
                        translated[k].req.vaddr, translated[k].seen.pbmt));
      end
    end
  end
endtask

// Two cores share a VMID, one with Svpbmt on and one with it off, and load pages of one
// G-stage 2 MiB leaf with PBMT = NC. The first page is in the slice when the core with Svpbmt
// off loads it.
task automatic test_shared_pbmte_guest();
  localparam int Pieces = 5;
  sys_space guest;
  xlate_ctx_t on_ctx;
  xlate_ctx_t off_ctx;
  pte_t g_flags;
  sys_page first;
  sys_lookup on_fill;
  sys_lookup off_later[Pieces];
  sys_lookup on_later[Pieces];
  if (NumCores < 2) begin
    phase("needs two cores, nothing to test");
    return;
  end
  start_test();
  set_ctrl_reg(1'b0, 1'b1);

  guest = new_guest(AtpSv39, asid_t'(16'h0095), AtpSv39, vmid_t'(14'h00E));
  on_ctx = guest.ctx;
  off_ctx = guest.ctx;
  off_ctx.pbmte = 1'b0;
  off_ctx.vs_pbmte = 1'b0;
  g_flags = alp_pte_flags("VRWXUAD");
  g_flags.pbmt = PBMT_NC;

  // Map further VS-stage pages onto the same G-stage leaf
  first = guest.map(vaddr_t'(64'h3400_0000), SIZE_4K, alp_pte_flags("VRWAD"), host_page(SIZE_2M),
                    SIZE_2M, g_flags);
  for (int k = 1; k < Pieces; k++) begin
    guest.vs.map(first.va + vaddr_t'(k) * 64'h1000, first.ppn + ppn_t'(k), SIZE_4K,
                 alp_pte_flags("VRWAD"));
  end
  scoreboard.forget_history();

  phase("core 1 with PBMTE set loads the first page, which caches the G-stage leaf");
  on_fill = push(1, 0, first.va, ACC_LOAD, on_ctx, 1'b0, "PBMTE set, first");
  drain();

  phase("core 0 with PBMTE clear loads each page of the leaf, then core 1 loads it");
  for (int k = 0; k < Pieces; k++) begin
    vaddr_t va = first.va + vaddr_t'(k) * 64'h1000;
    off_later[k] = push(0, 0, va, ACC_LOAD, off_ctx, 1'b0, "PBMTE clear, later");
    drain();
    on_later[k] = push(1, 0, va, ACC_LOAD, on_ctx, 1'b0, "PBMTE set, later");
    drain();
  end

  phase("loads with PBMTE clear take guest-page faults, loads with it set translate to NC");
  expect_outcome(on_fill, 1'b0, CAUSE_LOAD_GUEST, "load with PBMTE set");
  for (int k = 0; k < Pieces; k++) begin
    expect_outcome(off_later[k], 1'b1, CAUSE_LOAD_GUEST, "load with PBMTE clear");
    expect_outcome(on_later[k], 1'b0, CAUSE_LOAD_GUEST, "load with PBMTE set");
    if (on_later[k].answered && !on_later[k].seen.fault) begin
      check(on_later[k].seen.pbmt == PBMT_NC,
            $sformatf("load with PBMTE set at %h: memory type %0d, expected NC",
                      on_later[k].req.vaddr, on_later[k].seen.pbmt));
    end
  end
endtask
