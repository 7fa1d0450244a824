// Design-review cases at the top level

// Point the block at the test's summary table with tagging on
task automatic enable_tags(longint unsigned regions = 64'(TagRegions));
  program_tag_table(SummaryBase, regions, 1'b1);
endtask

// Region of a host page
function automatic int unsigned region_of(ppn_t ppn);
  return int'(ppn >> 9);
endfunction

// Loads of a list of 4 KiB pieces of a page from one core, on both ports
function automatic void load_pieces(int core, sys_page page, int pieces[$], bit strict,
                                    string label);
  foreach (pieces[i]) begin
    void'(push(core, int'(i % 2), spaces[page.space].piece_va(page, pieces[i]), ACC_LOAD,
               spaces[page.space].ctx, strict, label));
  end
endfunction

// Strict loads of pieces from the cores a fence reaches
function automatic void probe_pieces(sys_fence fence, sys_page page, int pieces[$], string label);
  for (int core = 0; core < NumCores; core++) begin
    if (!fence.req.global_op && core != fence.core) continue;
    load_pieces(core, page, pieces, 1'b1, label);
  end
endfunction

// Warm two cores with different pieces of a page, so that the L1s and the
// slices hold pieces the fencing core never looked up. A core that a local
// fence did not reach may still answer from its own L1, so the tracker judges
// these loads.
task automatic warm_pieces(sys_page page, int first_pieces[$], int second_pieces[$]);
  load_pieces(0, page, first_pieces, 1'b0, "warm");
  if (NumCores > 1) load_pieces(1, page, second_pieces, 1'b0, "warm");
  else load_pieces(0, page, second_pieces, 1'b0, "warm");
  drain();
  load_pieces(0, page, first_pieces, 1'b0, "warm again");
  drain();
endtask

// Fence a page's base from core 0 alone or from the last core for every core
task automatic fence_base(int round, fence_req_t local_req, output sys_fence fence);
  int core = (round % 2 == 0) ? 0 : NumCores - 1;
  fence_req_t req = local_req;
  req.global_op = (round % 2 == 1);
  phase($sformatf("round %0d: core %0d sends %s", round, core, fence_string(req)));
  fence_and_wait(core, req, fence);
  phase($sformatf("round %0d: acknowledged after %0d cycles", round,
                  fence.ack_cycle - fence.present_cycle));
endtask

// R1: a VS-stage 2 MiB leaf held as 4 KiB pieces over 4 KiB G-stage pages
task automatic test_r1_gstage_fracture();
  sys_space two;
  sys_page page;
  sys_page other;
  int first_pieces[$] = '{0, 1, 7, 64};
  int second_pieces[$] = '{300, 511, 128, 255};
  int probe_set[$] = '{1, 7, 64, 128, 255, 300, 400, 511};
  ppn_t gppn_a;
  ppn_t gppn_b;
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  two = new_guest(AtpSv39, asid_t'(16'h0031), AtpSv39, vmid_t'(14'h021));
  page = two.map(vaddr_t'(64'h4000_0000), SIZE_2M, alp_pte_flags("VRWXAD"), host_page(SIZE_2M),
                 SIZE_4K);
  other = two.map(vaddr_t'(64'h4800_0000), SIZE_2M, alp_pte_flags("VRWXAD"),
                  host_page(SIZE_2M), SIZE_4K);
  gppn_a = page.ppn;
  gppn_b = other.ppn;
  scoreboard.forget_history();
  for (int round = 0; round < 4; round++) begin
    sys_fence fence;
    phase($sformatf("round %0d: warm pieces of the 2 MiB leaf on two cores", round));
    warm_pieces(page, first_pieces, second_pieces);
    stamp();
    two.set_leaf(page, (round % 2 == 0) ? gppn_b : gppn_a, page.flags);
    fence_base(round, make_fence(FENCE_HFENCE_VVMA, 1'b0, 1'b1, page.va, 1'b1, two.ctx.vsatp_asid,
                                 1'b1, two.ctx.hgatp_vmid), fence);
    probe_pieces(fence, page, probe_set, "piece after VVMA at the base");
    drain();
  end
  for (int round = 0; round < 2; round++) begin
    sys_fence fence;
    vaddr_t piece_gpa = (vaddr_t'(page.ppn) + vaddr_t'(300)) << PageOffsetWidth;
    phase($sformatf("round %0d: move the G-stage page under piece 300", round));
    warm_pieces(page, first_pieces, second_pieces);
    stamp();
    two.g.map(piece_gpa, host_page(SIZE_4K), SIZE_4K, alp_pte_flags("VRWXUAD"));
    fence_base(round, make_fence(FENCE_HFENCE_GVMA, 1'b0, 1'b1, piece_gpa, 1'b0, '0, 1'b1,
                                 two.ctx.hgatp_vmid), fence);
    probe_pieces(fence, page, probe_set, "piece after GVMA of one G page");
    drain();
  end
endtask

// Give every page of a region its own descriptor
function automatic void fracture_region(ppn_t first_page);
  for (int k = 0; k < PagesPer2M; k++) begin
    tags.set_page(first_page + ppn_t'(k), alp_tag_attr(tag_mode_e'(k % 4),
                                                       tag_granule_e'((k / 4) % 3), k[0]));
  end
endfunction

// R1: a 2 MiB page over a non-uniform tag region, held as 4 KiB pieces
task automatic test_r1_tag_fracture();
  sys_space sv39;
  sys_page page;
  ppn_t fractured;
  ppn_t uniform;
  int first_pieces[$] = '{0, 2, 9, 77};
  int second_pieces[$] = '{301, 510, 129, 256};
  int probe_set[$] = '{2, 9, 77, 129, 256, 301, 450, 510};
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  fractured = host_page(SIZE_2M);
  do uniform = host_page(SIZE_2M); while (uniform == fractured);
  fracture_region(fractured);
  tags.set_region(region_of(uniform), alp_tag_attr(TAG_ASYNC, GRANULE_64, 1'b0));
  enable_tags();
  sv39 = new_single(AtpSv39, asid_t'(16'h0041));
  page = sv39.map(vaddr_t'(64'h6000_0000), SIZE_2M, alp_pte_flags("VRWXAD"), fractured);
  scoreboard.forget_history();
  for (int round = 0; round < 4; round++) begin
    sys_fence fence;
    phase($sformatf("round %0d: warm pieces, leaf over a %s region", round,
                    (round % 2 == 0) ? "non-uniform" : "uniform"));
    warm_pieces(page, first_pieces, second_pieces);
    stamp();
    sv39.set_leaf(page, (round % 2 == 0) ? uniform : fractured, page.flags);
    fence_base(round, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, page.va, 1'b1,
                                 sv39.ctx.satp_asid), fence);
    probe_pieces(fence, page, probe_set, "piece after SFENCE.VMA at the base");
    drain();
  end
endtask

// R1: a 1 GiB page held as 2 MiB pieces with tagging on
task automatic test_r1_1g_pieces();
  sys_space sv39;
  sys_page page;
  ppn_t host_a = ppn_t'(44'h200000);
  ppn_t host_b = ppn_t'(44'h240000);
  int first_pieces[$] = '{0, 512, 3 * 512, 64 * 512 + 5};
  int second_pieces[$] = '{100 * 512, 257 * 512 + 1, 511 * 512, 300 * 512};
  int probe_set[$] = '{512, 3 * 512, 50 * 512, 100 * 512, 257 * 512, 300 * 512, 511 * 512};
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  for (int r = 0; r < PagesPer1G / PagesPer2M; r++) begin
    tags.set_region(region_of(host_a) + r, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1));
    tags.set_region(region_of(host_b) + r, alp_tag_attr(TAG_STORE_ONLY, GRANULE_32, 1'b0));
  end
  enable_tags();
  sv39 = new_single(AtpSv39, asid_t'(16'h0042));
  page = sv39.map(vaddr_t'(64'h10_0000_0000), SIZE_1G, alp_pte_flags("VRWXAD"), host_a);
  scoreboard.forget_history();
  for (int round = 0; round < 4; round++) begin
    sys_fence fence;
    phase($sformatf("round %0d: warm 2 MiB pieces of the 1 GiB leaf", round));
    warm_pieces(page, first_pieces, second_pieces);
    stamp();
    sv39.set_leaf(page, (round % 2 == 0) ? host_b : host_a, page.flags);
    fence_base(round, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, page.va, round < 2,
                                 sv39.ctx.satp_asid), fence);
    probe_pieces(fence, page, probe_set, "2 MiB piece after SFENCE.VMA at the base");
    drain();
  end
