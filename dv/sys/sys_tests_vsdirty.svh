// VS-stage dirty updates of two-stage stores

// Memory and check-port traffic seen while a case runs
typedef enum int {
  TRAFFIC_READ,
  TRAFFIC_ATOMIC,
  TRAFFIC_CHECK
} traffic_kind_e;

typedef struct {
  longint cycle;
  traffic_kind_e kind;
  chk_kind_e check;
  paddr_t addr;
} traffic_event_t;

traffic_event_t traffic_log[$];
bit traffic_logging;

// Log PTE reads, AtomicCompares and checks in the order they are accepted
always @(posedge clk) begin
  if (rst_n && traffic_logging) begin
    if (harness.chk_req_valid && harness.chk_req_ready) begin
      traffic_log.push_back('{cycle, TRAFFIC_CHECK, harness.chk_req.kind,
                              {harness.chk_req.paddr[PaWidth-1:3], 3'b000}});
    end
    if (harness.axi_ar_valid && harness.axi_ar_ready) begin
      traffic_log.push_back('{cycle, TRAFFIC_READ, CHK_PTE_READ,
                              {harness.axi_ar.addr[PaWidth-1:3], 3'b000}});
    end
    if (harness.axi_aw_valid && harness.axi_aw_ready) begin
      traffic_log.push_back('{cycle, TRAFFIC_ATOMIC, CHK_PTE_UPDATE,
                              {harness.axi_aw.addr[PaWidth-1:3], 3'b000}});
    end
  end
end

function automatic string traffic_name(traffic_event_t event_item);
  case (event_item.kind)
    TRAFFIC_READ: return "read";
    TRAFFIC_ATOMIC: return "AtomicCompare";
    default: return $sformatf("check of kind %0d", event_item.check);
  endcase
endfunction

// Cycle of the first logged event of a kind at an address, -1 if none
function automatic longint first_traffic(traffic_kind_e kind, paddr_t addr, int check_kind = -1);
  foreach (traffic_log[i]) begin
    if (traffic_log[i].kind == kind && traffic_log[i].addr == addr &&
        (check_kind < 0 || int'(traffic_log[i].check) == check_kind)) begin
      return traffic_log[i].cycle;
    end
  end
  return -1;
endfunction

// First logged event of any kind at an address, -1 if none
function automatic longint first_touch(paddr_t addr);
  foreach (traffic_log[i]) if (traffic_log[i].addr == addr) return traffic_log[i].cycle;
  return -1;
endfunction

// Addresses of the logged events of a kind, in order
function automatic void traffic_addrs(traffic_kind_e kind, int check_kind, ref paddr_t addrs[$]);
  addrs.delete();
  foreach (traffic_log[i]) begin
    if (traffic_log[i].kind == kind &&
        (check_kind < 0 || int'(traffic_log[i].check) == check_kind)) begin
      addrs.push_back(traffic_log[i].addr);
    end
  end
endfunction

function automatic string addr_list(paddr_t addrs[$]);
  string text = "";
  foreach (addrs[i]) text = {text, (i == 0) ? "" : " ", $sformatf("%h", addrs[i])};
  return (text == "") ? "none" : text;
endfunction

// Print the logged events at the two leaves of a case
function automatic void show_leaf_traffic(string name, paddr_t vs_leaf, paddr_t g_leaf);
  foreach (traffic_log[i]) begin
    if (traffic_log[i].addr == vs_leaf || traffic_log[i].addr == g_leaf) begin
      phase($sformatf("%s:   [%0d] %s of the %s leaf %h", name, traffic_log[i].cycle,
                      traffic_name(traffic_log[i]), (traffic_log[i].addr == vs_leaf) ? "VS" :
                      "final G", traffic_log[i].addr));
    end
  end
endfunction

// Start logging the traffic of a case
function automatic void dirty_begin();
  traffic_log.delete();
  traffic_logging = 1;
  scoreboard.forget_history();
endfunction

// Wait for the case's lookups and stop logging its traffic
task automatic dirty_finish(string name);
  finish_case(name);
  traffic_logging = 0;
endtask

// Check a PTE in memory against the value the specification leaves there
function automatic void check_pte(string name, string what, paddr_t addr, pte_t want);
  pte_t seen = mem.read64(addr);
  phase($sformatf("%s: %s at %h reads %h, expected %h%s", name, what, addr, seen, want,
                  (seen == want) ? "" : " WRONG"));
  check(seen == want, $sformatf("%s: %s at %h reads %h, expected %h (D %0b, expected %0b)", name,
                                what, addr, seen, want, seen.d, want.d));
endfunction

// Check the AtomicCompares and PTE update checks of a case
// The updates are those of the model, in order. A refused update adds its
// check, and its AtomicCompare where the subordinate answers it with an error.
function automatic void check_update_traffic(string name, alp_ad_update_t updates[$],
                                             paddr_t refused = '0, bit refused_issued = 1'b0);
  paddr_t want_atomics[$];
  paddr_t want_checks[$];
  paddr_t seen_atomics[$];
  paddr_t seen_checks[$];
  paddr_t unique_checks[$];
  paddr_t unique_atomics[$];
  if (refused != '0) begin
    want_checks.push_back(refused);
    if (refused_issued) want_atomics.push_back(refused);
  end
  foreach (updates[i]) begin
    want_checks.push_back(updates[i].addr);
    want_atomics.push_back(updates[i].addr);
  end
  traffic_addrs(TRAFFIC_ATOMIC, -1, seen_atomics);
  traffic_addrs(TRAFFIC_CHECK, CHK_PTE_UPDATE, seen_checks);

  // Repeated refused attempts count once
  foreach (seen_atomics[i]) begin
    if (!(i > 0 && seen_atomics[i] == refused && seen_atomics[i-1] == refused)) begin
      unique_atomics.push_back(seen_atomics[i]);
    end
  end
  foreach (seen_checks[i]) begin
    if (!(i > 0 && seen_checks[i] == refused && seen_checks[i-1] == refused)) begin
      unique_checks.push_back(seen_checks[i]);
    end
  end
  phase($sformatf("%s: update checks %s, expected %s", name, addr_list(seen_checks),
                  addr_list(want_checks)));
  phase($sformatf("%s: AtomicCompares %s, expected %s", name, addr_list(seen_atomics),
                  addr_list(want_atomics)));
  check(unique_checks == want_checks, $sformatf(
        "%s: PTE update checks at %s, expected %s", name, addr_list(seen_checks),
        addr_list(want_checks)));
  check(unique_atomics == want_atomics, $sformatf(
        "%s: AtomicCompares at %s, expected %s", name, addr_list(seen_atomics),
        addr_list(want_atomics)));
endfunction

// Two-stage space of a VU-mode guest with Svadu on in both stages
function automatic sys_space new_dirty_guest(asid_t asid, vmid_t vmid,
                                             pte_t table_flags = alp_pte_flags("VRWUAD"));
  sys_space space = new_guest(AtpSv39, asid, AtpSv39, vmid, null, table_flags);
  space.ctx.priv = PRIV_U;
  return space;
endfunction

// Store or AMO whose D-only update of the VS leaf is refused
task automatic refused_d_case(sys_space space, ref vaddr_t next_va, input refusal_e kind,
                              input pte_t g_flags, input access_e access, input int core,
                              input int port, input string what);
  sys_page page = space.map(next_va, SIZE_4K, alp_pte_flags("VRWXUA"), host_page(SIZE_4K), SIZE_4K,
                            g_flags);
  paddr_t vs_leaf = space.vs.host_addr(space.vs.pte_addr(page.va, 0));
  paddr_t g_leaf = space.g.pte_addr(page.gpa, 0);
  pte_t vs_clean = mem.read64(vs_leaf);
  pte_t g_clean = mem.read64(g_leaf);
  vaddr_t va = page.va + vaddr_t'(64'ha20);
  string name = $sformatf("%s, VS D update refused by %s", what, refusal_name(kind));
  alp_ad_update_t updates[$];
  bit issued = !(kind inside {REFUSE_CHECK_DENY, REFUSE_CHECK_ATOMIC});
  next_va += vaddr_t'(64'h1000);

  phase($sformatf("%s: VS leaf %h = %h, final G leaf %h = %h, core %0d port %0d", name, vs_leaf,
                  vs_clean, g_leaf, g_clean, core, port));
  refuse_update(kind, vs_leaf);
  dirty_begin();
  case_send(core, port, va, access, space.ctx, spec_answer(va, CAUSE_STORE_ACCESS),
             $sformatf("%s of %h", access_name(access), va), updates);
  dirty_finish(name);
  show_leaf_traffic(name, vs_leaf, g_leaf);
  check(refusals_met(vs_leaf) > 0,
        $sformatf("%s: the VS leaf at %h met no refused update, so the case did not run", name,
                  vs_leaf));
  clear_refusals();

  // Nothing reaches the final G leaf once the store has faulted
  check_pte(name, "VS leaf", vs_leaf, vs_clean);
  check_pte(name, "final G leaf", g_leaf, g_clean);
  check_update_traffic(name, updates, vs_leaf, issued);
  check(first_traffic(TRAFFIC_CHECK, g_leaf, CHK_PTE_UPDATE) < 0,
        $sformatf("%s: PTE update check of the final G leaf at %h", name, g_leaf));
  check(first_traffic(TRAFFIC_ATOMIC, g_leaf) < 0,
        $sformatf("%s: AtomicCompare of the final G leaf at %h", name, g_leaf));
endtask

// Store whose D-only update of the VS leaf is an implicit write into a G page without W
task automatic table_read_only_case(sys_space space, ref vaddr_t next_va, input pte_t g_flags,
                                    input int core, input string what);
  sys_page page = space.map(next_va, SIZE_4K, alp_pte_flags("VRWXUA"), host_page(SIZE_4K), SIZE_4K,
                            g_flags);
  vaddr_t pte_gpa = vaddr_t'(space.vs.pte_addr(page.va, 0));
  paddr_t vs_leaf = space.vs.host_addr(space.vs.pte_addr(page.va, 0));
  paddr_t g_leaf = space.g.pte_addr(page.gpa, 0);
  pte_t vs_clean = mem.read64(vs_leaf);
  pte_t g_clean = mem.read64(g_leaf);
  vaddr_t va = page.va + vaddr_t'(64'h7b0);
  string name = $sformatf("%s, VS tables mapped without W", what);
  alp_ad_update_t updates[$];
  next_va += vaddr_t'(64'h1000);

  phase($sformatf("%s: VS leaf %h (guest-physical %h) = %h, final G leaf %h = %h", name,
                  vs_leaf, pte_gpa, vs_clean, g_leaf, g_clean));
  dirty_begin();
  case_send(core, 0, va, ACC_STORE, space.ctx, spec_answer(va, CAUSE_STORE_GUEST, pte_gpa, 1'b1),
             $sformatf("store to %h", va), updates);
  dirty_finish(name);
  show_leaf_traffic(name, vs_leaf, g_leaf);
  check_pte(name, "VS leaf", vs_leaf, vs_clean);
  check_pte(name, "final G leaf", g_leaf, g_clean);
  check_update_traffic(name, updates);
endtask

// The four refusals of a D-only VS update, on the check port and at the subordinate
function automatic void refusal_kinds(ref refusal_e kinds[$]);
  kinds = '{REFUSE_CHECK_DENY, REFUSE_CHECK_ATOMIC, REFUSE_SLVERR_R, REFUSE_SLVERR_B,
            REFUSE_DECERR_R, REFUSE_DECERR_B};
endfunction

// Refused VS D update under a final G leaf that allows the store and has D clear
task automatic test_vsdirty_refused_d();
  sys_space space;
  refusal_e kinds[$];
  vaddr_t next_va = vaddr_t'(64'h19_9b20_6000);
  int core = 2 % NumCores;
  start_test();
  case_count = 0;
  case_failures = 0;
  refusal_kinds(kinds);
  space = new_dirty_guest(asid_t'(16'h0004), vmid_t'(14'h009));
  foreach (kinds[k]) begin
    refused_d_case(space, next_va, kinds[k], alp_pte_flags("VRWXUA"), ACC_AMO, core, 1,
                   "AMO, final G leaf with W and D clear");
    refused_d_case(space, next_va, kinds[k], alp_pte_flags("VRWXUA"), ACC_STORE, core, 0,
                   "store, final G leaf with W and D clear");
  end
  phase($sformatf("%0d cases, %0d with a wrong answer", case_count, case_failures));
endtask

// Refused or faulting VS D update under a final G leaf without W
task automatic test_vsdirty_refused_d_gro();
  sys_space space;
  sys_space read_only_tables;
  refusal_e kinds[$];
  vaddr_t next_va = vaddr_t'(64'h3f_0970_5000);
  start_test();
  case_count = 0;
  case_failures = 0;
  refusal_kinds(kinds);
  space = new_dirty_guest(asid_t'(16'h0001), vmid_t'(14'h03C));
  foreach (kinds[k]) begin
    refused_d_case(space, next_va, kinds[k], alp_pte_flags("VRXUAD"), ACC_STORE, 0, 0,
                   "store, final G leaf without W");
  end

  // Guest page tables readable but not writable in the G stage
  read_only_tables = new_dirty_guest(asid_t'(16'h0002), vmid_t'(14'h03D),
                                     alp_pte_flags("VRUAD"));
  table_read_only_case(read_only_tables, next_va, alp_pte_flags("VRXUAD"), 0,
                       "store, final G leaf without W");
  table_read_only_case(read_only_tables, next_va, alp_pte_flags("VRWXUA"), 0,
                       "store, final G leaf with W and D clear");
  phase($sformatf("%0d cases, %0d with a wrong answer", case_count, case_failures));
