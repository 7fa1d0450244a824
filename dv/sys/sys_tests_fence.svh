// Fence tests

// Random bit
function automatic bit coin();
  return $urandom_range(1, 0) == 1;
endfunction

// Stamp testbench writes of memory with the current cycle
function automatic void stamp();
  scoreboard.tracker.now = cycle;
endfunction

// Flag letters of a random leaf, always readable and with A and D set
function automatic pte_t random_leaf(bit user = 1'b0);
  pte_t flags;
  case ($urandom_range(3, 0))
    0: flags = alp_pte_flags("VRAD");
    1: flags = alp_pte_flags("VRWAD");
    2: flags = alp_pte_flags("VRXAD");
    default: flags = alp_pte_flags("VRWXAD");
  endcase
  flags.u = user;
  return flags;
endfunction

// Spaces and pages of the fence tests
// Every regime, every page size and two ASIDs. Global pages sit where no
// other single-stage space maps anything, as the ISA requires of software.
function automatic void build_fence_world(ref sys_page pages[$]);
  sys_space bare = new_machine();
  sys_space sv39 = new_single(AtpSv39, asid_t'(16'h0011));
  sys_space sv48 = new_single(AtpSv48, asid_t'(16'h0022));
  sys_space two = new_guest(AtpSv39, asid_t'(16'h0011), AtpSv39, vmid_t'(14'h005));
  sys_space gonly = new_guest(AtpBare, '0, AtpSv48, vmid_t'(14'h006));
  pte_t global_leaf = alp_pte_flags("VRWXGAD");
  for (int i = 0; i < 4; i++) begin
    pages.push_back(sv39.map(vaddr_t'(64'h0000_0040_0000 + i * 64'h1000), SIZE_4K,
                             random_leaf(), host_page(SIZE_4K)));
  end
  pages.push_back(sv39.map(vaddr_t'(64'h0000_0080_0000), SIZE_64K, random_leaf(),
                           host_page(SIZE_64K)));
  pages.push_back(sv39.map(vaddr_t'(64'h0000_0120_0000), SIZE_2M, random_leaf(),
                           host_page(SIZE_2M)));
  pages.push_back(sv39.map(vaddr_t'(64'h0000_0000_8000_0000), SIZE_1G,
                           random_leaf(), host_page(SIZE_1G)));
  pages.push_back(sv48.map(vaddr_t'(64'hFFFF_8000_0040_0000), SIZE_4K, random_leaf(),
                           host_page(SIZE_4K)));
  pages.push_back(sv48.map(vaddr_t'(64'h0000_7000_0040_1000), SIZE_4K, global_leaf,
                           host_page(SIZE_4K)));
  pages.push_back(sv48.map(vaddr_t'(64'h0000_6000_0040_0000), SIZE_2M, global_leaf,
                           host_page(SIZE_2M)));
  pages.push_back(sv48.map(vaddr_t'(64'h0000_0000_0040_2000), SIZE_4K, random_leaf(),
                           host_page(SIZE_4K)));
  for (int i = 0; i < 3; i++) begin
    pages.push_back(two.map(vaddr_t'(64'h0000_0040_0000 + i * 64'h1000), SIZE_4K, random_leaf(),
                            host_page(SIZE_4K), SIZE_4K));
  end
  pages.push_back(two.map(vaddr_t'(64'h0000_0200_0000), SIZE_2M, random_leaf(),
                          host_page(SIZE_2M), SIZE_2M));
  pages.push_back(two.map(vaddr_t'(64'h0000_0300_0000), SIZE_4K, random_leaf(),
                          host_page(SIZE_2M), SIZE_2M));
  pages.push_back(gonly.map(vaddr_t'(64'h0000_0010_0000), SIZE_4K,
                            alp_pte_flags("VRWXUAD"), host_page(SIZE_4K)));
  pages.push_back(gonly.map(vaddr_t'(64'h0000_0060_0000), SIZE_2M,
                            alp_pte_flags("VRWXUAD"), host_page(SIZE_2M)));
  pages.push_back(bare_page(bare, host_page(SIZE_4K), SIZE_4K));
endfunction