endtask

// R2: a fence while the fill of a walk that read the old PTE is in flight
task automatic test_r2_stale_fill();
  sys_space sv39;
  sys_page pages[$];
  ppn_t new_hosts[$];
  int offsets[$] = '{0, 4, 12, 24, 40, 60, 80, 100, 130, 170, 220};
  int late_total = 0;
  start_test();
  axi_knobs.set_fixed_latency(80);
  chk_knobs.latency_min = 1;
  chk_knobs.latency_max = 1;
  chk_knobs.ready_percent = 100;
  set_ctrl_reg(1'b0, 1'b1);
  sv39 = new_single(AtpSv39, asid_t'(16'h0051));
  foreach (offsets[i]) begin
    ppn_t old_host = DataFirst + ppn_t'((2 * i + 1) * PagesPer2M);
    ppn_t new_host = DataFirst + ppn_t'((2 * i + 2) * PagesPer2M) + ppn_t'(17);
    tags.set_region(region_of(old_host), alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1));
    tags.set_region(region_of(new_host), alp_tag_attr(TAG_ASYNC, GRANULE_64, 1'b0));
    pages.push_back(sv39.map(vaddr_t'(64'h2000_0000) + vaddr_t'(i) * 64'h20_0000, SIZE_4K,
                             alp_pte_flags("VRWXAD"), old_host + ppn_t'(3)));
    new_hosts.push_back(new_host);
  end
  enable_tags();
  scoreboard.forget_history();
  foreach (offsets[i]) begin
    sys_page page = pages[i];
    paddr_t leaf_addr = sv39.vs.pte_addr(page.va, 0);
    pte_t new_leaf = mem.read64(leaf_addr);
    alp_race_write race;
    sys_fence fence;
    sys_lookup late[$];
    sys_lookup first;
    longint start;
    int after_ack = 0;
    bit global_op = (i % 2 == 1) && NumCores > 1;
    new_leaf.ppn = new_hosts[i];
    u_axi.arm_race(RACE_AFTER_READ, 0, leaf_addr, leaf_addr, new_leaf);
    race = u_axi.races[u_axi.races.size()-1];
    first = push(0, 0, page.va + vaddr_t'(12'h010), ACC_LOAD, sv39.ctx);

    // Move the page as the walk reads its leaf, then fence after the offset
    start = cycle;
    while (!race.done && cycle - start < 2000) @(posedge clk);
    check(race.done, $sformatf("offset %0d: the walk never read the leaf", offsets[i]));
    wait_cycles(offsets[i]);
    fence = send_fence(0, make_fence(FENCE_SFENCE_VMA, global_op, 1'b1, page.va, 1'b1,
                                     sv39.ctx.satp_asid));
    while (!fence.acked || cycle < fence.ack_cycle + 40) begin
      if (cycle - start > 4000) break;
      if (cycle % 3 == 0) begin
        late.push_back(push(0, 1, page.va + vaddr_t'(12'h020), ACC_LOAD, sv39.ctx));
        if (global_op) late.push_back(push(1, 1, page.va + vaddr_t'(12'h030), ACC_LOAD, sv39.ctx));
      end
      @(posedge clk);
    end
    drain();

    // Lookups accepted from the acknowledgment on must see the new page
    foreach (late[k]) begin
      if (!late[k].answered || late[k].accept_cycle < fence.ack_cycle) continue;
      after_ack++;
      check(late[k].matched_current,
            $sformatf("offset %0d: core %0d lookup accepted in cycle %0d, after the ack in %0d, got %s",
                      offsets[i], late[k].core, late[k].accept_cycle, fence.ack_cycle,
                      model.rsp_string(late[k].seen)));
    end
    late_total += after_ack;
    phase($sformatf("offset %0d: %s fence acknowledged in %0d cycles, first lookup %s, %0d lookups after the ack, leaf read %0d times",
                    offsets[i], global_op ? "global" : "local",
                    fence.ack_cycle - fence.present_cycle,
                    first.matched_current ? "new" : "old", after_ack, reads_of(leaf_addr)));
    check(after_ack > 0, $sformatf("offset %0d: no lookup was accepted after the ack", offsets[i]));
  end
  phase($sformatf("%0d lookups accepted after an acknowledgment, all new", late_total));
