// Short directed test over walks, L2 hits and fences

// Cold walks, L2 hits from the ITLB, then a fence of each kind of change
task automatic test_short_paths();
  sys_space sv39;
  sys_space two;
  sys_page pages[$];
  sys_fence fence;
  int reads_before;
  longint hits_before;
  int acked_before;
  start_test();
  sv39 = new_single(AtpSv39, asid_t'(16'h0031));
  two = new_guest(AtpSv39, asid_t'(16'h0032), AtpSv39, vmid_t'(14'h009));
  for (int i = 0; i < 2; i++) begin
    pages.push_back(sv39.map(vaddr_t'(64'h0000_4000_0000 + i * 64'h1000), SIZE_4K,
                             alp_pte_flags("VRWXAD"), host_page(SIZE_4K)));
  end
  for (int i = 0; i < 3; i++) begin
    pages.push_back(two.map(vaddr_t'(64'h0000_5000_0000 + i * 64'h1000), SIZE_4K,
                            alp_pte_flags("VRWXAD"), host_page(SIZE_4K), SIZE_4K));
  end
  scoreboard.forget_history();

  // Walk the single-stage pages
  phase("single-stage walks: a load of each page");
  reads_before = u_axi.read_count;
  for (int i = 0; i < 2; i++) void'(probe(0, pages[i], ACC_LOAD, -1, "first load", 0));
  drain();
  check(u_axi.read_count > reads_before, "no page-table read for the single-stage loads");

  // Walk one two-stage page alone, which must read the G stage as well
  phase("two-stage walk: a load of one page with cold walk caches");
  reads_before = u_axi.read_count;
  void'(probe(0, pages[2], ACC_LOAD, -1, "first two-stage load", 0));
  drain();
  check(u_axi.read_count - reads_before > 3,
        $sformatf("a cold two-stage walk read only %0d PTEs", u_axi.read_count - reads_before));
  phase($sformatf("two-stage walk read %0d PTEs", u_axi.read_count - reads_before));
  for (int i = 3; i < 5; i++) void'(probe(0, pages[i], ACC_LOAD, -1, "first two-stage load", 1));
  drain();

  // Fetch every page, which misses the ITLB and hits the slice
  phase("L2 hits: a fetch of each page");
  hits_before = l2_hit_count;
  foreach (pages[i]) void'(probe(0, pages[i], ACC_FETCH, -1, "fetch after the loads"));
  drain();
  check(l2_hit_count - hits_before >= longint'(pages.size()),
        $sformatf("%0d L2 hits for %0d fetches of cached pages", l2_hit_count - hits_before,
                  pages.size()));
  phase($sformatf("%0d L2 hits", l2_hit_count - hits_before));

  // Remap a single-stage page and a G-stage leaf, each followed by its fence
  phase("fences: SFENCE.VMA after a remap, HFENCE.GVMA after a G-stage remap");
  acked_before = fences_acked;
  stamp();
  sv39.set_leaf(pages[0], host_page(SIZE_4K), alp_pte_flags("VRWXAD"));
  fence_and_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, pages[0].va, 1'b1,
                               sv39.ctx.satp_asid), fence);
  stamp();
  two.set_g_leaf(pages[2], host_page(SIZE_4K), alp_pte_flags("VRWXUAD"));
  fence_and_wait(0, make_fence(FENCE_HFENCE_GVMA, 1'b0, 1'b1, pages[2].gpa, 1'b0, '0, 1'b1,
                               two.ctx.hgatp_vmid), fence);
  check(fences_acked - acked_before == 2,
        $sformatf("%0d of 2 fences acknowledged", fences_acked - acked_before));

  // Look up every page again, the remapped ones only in their new form
  phase("lookups after the fences");
  foreach (pages[i]) begin
    void'(probe(0, pages[i], ACC_LOAD, -1, "load after the fences", 1));
    void'(probe(0, pages[i], ACC_FETCH, -1, "fetch after the fences"));
  end
  drain();
endtask