// Change one page in memory and return the fence that covers the change
// G-stage pages change their G leaf half of the time, which only an
// HFENCE.GVMA settles. Global pages are only moved, never made to fault,
// because the tracker takes an ASID fence to settle a global leaf whose old
// translation faults.
function automatic fence_req_t mutate_page(sys_page page, output string what);
  sys_space space = spaces[page.space];
  fence_req_t fence;
  pte_t flags = page.flags;
  int action = flags.g ? 0 : $urandom_range(3, 0);
  bit g_change = page.has_g && (space.regime == REGIME_GONLY || $urandom_range(1, 0) == 1);
  bit use_addr = $urandom_range(3, 0) != 0;
  stamp();
  if (!g_change) begin
    ppn_t ppn = page.ppn;
    case (action)
      0: begin
        if (space.regime == REGIME_TWO) flags.w = !flags.w;
        else ppn = host_page(page.size);
        what = "remap";
      end
      1: begin
        flags.w = !flags.w;
        if (flags.w) flags.r = 1'b1;
        what = "flip W";
      end
      2: begin
        flags.x = !flags.x;
        if (!flags.x) flags.r = 1'b1;
        what = "flip X";
      end
      default: begin
        flags.v = !flags.v;
        what = flags.v ? "make valid" : "make invalid";
      end
    endcase
    space.set_leaf(page, ppn, flags);
    if (space.regime == REGIME_SINGLE) begin
      fence = make_fence(FENCE_SFENCE_VMA, coin(), use_addr, space.piece_va(page), coin(),
                         space.ctx.satp_asid);
    end else begin
      fence = make_fence(FENCE_HFENCE_VVMA, coin(), use_addr, space.piece_va(page), coin(),
                         space.ctx.vsatp_asid, 1'b1, space.ctx.hgatp_vmid);
    end
  end else begin
    pte_t g_flags = page.g_flags;
    ppn_t host = page.host;
    vaddr_t gpa = page.gpa + vaddr_t'($urandom_range(4095, 0));
    if (action < 2) begin
      host = host_page(page.g_size);
      what = "remap G leaf";
    end else if (action == 2) begin
      g_flags.w = !g_flags.w;
      what = "flip G W";
    end else begin
      g_flags.v = !g_flags.v;
      what = g_flags.v ? "make G leaf valid" : "make G leaf invalid";
    end
    space.set_g_leaf(page, host, g_flags);
    fence = make_fence(FENCE_HFENCE_GVMA, coin(), use_addr, gpa, 1'b0, '0, coin(),
                       space.ctx.hgatp_vmid);
  end
  what = $sformatf("%s of %s page %h", what, space.name, page.va);
  return fence;
endfunction

// A fence that need not cover anything in particular
function automatic fence_req_t random_fence(sys_page pages[$]);
  sys_page page = pages[$urandom_range(pages.size() - 1, 0)];
  sys_space space = spaces[page.space];
  fence_op_e kind = fence_op_e'($urandom_range(2, 0));
  return make_fence(kind, coin(), coin(),
                    (kind == FENCE_HFENCE_GVMA && page.has_g) ? page.gpa : space.piece_va(page),
                    coin(), coin() ? asid_t'(16'h0011) : asid_t'(16'h0022), coin(),
                    vmid_t'($urandom_range(6, 5)));
endfunction

// Look up a changed page from every core a fence reaches
function automatic void probe_after(sys_fence fence, sys_page page);
  for (int core = 0; core < NumCores; core++) begin
    if (!fence.req.global_op && core != fence.core) continue;
    void'(push(core, $urandom_range(1, 0), spaces[page.space].piece_va(page), ACC_LOAD,
               spaces[page.space].ctx));
    void'(push(core, ItlbPort, spaces[page.space].piece_va(page), ACC_FETCH,
               spaces[page.space].ctx));
  end
endfunction