endtask

// R7: a 1 GiB page across the end of the tag table, first access outside
task automatic test_r7_table_end();
  sys_space sv39;
  sys_space bare;
  sys_page page;
  sys_page bare_1g;
  ppn_t host = ppn_t'(44'h300000);
  int unsigned first_region = region_of(host);
  int unsigned table_end = first_region + 256;
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  for (int unsigned r = first_region; r < table_end; r++) begin
    tags.set_region(r, alp_tag_attr(TAG_SYNC, GRANULE_32, 1'b1));
  end
  enable_tags(64'(table_end));
  sv39 = new_single(AtpSv39, asid_t'(16'h0071));
  page = sv39.map(vaddr_t'(64'h20_0000_0000), SIZE_1G, alp_pte_flags("VRWXAD"), host);
  bare = new_machine();
  bare_1g = bare_page(bare, host, SIZE_1G);
  scoreboard.forget_history();
  for (int order = 0; order < 2; order++) begin
    sys_page target = (order == 0) ? page : bare_1g;
    int outside = (300 + order * 50) * PagesPer2M;
    int inside_piece = (10 + order * 50) * PagesPer2M + 3;
    int second_core = (NumCores > 1) ? 1 : 0;
    phase($sformatf("%s: first access outside the table (2 MiB piece %0d)",
                    (order == 0) ? "Sv39" : "Bare", outside / PagesPer2M));
    void'(probe(0, target, ACC_LOAD, outside, "outside the table"));
    drain();
    phase("second access inside the table, same core and another core");
    void'(probe(0, target, ACC_LOAD, inside_piece, "inside the table"));
    void'(probe(second_core, target, ACC_LOAD, inside_piece + PagesPer2M, "inside the table"));
    void'(probe(second_core, target, ACC_STORE, outside + PagesPer2M, "outside the table"));
    drain();
    void'(probe(0, target, ACC_LOAD, inside_piece, "inside the table again"));
    void'(probe(0, target, ACC_LOAD, outside + 5, "outside the table again"));
    drain();
  end
endtask

// S2: a guest store that sets VS-stage D writes the table page through the G stage
task automatic test_s2_gstage_dirty();
  sys_space writable;
  sys_space read_only;
  sys_page page;
  sys_page refused;
  vaddr_t table_gpa;
  paddr_t vs_leaf;
  paddr_t g_leaf;
  paddr_t ro_vs_leaf;
  paddr_t ro_g_leaf;
  pte_t value;
  sys_lookup store;
  start_test();
  writable = new_guest(AtpSv39, asid_t'(16'h0091), AtpSv39, vmid_t'(14'h00A), null,
                       alp_pte_flags("VRWUA"));
  read_only = new_guest(AtpSv39, asid_t'(16'h0092), AtpSv39, vmid_t'(14'h00B), null,
                        alp_pte_flags("VRUA"));
  page = writable.map(vaddr_t'(64'h5000_0000), SIZE_4K, alp_pte_flags("VRWA"),
                      host_page(SIZE_4K), SIZE_4K);
  refused = read_only.map(vaddr_t'(64'h5000_0000), SIZE_4K, alp_pte_flags("VRWA"),
                          host_page(SIZE_4K), SIZE_4K);
  table_gpa = vaddr_t'(writable.vs.pte_addr(page.va, 0));
  vs_leaf = writable.vs.host_addr(paddr_t'(table_gpa));
  g_leaf = writable.g.pte_addr(table_gpa & ~vaddr_t'(12'hfff), 0);
  ro_vs_leaf = read_only.vs.host_addr(read_only.vs.pte_addr(refused.va, 0));
  ro_g_leaf = read_only.g.pte_addr(vaddr_t'(read_only.vs.pte_addr(refused.va, 0)) & ~vaddr_t'(12'hfff),
                                   0);
  scoreboard.forget_history();
  phase("guest store to a page with VS-stage D = 0, table page writable with G-stage D = 0");
  store = probe(0, page, ACC_STORE, 0, "store that sets VS D");
  drain();
  value = mem.read64(vs_leaf);
  check(value.d, $sformatf("VS-stage leaf at %h has D = 0 after the store (%h)", vs_leaf, value));
  value = mem.read64(g_leaf);
  phase($sformatf("G-stage leaf of the table page at %h reads %h after the store", g_leaf, value));
  check(value.d, $sformatf("G-stage leaf of the table page at %h has D = 0 after the VS D update (%h)",
                           g_leaf, value));
  check(store.answered && !store.seen.fault, "store to the writable guest page faulted");

  phase("guest store to a page whose table page the G stage does not let it write");
  store = probe(0, refused, ACC_STORE, 0, "store refused by the G stage");
  drain();
  check(store.answered && store.seen.fault && store.seen.cause == CAUSE_STORE_GUEST &&
        store.seen.implicit && store.seen.implicit_write,
        $sformatf("store needing the table page's G-stage W answered %s", model.rsp_string(store.seen)));
  value = mem.read64(ro_vs_leaf);
  check(!value.d, $sformatf("VS-stage leaf at %h has D = 1 though the G stage refuses the write",
                            ro_vs_leaf));
  value = mem.read64(ro_g_leaf);
  check(!value.d, $sformatf("read-only table page's G leaf at %h has D = 1", ro_g_leaf));
endtask

// S3: a store that hits D = 0 after a remap without a fence
task automatic test_s3_remap_d0();
  sys_space sv39;
  sys_page small_page;
  sys_page large_page;
  ppn_t small_old;
  ppn_t small_new;
  ppn_t large_old;
  ppn_t large_new;
  sys_page targets[$];
  ppn_t new_ppns[$];
  ppn_t old_ppns[$];
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  sv39 = new_single(AtpSv39, asid_t'(16'h0061));

  // Old and new pages differ in bits both ways, so an OR or AND of the two is neither
  small_old = (host_page(SIZE_4K) & ~ppn_t'(20'h5A5A5)) | ppn_t'(20'h50505);
  small_new = small_old ^ ppn_t'(20'h5A5A5);
  large_old = (host_page(SIZE_2M) & ~(ppn_t'(32'h1A5) << 9)) | (ppn_t'(32'h105) << 9);
  large_new = large_old ^ (ppn_t'(32'h1A5) << 9);
  small_page = sv39.map(vaddr_t'(64'h7000_0000), SIZE_4K, alp_pte_flags("VRWA"), small_old);
  large_page = sv39.map(vaddr_t'(64'h7040_0000), SIZE_2M, alp_pte_flags("VRWA"), large_old);
  targets = '{small_page, large_page};
  old_ppns = '{small_old, large_old};
  new_ppns = '{small_new, large_new};
  scoreboard.forget_history();
  foreach (targets[t]) begin
    sys_page page = targets[t];
    sys_fence fence;
    int second = (NumCores > 1) ? 1 : 0;
    int piece = (page.size == SIZE_4K) ? 0 : 301;
    phase($sformatf("%s page: loads cache the entry with D = 0",
                    (page.size == SIZE_4K) ? "4 KiB" : "2 MiB"));
    for (int core = 0; core < NumCores; core++) begin
      // Odd cores above 1 keep no copy, so their later loads reach the slice
      if (core > 1 && core % 2 == 1) continue;
      void'(probe(core, page, ACC_LOAD, piece, "load before the remap", 0));
      void'(probe(core, page, ACC_LOAD, piece, "load before the remap", 1));
    end
    drain();
    phase("software remaps the page, D still 0, no fence; stores and loads race");
    stamp();
    sv39.set_leaf(page, new_ppns[t], alp_pte_flags("VRWA"));
    void'(push(0, 0, sv39.piece_va(page, piece), ACC_STORE, sv39.ctx));
    void'(push(second, 1, sv39.piece_va(page, piece), ACC_AMO, sv39.ctx));
    drain();
    phase("loads after the store installed the entry with D = 1");
    for (int repeat_index = 0; repeat_index < 6; repeat_index++) begin
      for (int core = 0; core < NumCores; core++) begin
        void'(push(core, repeat_index % 2, sv39.piece_va(page, piece), ACC_LOAD, sv39.ctx));
      end
    end
    drain();
    phase("fence, then only the new page");
    fence_and_wait(NumCores - 1, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, page.va, 1'b1,
                                            sv39.ctx.satp_asid), fence);
    for (int core = 0; core < NumCores; core++) begin
      void'(probe(core, page, ACC_LOAD, piece, "load after the fence", 0));
      void'(probe(core, page, ACC_STORE, piece, "store after the fence", 1));
    end
    drain();
  end