endtask

// Two-stage store that sets D in the VS leaf, then in the final G leaf
task automatic dirty_order_case(sys_space space, ref vaddr_t next_va, input pte_t vs_flags,
                                input access_e access, input int core, input int port,
                                input string what);
  sys_page page = space.map(next_va, SIZE_4K, vs_flags, host_page(SIZE_4K), SIZE_4K,
                            alp_pte_flags("VRWXUA"));
  paddr_t vs_leaf = space.vs.host_addr(space.vs.pte_addr(page.va, 0));
  paddr_t g_leaf = space.g.pte_addr(page.gpa, 0);
  pte_t vs_clean = mem.read64(vs_leaf);
  pte_t g_clean = mem.read64(g_leaf);
  pte_t vs_dirty = vs_clean;
  pte_t g_dirty = g_clean;
  vaddr_t va = page.va + vaddr_t'(64'h318);
  alp_ad_update_t updates[$];
  longint vs_atomic;
  longint g_first;
  next_va += vaddr_t'(64'h1000);
  vs_dirty.a = 1'b1;
  vs_dirty.d = 1'b1;
  g_dirty.d = 1'b1;

  phase($sformatf("%s: VS leaf %h = %h, final G leaf %h = %h, core %0d port %0d", what, vs_leaf,
                  vs_clean, g_leaf, g_clean, core, port));
  dirty_begin();
  case_send(core, port, va, access, space.ctx, spec_answer(va, -1),
             $sformatf("%s of %h", access_name(access), va), updates);
  dirty_finish(what);
  show_leaf_traffic(what, vs_leaf, g_leaf);
  check_pte(what, "VS leaf", vs_leaf, vs_dirty);
  check_pte(what, "final G leaf", g_leaf, g_dirty);
  check_update_traffic(what, updates);

  // The VS update completes its AtomicCompare before the final G leaf is touched
  vs_atomic = first_traffic(TRAFFIC_ATOMIC, vs_leaf);
  g_first = first_touch(g_leaf);
  phase($sformatf("%s: VS AtomicCompare in cycle %0d, first access of the final G leaf in %0d",
                  what, vs_atomic, g_first));
  check(vs_atomic >= 0 && g_first > vs_atomic,
        $sformatf({"%s: the final G leaf at %h was accessed in cycle %0d, ",
                   "the VS leaf's AtomicCompare came in %0d"}, what, g_leaf, g_first, vs_atomic));