// Global fences without operands, after which every page must read as it is
task automatic flush_everything(int core);
  sys_fence fences[$];
  fences.push_back(send_fence(core, make_fence(FENCE_SFENCE_VMA, 1'b1)));
  fences.push_back(send_fence(core, make_fence(FENCE_HFENCE_VVMA, 1'b1, 1'b0, '0, 1'b0, '0, 1'b1,
                                               vmid_t'(14'h005))));
  fences.push_back(send_fence(core, make_fence(FENCE_HFENCE_GVMA, 1'b1)));
  fences.push_back(send_fence(core, make_fence(FENCE_INVAL_IR, 1'b0)));
  foreach (fences[i]) wait_fence(fences[i]);
endtask

// Strict lookups of every page from every core
task automatic probe_all(sys_page pages[$], string label);
  for (int core = 0; core < NumCores; core++) begin
    foreach (pages[i]) begin
      void'(probe(core, pages[i], ACC_LOAD, -1, label, int'(i % 2)));
      if (i % 3 == 0) void'(probe(core, pages[i], ACC_FETCH, -1, label));
    end
  end
endtask

// Every fence kind racing random lookups and PTE changes from every core
task automatic test_fence_random();
  sys_page pages[$];
  int rounds;
  int svinval_rounds = 0;
  int changes = 0;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 80;
  start_test();
  if ($test$plusargs("shared_ids")) set_ctrl_reg(1'b0, 1'b1);
  build_fence_world(pages);
  scoreboard.forget_history();
  traffic_all(pages);
  traffic_depth = 1;
  traffic_on = 1;
  phase($sformatf("%0d rounds of changes and fences over %0d pages", rounds, pages.size()));
  for (int round = 0; round < rounds; round++) begin
    int core = $urandom_range(NumCores - 1, 0);
    int draw = $urandom_range(9, 0);
    wait_cycles($urandom_range(80, 5));
    if (draw < 5) begin
      // One change and the fence that covers it, probed after the acknowledgment
      sys_page page;
      string what;
      fence_req_t req;
      sys_fence fence;
      page = pages[$urandom_range(pages.size() - 2, 0)];
      req = mutate_page(page, what);
      fence = send_fence(core, req);
      changes++;
      phase($sformatf("round %0d: %s, core %0d sends %s", round, what, core,
                      fence_string(req)));
      if (draw < 3) begin
        wait_fence(fence);
        probe_after(fence, page);
      end
    end else if (draw < 7) begin
      // Svinval: several changes and invalidations, then the barrier
      sys_fence fences[$];
      sys_page changed[$];
      int count = $urandom_range(3, 1);
      for (int i = 0; i < count; i++) begin
        sys_page page;
        string what;
        fence_req_t req;
        page = pages[$urandom_range(pages.size() - 2, 0)];
        req = mutate_page(page, what);
        changed.push_back(page);
        fences.push_back(send_fence(core, req));
        changes++;
        phase($sformatf("round %0d: %s, core %0d sends %s without waiting", round, what, core,
                        fence_string(req)));
        @(posedge clk);
      end
      fences.push_back(send_fence(core, make_fence(FENCE_INVAL_IR, 1'b0)));
      wait_fence(fences[fences.size()-1]);
      foreach (fences[i]) begin
        check(fences[i].acked, $sformatf("core %0d barrier acknowledged before fence %0d", core,
                                         fences[i].req.id));
        if (fences[i].acked && fences[i].ack_cycle > fences[fences.size()-1].ack_cycle) begin
          check(0, $sformatf("core %0d fence %0d acknowledged after its barrier", core,
                             fences[i].req.id));
        end
      end
      foreach (changed[i]) probe_after(fences[i], changed[i]);
      svinval_rounds++;
    end else if (draw < 9) begin
      // A fence that covers nothing the test changed, or a lone barrier
      fence_req_t req;
      req = (draw == 7) ? random_fence(pages) : make_fence(FENCE_INVAL_IR, 1'b0);
      void'(send_fence(core, req));
      phase($sformatf("round %0d: core %0d sends %s", round, core, fence_string(req)));
    end else begin
      // Everything from one core, then strict lookups everywhere
      // Strict lookups hold only while nothing changes, so traffic pauses for them
      phase($sformatf("round %0d: core %0d flushes everything", round, core));
      flush_everything(core);
      traffic_on = 0;
      probe_all(pages, "after a full flush");
      drain();
      traffic_on = 1;
    end
  end
  phase("last full flush and strict lookups of every page from every core");
  drain_fences();
  flush_everything(0);
  traffic_on = 0;
  probe_all(pages, "final");
  drain();
  drain_fences();
  phase($sformatf("%0d changes, %0d Svinval groups, %0d fences acknowledged", changes,
                  svinval_rounds, fences_acked));
  check(scoreboard.strict_answers > 0, "no strict lookup was answered");
  check(fences_acked >= rounds / 2, $sformatf("only %0d fences acknowledged", fences_acked));
endtask