endtask

// S4: two cores, one ASID, different page tables, private IDs
task automatic test_s4_private_ids();
  sys_space first;
  sys_space second;
  sys_space guest_first;
  sys_space guest_second;
  alp_page_pool guest_pool_first;
  alp_page_pool guest_pool_second;
  vaddr_t vas[$];
  if (NumCores < 2) begin
    phase("needs two cores, nothing to test");
    return;
  end
  start_test();
  first = new_single(AtpSv39, asid_t'(16'h0077));
  second = new_single(AtpSv39, asid_t'(16'h0077));
  guest_pool_first = new(GuestTableFirst, GuestTablePages);
  guest_pool_second = new(GuestTableFirst, GuestTablePages);
  guest_first = new_guest(AtpSv39, asid_t'(16'h0077), AtpSv39, vmid_t'(14'h009),
                          guest_pool_first);
  guest_second = new_guest(AtpSv39, asid_t'(16'h0077), AtpSv39, vmid_t'(14'h009),
                           guest_pool_second);
  for (int i = 0; i < 64; i++) vas.push_back(vaddr_t'(64'h1000_0000) + vaddr_t'(i) * 64'h1000);
  foreach (vas[i]) begin
    void'(first.map(vas[i], SIZE_4K, alp_pte_flags("VRWXAD"), host_page(SIZE_4K)));
    void'(second.map(vas[i], SIZE_4K, alp_pte_flags("VRWXAD"), host_page(SIZE_4K)));
    void'(guest_first.map(vas[i], SIZE_4K, alp_pte_flags("VRWXAD"), host_page(SIZE_4K)));
    void'(guest_second.map(vas[i], SIZE_4K, alp_pte_flags("VRWXAD"), host_page(SIZE_4K)));
  end
  void'(first.map(vaddr_t'(64'h2000_0000), SIZE_2M, alp_pte_flags("VRWXAD"), host_page(SIZE_2M)));
  void'(second.map(vaddr_t'(64'h2000_0000), SIZE_2M, alp_pte_flags("VRWXAD"), host_page(SIZE_2M)));
  void'(first.map(vaddr_t'(64'h4000_0000), SIZE_1G, alp_pte_flags("VRWXAD"), host_page(SIZE_1G)));
  void'(second.map(vaddr_t'(64'h4000_0000), SIZE_1G, alp_pte_flags("VRWXAD"), host_page(SIZE_1G)));
  phase($sformatf("guest tables share guest-physical roots %h and %h, G-stage roots %h and %h",
                  guest_first.ctx.vsatp_ppn, guest_second.ctx.vsatp_ppn,
                  guest_first.ctx.hgatp_ppn, guest_second.ctx.hgatp_ppn));
  scoreboard.forget_history();
  for (int pass = 0; pass < 3; pass++) begin
    sys_space single_spaces[2] = '{first, second};
    sys_space guest_spaces[2] = '{guest_first, guest_second};
    phase($sformatf("pass %0d: every core looks up the same addresses in its own tables", pass));
    for (int k = 0; k < first.pages.size(); k++) begin
      for (int core = 0; core < NumCores; core++) begin
        sys_space single_space = single_spaces[core % 2];
        sys_space guest_space = guest_spaces[core % 2];
        int index = (pass == 1) ? (first.pages.size() - 1 - k) : k;
        void'(probe(core, single_space.pages[index], ACC_LOAD, -1, "own single-stage table",
                    k % 2));
        if (index < guest_space.pages.size()) begin
          void'(probe(core, guest_space.pages[index], (k % 3 == 0) ? ACC_FETCH : ACC_LOAD, -1,
                      "own guest tables", (k + 1) % 2));
        end
      end
    end
    drain();
  end
