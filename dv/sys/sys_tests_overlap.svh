// Superpage over 4 KiB pieces of an older, smaller leaf

// Check that a piece was answered with its old page or with the page of the new superpage
function automatic void expect_old_or_new(sys_lookup lookup, ppn_t old_page, ppn_t new_page,
                                          ref int old_count, ref int new_count);
  ppn_t seen_page;
  if (!lookup.answered || lookup.seen.fault) begin
    check(0, $sformatf("piece at %h: expected a translation, answered %0b fault %0b",
                       lookup.req.vaddr, lookup.answered, lookup.seen.fault));
    return;
  end
  seen_page = lookup.seen.paddr[PaWidth-1:PageOffsetWidth];
  if (seen_page == old_page) old_count++;
  else if (seen_page == new_page) new_count++;
  else begin
    check(0, $sformatf("piece at %h: page %h is neither the old %h nor the new %h",
                       lookup.req.vaddr, seen_page, old_page, new_page));
  end
endfunction

// Old 4 KiB leaves stay in the L1 and the slice when a 2 MiB leaf replaces their table
// without a fence, and a walk then installs the superpage beside them
task automatic test_superpage_over_leaf();
  localparam vaddr_t Range = vaddr_t'(64'h5200_0000);
  localparam int OtherRanges = 48;
  localparam int Rounds = 4;
  sys_space sv39;
  sys_page pieces[$];
  sys_page others[$];
  sys_page super_page;
  sys_lookup answers[$];
  sys_lookup fresh;
  bit built;
  int offsets[$] = '{1, 2, 3, 5, 8, 13, 21, 34};
  int fresh_core;
  int old_count;
  int new_count;
  ppn_t new_host;
  sys_fence fence;
  start_test();
  fresh_core = (NumCores > 1) ? NumCores - 1 : 0;

  // Share IDs, so that the other core's lookups meet the pieces that core 0 left in the slice
  set_ctrl_reg(1'b0, 1'b1);

  sv39 = new_single(AtpSv39, asid_t'(16'h0097));
  foreach (offsets[i]) begin
    pieces.push_back(sv39.map(Range + vaddr_t'(offsets[i]) * 64'h1000, SIZE_4K,
                              alp_pte_flags("VRWXAD"), host_page(SIZE_4K)));
  end
  for (int i = 0; i < Rounds * OtherRanges; i++) begin
    others.push_back(sv39.map(vaddr_t'(64'h8000_0000) + vaddr_t'(i) * 64'h20_0000 + 64'h6_4000,
                              SIZE_4K, alp_pte_flags("VRWXAD"), host_page(SIZE_4K)));
  end
  scoreboard.forget_history();

  phase("core 0 loads 4 KiB pages of one 2 MiB range into its L1 and the slice");
  foreach (pieces[i]) void'(probe(0, pieces[i], ACC_LOAD, -1, "old piece"));
  drain();

  phase("a 2 MiB leaf replaces the table of the range, without a fence");
  new_host = host_page(SIZE_2M);
  super_page = sv39.map(Range, SIZE_2M, alp_pte_flags("VRWXAD"), new_host);

  // Walks of other ranges push the pointer to the old table out of the walk cache, so that
  // a walk in the range reads the new leaf. A walk that still meets the old pointer faults,
  // which is allowed before the fence, and the next round walks more ranges.
  built = 1'b0;
  for (int round = 0; round < Rounds && !built; round++) begin
    int page = 100 + round;
    phase($sformatf("core %0d loads pages of %0d other ranges, then a page of the range",
                    fresh_core, OtherRanges));
    for (int i = round * OtherRanges; i < (round + 1) * OtherRanges; i++) begin
      void'(probe(fresh_core, others[i], ACC_LOAD, -1, "other range"));
    end
    drain();
    fresh = push(fresh_core, 0, super_page.va + vaddr_t'(page) * 64'h1000, ACC_LOAD, sv39.ctx,
                 1'b0, "fresh page of the superpage");
    drain();
    built = fresh.answered && !fresh.seen.fault &&
        fresh.seen.paddr[PaWidth-1:PageOffsetWidth] == new_host + ppn_t'(page);
  end
  check(built, $sformatf("no walk in the range read the new leaf after %0d rounds", Rounds));

  // Fetch the pieces, because the ITLB holds nothing of the range and sends every one to the
  // slice, where it meets an old piece and the superpage
  phase($sformatf("core %0d fetches from the pieces", fresh_core));
  foreach (pieces[i]) begin
    answers.push_back(push(fresh_core, ItlbPort, pieces[i].va, ACC_FETCH, sv39.ctx, 1'b0,
                           "piece from the slice"));
  end
  drain();

  phase("core 0, which holds the pieces, loads a fresh page of the range and then the pieces");
  void'(probe(0, super_page, ACC_LOAD, 200, "fresh page of the superpage, core 0"));
  drain();
  foreach (pieces[i]) begin
    answers.push_back(push(0, int'(i % 2), pieces[i].va, ACC_LOAD, sv39.ctx, 1'b0,
                           "piece from the L1"));
  end
  drain();

  old_count = 0;
  new_count = 0;
  foreach (answers[i]) begin
    int piece = i % pieces.size();
    expect_old_or_new(answers[i], pieces[piece].host, new_host + ppn_t'(offsets[piece]),
                      old_count, new_count);
  end
  phase($sformatf("%0d pieces answered from old leaves and %0d from the superpage", old_count,
                  new_count));

  // A changed pointer needs a fence without an address, because an address names one page
  phase("a global fence without an address, after which every core sees the superpage");
  fence_and_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b1), fence);
  for (int core = 0; core < NumCores; core++) begin
    foreach (pieces[i]) begin
      void'(probe(core, super_page, ACC_LOAD, offsets[i], "piece after the fence"));
    end
  end
  drain();
endtask