endtask

// VS D before the final G-stage translation, then D in the final G leaf
task automatic test_vsdirty_order();
  sys_space space;
  vaddr_t next_va = vaddr_t'(64'h19_9b30_0000);
  start_test();
  case_count = 0;
  case_failures = 0;
  space = new_dirty_guest(asid_t'(16'h0005), vmid_t'(14'h00A));
  dirty_order_case(space, next_va, alp_pte_flags("VRWXUA"), ACC_STORE, 0, 0,
                   "store, VS leaf with A set");
  dirty_order_case(space, next_va, alp_pte_flags("VRWXUA"), ACC_AMO, 1 % NumCores, 1,
                   "AMO, VS leaf with A set");
  dirty_order_case(space, next_va, alp_pte_flags("VRWXU"), ACC_STORE, 2 % NumCores, 0,
                   "store, VS leaf with A clear, A and D in one update");
  phase($sformatf("%0d cases, %0d with a wrong answer", case_count, case_failures));
endtask

// VS D set, then a guest-page fault on the final G leaf without W
task automatic test_vsdirty_g_readonly();
  sys_space space;
  vaddr_t next_va = vaddr_t'(64'h19_9b40_0000);
  access_e accesses[2] = '{ACC_STORE, ACC_AMO};
  start_test();
  case_count = 0;
  case_failures = 0;
  space = new_dirty_guest(asid_t'(16'h0006), vmid_t'(14'h00B));
  foreach (accesses[i]) begin
    sys_page page = space.map(next_va, SIZE_4K, alp_pte_flags("VRWXUA"), host_page(SIZE_4K),
                              SIZE_4K, alp_pte_flags("VRXUAD"));
    paddr_t vs_leaf = space.vs.host_addr(space.vs.pte_addr(page.va, 0));
    paddr_t g_leaf = space.g.pte_addr(page.gpa, 0);
    pte_t vs_clean = mem.read64(vs_leaf);
    pte_t g_clean = mem.read64(g_leaf);
    pte_t vs_dirty = vs_clean;
    vaddr_t va = page.va + vaddr_t'(64'h5b0);
    string name = $sformatf("%s, final G leaf without W", access_name(accesses[i]));
    alp_ad_update_t updates[$];
    next_va += vaddr_t'(64'h1000);
    vs_dirty.d = 1'b1;

    phase($sformatf("%s: VS leaf %h = %h, final G leaf %h = %h", name, vs_leaf, vs_clean, g_leaf,
                    g_clean));
    dirty_begin();
    case_send(i % NumCores, i, va, accesses[i], space.ctx,
               spec_answer(va, CAUSE_STORE_GUEST, page.gpa + vaddr_t'(64'h5b0)),
               $sformatf("%s of %h", access_name(accesses[i]), va), updates);
    dirty_finish(name);
    show_leaf_traffic(name, vs_leaf, g_leaf);
    check_pte(name, "VS leaf", vs_leaf, vs_dirty);
    check_pte(name, "final G leaf", g_leaf, g_clean);
    check_update_traffic(name, updates);
  end
  phase($sformatf("%0d cases, %0d with a wrong answer", case_count, case_failures));