endtask

// S6: a Svadu store to a page it may not write leaves D clear
task automatic test_s6_cow_store();
  sys_space sv39;
  sys_space two;
  sys_page read_only;
  sys_page user_page;
  sys_page g_read_only;
  sys_page vs_read_only;
  paddr_t watch[$];
  ref_word_t original[$];
  string names[$];
  start_test();
  sv39 = new_single(AtpSv39, asid_t'(16'h0081));
  two = new_guest(AtpSv39, asid_t'(16'h0082), AtpSv39, vmid_t'(14'h00C));
  read_only = sv39.map(vaddr_t'(64'h3000_0000), SIZE_4K, alp_pte_flags("VRA"), host_page(SIZE_4K));
  user_page = sv39.map(vaddr_t'(64'h3000_1000), SIZE_4K, alp_pte_flags("VRWUA"),
                       host_page(SIZE_4K));
  g_read_only = two.map(vaddr_t'(64'h3000_0000), SIZE_4K, alp_pte_flags("VRWAD"),
                        host_page(SIZE_4K), SIZE_4K, alp_pte_flags("VRXUA"));
  vs_read_only = two.map(vaddr_t'(64'h3000_1000), SIZE_4K, alp_pte_flags("VRA"),
                         host_page(SIZE_4K), SIZE_4K, alp_pte_flags("VRWXUA"));
  watch.push_back(sv39.vs.pte_addr(read_only.va, 0));
  names.push_back("single-stage W = 0 leaf");
  watch.push_back(sv39.vs.pte_addr(user_page.va, 0));
  names.push_back("single-stage user leaf");
  watch.push_back(two.g.pte_addr(g_read_only.gpa, 0));
  names.push_back("G-stage W = 0 leaf");
  watch.push_back(two.vs.host_addr(two.vs.pte_addr(vs_read_only.va, 0)));
  names.push_back("VS-stage W = 0 leaf");
  watch.push_back(two.g.pte_addr(vs_read_only.gpa, 0));
  names.push_back("G-stage leaf under the VS W = 0 page");
  foreach (watch[i]) original.push_back(mem.read64(watch[i]));
  scoreboard.forget_history();
  for (int pass = 0; pass < 2; pass++) begin
    sys_page targets[$] = '{read_only, user_page, g_read_only, vs_read_only};
    phase($sformatf("pass %0d: stores and AMOs to pages they may not write, loads beside them",
                    pass));
    foreach (targets[i]) begin
      sys_lookup store = probe(0, targets[i], ACC_STORE, 0, "store without permission");
      sys_lookup amo = probe((NumCores > 1) ? 1 : 0, targets[i], ACC_AMO, 0, "AMO without permission",
                             1);
      void'(probe((NumCores > 2) ? 2 : 0, targets[i], ACC_LOAD, 0, "load beside the store", 1));
    end
    drain();
  end
  foreach (watch[i]) begin
    ref_word_t after = mem.read64(watch[i]);
    pte_t pte = after;
    check(after == original[i], $sformatf("%s at %h changed from %h to %h", names[i], watch[i],
                                        original[i], after));
    check(!pte.d, $sformatf("%s at %h has D set", names[i], watch[i]));
    check(updates_of(watch[i]) == 0, $sformatf("%s at %h received %0d AtomicCompares", names[i],
                                               watch[i], updates_of(watch[i])));
  end
endtask

// S3 variant: a larger entry installed over smaller pieces of the same range
// Before the fence or command both translations are allowed, a mix of the two never.
task automatic test_s3_superpage_over_pieces();
  sys_space sv39;
  sys_space bare;
  sys_page tag_page;
  sys_page others[$];
  ppn_t tag_host;
  int cached[$] = '{3, 40, 77, 200, 301, 450};
  int fresh[$] = '{11, 120, 333, 500};
  sys_fence fence;
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  sv39 = new_single(AtpSv39, asid_t'(16'h0065));
  bare = new_machine();

  // Old and new attributes differ in every field both ways
  tag_host = host_page(SIZE_2M);
  fracture_with(tag_host, alp_tag_attr(TAG_SYNC, GRANULE_32, 1'b0));
  for (int i = 0; i < 2 * Cfg.TagCacheEntries; i++) begin
    int unsigned offset = (1000 + i) * PagesPer2M;
    ppn_t other = DataFirst + ppn_t'(offset);
    tags.set_region(region_of(other), alp_tag_attr(TAG_STORE_ONLY, GRANULE_64, 1'b1));
    others.push_back(bare_page(bare, other, SIZE_4K));
  end
  enable_tags();
  tag_page = sv39.map(vaddr_t'(64'h5000_0000), SIZE_2M, alp_pte_flags("VRWXAD"), tag_host);
  scoreboard.forget_history();

  phase("4 KiB pieces of a 2 MiB page over a non-uniform region, from core 0");
  load_pieces(0, tag_page, cached, 1'b1, "piece");
  drain();
  phase("the region becomes uniform, no command yet; other regions push it out of the tag cache");
  stamp();
  tags.set_region(region_of(tag_host), alp_tag_attr(TAG_ASYNC, GRANULE_16, 1'b1));
  foreach (others[i]) void'(push(0, int'(i % 2), others[i].va, ACC_LOAD, bare.ctx));
  drain();
  over_pieces(tag_page, cached, fresh);
  command_and_wait(tag_host, 64'(PagesPer2M), "region command");
  for (int core = 0; core < NumCores; core++) load_pieces(core, tag_page, cached, 1'b1, "settled");
  drain();

  phase("pieces again, then tagging is switched off without a command");
  stamp();
  fracture_with(tag_host, alp_tag_attr(TAG_SYNC, GRANULE_32, 1'b0));
  command_and_wait(tag_host, 64'(PagesPer2M), "region command");
  load_pieces(0, tag_page, cached, 1'b1, "piece");
  drain();
  set_ctrl_reg(1'b0, 1'b1);
  over_pieces(tag_page, cached, fresh);
  command_and_wait(ppn_t'(0), 64'hFFF_FFFF_FFFF, "full range");
  for (int core = 0; core < NumCores; core++) load_pieces(core, tag_page, cached, 1'b1, "settled");
  drain();
endtask

// Give every page of a region one descriptor value
function automatic void fracture_with(ppn_t first_page, tag_attr_t attr);
  for (int k = 0; k < PagesPer2M; k++) tags.set_page(first_page + ppn_t'(k), attr);
endfunction

// Fresh pieces fill whole while cached pieces remain in the slice, then the
// cached pieces from cores whose L1s hold nothing of the page
task automatic over_pieces(sys_page page, int cached[$], int fresh[$]);
  int last = (NumCores > 1) ? NumCores - 1 : 0;
  load_pieces(last, page, fresh, 1'b0, "fresh piece");
  drain();
  for (int core = 1; core < NumCores; core++) begin
    load_pieces(core, page, cached, 1'b0, "cached piece from the slice");
    drain();
  end
  for (int round = 0; round < 2; round++) begin
    for (int core = 0; core < NumCores; core++) begin
      load_pieces(core, page, cached, 1'b0, "cached piece");
      load_pieces(core, page, fresh, 1'b0, "fresh piece");
    end
    drain();
  end
endtask