endtask

// Load and store of one page on one walk, VS D update refused
task automatic test_vsdirty_shared_walk();
  sys_space space;
  vaddr_t next_va = vaddr_t'(64'h19_9b50_0000);
  refusal_e kinds[$];
  start_test();
  case_count = 0;
  case_failures = 0;
  refusal_kinds(kinds);
  space = new_dirty_guest(asid_t'(16'h0007), vmid_t'(14'h00C));
  foreach (kinds[k]) begin
    sys_page page = space.map(next_va, SIZE_4K, alp_pte_flags("VRWXUA"), host_page(SIZE_4K),
                              SIZE_4K, alp_pte_flags("VRWXU"));
    paddr_t vs_leaf = space.vs.host_addr(space.vs.pte_addr(page.va, 0));
    paddr_t g_leaf = space.g.pte_addr(page.gpa, 0);
    pte_t vs_clean = mem.read64(vs_leaf);
    pte_t g_clean = mem.read64(g_leaf);
    pte_t g_accessed = g_clean;
    vaddr_t store_va = page.va + vaddr_t'(64'h140);
    vaddr_t load_va = page.va + vaddr_t'(64'h9c8);
    string name = $sformatf("load and store, VS D update refused by %s", refusal_name(kinds[k]));
    int core = k % NumCores;
    alp_ad_update_t store_updates[$];
    alp_ad_update_t load_updates[$];
    paddr_t seen_checks[$];
    paddr_t seen_atomics[$];
    next_va += vaddr_t'(64'h1000);
    g_accessed.a = 1'b1;

    phase($sformatf("%s: VS leaf %h = %h, final G leaf %h = %h, core %0d", name, vs_leaf,
                    vs_clean, g_leaf, g_clean, core));
    refuse_update(kinds[k], vs_leaf);
    dirty_begin();
    case_send(core, 0, store_va, ACC_STORE, space.ctx, spec_answer(store_va, CAUSE_STORE_ACCESS),
               $sformatf("store to %h", store_va), store_updates);
    case_send(core, 1, load_va, ACC_LOAD, space.ctx, spec_answer(load_va, -1),
               $sformatf("load of %h", load_va), load_updates);
    dirty_finish(name);
    show_leaf_traffic(name, vs_leaf, g_leaf);
    check(refusals_met(vs_leaf) > 0,
          $sformatf("%s: the VS leaf at %h met no refused update, so the case did not run", name,
                    vs_leaf));
    clear_refusals();
    check_pte(name, "VS leaf", vs_leaf, vs_clean);
    check_pte(name, "final G leaf", g_leaf, g_accessed);

    // Only the VS D update and the G A update are checked or issued
    traffic_addrs(TRAFFIC_CHECK, CHK_PTE_UPDATE, seen_checks);
    traffic_addrs(TRAFFIC_ATOMIC, -1, seen_atomics);
    phase($sformatf("%s: update checks %s, AtomicCompares %s", name, addr_list(seen_checks),
                    addr_list(seen_atomics)));
    foreach (seen_checks[i]) begin
      check(seen_checks[i] == vs_leaf || seen_checks[i] == g_leaf,
            $sformatf("%s: PTE update check at %h", name, seen_checks[i]));
    end
    foreach (seen_atomics[i]) begin
      bit error_refusal = !(kinds[k] inside {REFUSE_CHECK_DENY, REFUSE_CHECK_ATOMIC});
      check(seen_atomics[i] == g_leaf || (seen_atomics[i] == vs_leaf && error_refusal),
            $sformatf("%s: AtomicCompare at %h", name, seen_atomics[i]));
    end
    check(load_updates.size() == 1 && load_updates[0].addr == g_leaf,
          $sformatf("%s: the model's load sets %0d PTEs, expected the A bit of the final G leaf",
                    name, load_updates.size()));
    check(first_traffic(TRAFFIC_ATOMIC, g_leaf) >= 0,
          $sformatf("%s: no AtomicCompare set A in the final G leaf", name));
  end
  phase($sformatf("%0d cases, %0d with a wrong answer", case_count, case_failures));
endtask

// Run one of the tests above by name
task automatic test_vsdirty(string name);
  case (name)
    "vsdirty_refused_d": test_vsdirty_refused_d();
    "vsdirty_refused_d_gro": test_vsdirty_refused_d_gro();
    "vsdirty_order": test_vsdirty_order();
    "vsdirty_g_readonly": test_vsdirty_g_readonly();
    "vsdirty_sum_merge": test_vsdirty_sum_merge();
    default: test_vsdirty_shared_walk();
  endcase
endtask

// Store walk that the VS leaf refuses, joined by a store with SUM that it allows
task automatic test_vsdirty_sum_merge();
  sys_space space;
  vaddr_t next_va = vaddr_t'(64'h19_9b60_0000);
  refusal_e kinds[$];
  start_test();
  case_count = 0;
  case_failures = 0;
  refusal_kinds(kinds);
  space = new_dirty_guest(asid_t'(16'h0008), vmid_t'(14'h00D));
  space.ctx.priv = PRIV_S;
  foreach (kinds[k]) begin
    sys_page page = space.map(next_va, SIZE_4K, alp_pte_flags("VRWXUA"), host_page(SIZE_4K),
                              SIZE_4K, alp_pte_flags("VRXUAD"));
    paddr_t vs_leaf = space.vs.host_addr(space.vs.pte_addr(page.va, 0));
    paddr_t g_leaf = space.g.pte_addr(page.gpa, 0);
    xlate_ctx_t sum_ctx = space.ctx;
    vaddr_t first_va = page.va + vaddr_t'(64'h140);
    vaddr_t second_va = page.va + vaddr_t'(64'h9c8);
    string name = $sformatf("stores without and with SUM, VS D update refused by %s",
                            refusal_name(kinds[k]));
    alp_ad_update_t updates[$];
    next_va += vaddr_t'(64'h1000);
    sum_ctx.vs_sum = 1'b1;
    refuse_update(kinds[k], vs_leaf);
    dirty_begin();
    case_send(0, 0, first_va, ACC_STORE, space.ctx, spec_answer(first_va, CAUSE_STORE_PAGE),
               "store without SUM", updates);
    wait_cycles(4);
    case_send(0, 1, second_va, ACC_STORE, sum_ctx, spec_answer(second_va, CAUSE_STORE_ACCESS),
               "store with SUM", updates);
    dirty_finish(name);
    show_leaf_traffic(name, vs_leaf, g_leaf);
    clear_refusals();
  end
  phase($sformatf("%0d cases, %0d with a wrong answer", case_count, case_failures));
endtask
