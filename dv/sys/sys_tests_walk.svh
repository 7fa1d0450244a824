// Walk order cases at the top level

// Ways in which the A/D update of one PTE is refused
typedef enum int {
  REFUSE_CHECK_DENY,
  REFUSE_CHECK_ATOMIC,
  REFUSE_SLVERR_R,
  REFUSE_SLVERR_B,
  REFUSE_DECERR_R,
  REFUSE_DECERR_B
} refusal_e;

// One lookup of a case with the model's answer, which matched the specification's
class walk_case_lookup;
  sys_lookup lookup;
  string label;
  lookup_rsp_t expected;
endclass

alp_atomic_rule refusal_rule;
int refusal_records;
walk_case_lookup case_lookups[$];
int case_count;
int case_failures;

function automatic string refusal_name(refusal_e kind);
  case (kind)
    REFUSE_CHECK_DENY: return "check allow = 0";
    REFUSE_CHECK_ATOMIC: return "check atomic_ok = 0";
    REFUSE_SLVERR_R: return "SLVERR on R";
    REFUSE_SLVERR_B: return "SLVERR on B";
    REFUSE_DECERR_R: return "DECERR on R";
    default: return "DECERR on B";
  endcase
endfunction

function automatic string access_name(access_e access);
  case (access)
    ACC_LOAD: return "load";
    ACC_STORE: return "store";
    ACC_AMO: return "AMO";
    default: return "fetch";
  endcase
endfunction

// Refuse every A/D update of one PTE, in the memory models and in the reference model
function automatic void refuse_update(refusal_e kind, paddr_t pte_addr);
  refusal_rule = null;
  refusal_records = u_chk.records.size();
  case (kind)
    REFUSE_CHECK_DENY: begin
      chk_knobs.deny_rules.push_back(alp_rule(pte_addr, pte_addr + 7, AxiRespSlverr, -1, -1,
                                              1 << CHK_PTE_UPDATE));
    end
    REFUSE_CHECK_ATOMIC: begin
      chk_knobs.atomic_rules.push_back(alp_rule(pte_addr, pte_addr + 7, AxiRespOkay, -1, -1,
                                                1 << CHK_PTE_UPDATE));
    end
    default: begin
      bit on_r = kind inside {REFUSE_SLVERR_R, REFUSE_DECERR_R};
      logic [1:0] resp = (kind inside {REFUSE_SLVERR_R, REFUSE_SLVERR_B}) ? AxiRespSlverr :
          AxiRespDecerr;
      refusal_rule = new(pte_addr, pte_addr + 7, resp, on_r, !on_r);
      axi_knobs.error_rules.push_back(refusal_rule);
    end
  endcase
  model.deny(pte_addr, pte_addr + 7, 1'b0, 1'b1);
endfunction

// Count the refusals the block met since refuse_update
function automatic int refusals_met(paddr_t pte_addr);
  int count = 0;
  if (refusal_rule != null) return refusal_rule.used;
  for (int i = refusal_records; i < u_chk.records.size(); i++) begin
    if (u_chk.records[i].paddr == pte_addr && u_chk.records[i].kind == CHK_PTE_UPDATE &&
        (!u_chk.records[i].allow || !u_chk.records[i].atomic_ok)) begin
      count++;
    end
  end
  return count;
endfunction

function automatic void clear_refusals();
  chk_knobs.deny_rules.delete();
  chk_knobs.atomic_rules.delete();
  foreach (axi_knobs.error_rules[i]) begin
    if (axi_knobs.error_rules[i] == refusal_rule) begin
      axi_knobs.error_rules.delete(i);
      break;
    end
  end
  refusal_rule = null;
  model.clear_denials();
endfunction

function automatic bit is_guest(int cause);
  return cause inside {CAUSE_FETCH_GUEST, CAUSE_LOAD_GUEST, CAUSE_STORE_GUEST};
endfunction

// Answer the specification gives: a translation (cause < 0) or a fault
function automatic lookup_rsp_t spec_answer(vaddr_t va, int cause, vaddr_t gpa = '0,
                                            bit implicit = 1'b0);
  lookup_rsp_t rsp = '0;
  if (cause < 0) return rsp;
  rsp.fault = 1'b1;
  rsp.cause = cause_e'(cause);
  rsp.tval = va;
  if (is_guest(cause)) begin
    rsp.gpa = gpa;
    rsp.implicit = implicit;
    rsp.implicit_write = implicit;
  end
  return rsp;
endfunction

// Queue one strict lookup once the model agrees with the specification
// The model's A/D updates for the lookup, in order, go to updates.
function automatic void case_send(int core, int port, vaddr_t va, access_e access,
                                  xlate_ctx_t ctx, lookup_rsp_t spec, string label,
                                  output alp_ad_update_t updates[$]);
  walk_case_lookup item = new();
  lookup_req_t req = '0;
  lookup_rsp_t predicted;
  string why;
  req.vaddr = va;
  req.access = access;
  req.ctx = ctx;

  // Hold the model to the specification
  predicted = model.predict(req, scoreboard.ctrl, core_id_t'(core));
  if (spec.fault) begin
    check(model.rsp_match(spec, predicted, why), $sformatf("%s: the model disagrees: %s", label,
                                                           why));
  end else begin
    check(!predicted.fault, $sformatf("%s: the model predicts %s, the specification a translation",
                                      label, model.rsp_string(predicted)));
  end
  updates = model.updates;

  item.lookup = push(core, port, va, access, ctx, 1'b1, label);
  item.label = label;
  item.expected = predicted;
  case_lookups.push_back(item);
endfunction

// Queue one strict lookup whose fault, if any, is not implicit
function automatic void case_lookup(int core, int port, vaddr_t va, access_e access,
                                    xlate_ctx_t ctx, int cause, vaddr_t gpa, string label);
  alp_ad_update_t updates[$];
  case_send(core, port, va, access, ctx, spec_answer(va, cause, gpa), label, updates);
endfunction

// Wait for the queued lookups of a case and check each answer against the model
task automatic finish_case(string name);
  bit failed = 0;
  drain();
  foreach (case_lookups[i]) begin
    walk_case_lookup item = case_lookups[i];
    string why;
    bit ok;

    // Take the tag the driver gave the lookup
    item.expected.tag = item.lookup.req.tag;
    ok = item.lookup.answered && model.rsp_match(item.expected, item.lookup.seen, why);
    phase($sformatf("%s: %s expected %s, seen %s%s", name, item.label,
                    model.rsp_string(item.expected),
                    item.lookup.answered ? model.rsp_string(item.lookup.seen) : "no answer",
                    ok ? "" : " WRONG"));
    check(ok, $sformatf("%s: %s answered wrongly", name, item.label));
    if (!ok) failed = 1;
  end
  case_lookups.delete();
  case_count++;
  if (failed) case_failures++;
endtask

// Fresh 4 KiB page with the given G-stage leaf flags
function automatic sys_page refused_page(sys_space space, vaddr_t va, pte_t g_flags,
                                         ppn_t host = '0);
  if (host == '0) host = host_page(SIZE_4K);
  return space.map(va, SIZE_4K, alp_pte_flags("VRWXAD"), host, SIZE_4K, g_flags);
endfunction

// Lookups of one page whose final G-stage leaf has its A update refused
// Every access is sent in the same cycle from one core, fetches on the ITLB.
task automatic refused_a_case(sys_space space, sys_page page, refusal_e kind, string what,
                              access_e accesses[$], int causes[$], int core, bit mxr = 1'b0);
  paddr_t leaf = space.g.pte_addr(page.gpa, 0);
  xlate_ctx_t ctx = space.ctx;
  string name = $sformatf("%s, %s, %s", space.regime == REGIME_GONLY ? "G-stage only" :
                          "two-stage", refusal_name(kind), what);
  int data_port = 0;
  ctx.mxr = mxr;
  refuse_update(kind, leaf);
  scoreboard.forget_history();
  phase($sformatf("%s: G-stage leaf at %h reads %h, core %0d", name, leaf, mem.read64(leaf),
                  core));
  foreach (accesses[i]) begin
    vaddr_t offset = vaddr_t'(12'h548 + 12'h10 * i);
    int port = (accesses[i] == ACC_FETCH) ? ItlbPort : data_port;
    if (accesses[i] != ACC_FETCH) data_port++;
    case_lookup(core, port, page.va + offset, accesses[i], ctx, causes[i],
                page.gpa + offset, $sformatf("%s of %h", access_name(accesses[i]),
                                             page.va + offset));
  end
  finish_case(name);
  check(refusals_met(leaf) > 0,
        $sformatf("%s: the leaf at %h met no refused update, so the case did not run", name, leaf));
  clear_refusals();
endtask

// All cases of one regime under one refusal
task automatic refused_a_round(sys_space space, refusal_e kind, ref vaddr_t next_va,
                               ref int core);
  pte_t no_write = alp_pte_flags("VRXU");
  pte_t no_exec = alp_pte_flags("VRWU");
  pte_t exec_only = alp_pte_flags("VXU");
  pte_t all = alp_pte_flags("VRWXU");
  sys_page page;

  // Step through fresh pages and cores
  `define ALP_WALK_NEXT \
    next_va += vaddr_t'(64'h1000); \
    core = (core + 1) % NumCores

  page = refused_page(space, next_va, no_write);
  refused_a_case(space, page, kind, "store to a leaf without W", '{ACC_STORE},
                 '{CAUSE_STORE_GUEST}, core);
  `ALP_WALK_NEXT;
  page = refused_page(space, next_va, no_write);
  refused_a_case(space, page, kind, "AMO to a leaf without W", '{ACC_AMO}, '{CAUSE_STORE_GUEST},
                 core);
  `ALP_WALK_NEXT;
  page = refused_page(space, next_va, no_exec);
  refused_a_case(space, page, kind, "fetch from a leaf without X", '{ACC_FETCH},
                 '{CAUSE_FETCH_GUEST}, core);
  `ALP_WALK_NEXT;
  page = refused_page(space, next_va, exec_only);
  refused_a_case(space, page, kind, "load of an execute-only leaf, MXR clear", '{ACC_LOAD},
                 '{CAUSE_LOAD_GUEST}, core);
  `ALP_WALK_NEXT;

  // Permission passes, so the refused update is the fault
  page = refused_page(space, next_va, exec_only);
  refused_a_case(space, page, kind, "load of an execute-only leaf, MXR set", '{ACC_LOAD},
                 '{CAUSE_LOAD_ACCESS}, core, 1'b1);
  `ALP_WALK_NEXT;
  page = refused_page(space, next_va, all);
  refused_a_case(space, page, kind, "load of a leaf with R, W and X", '{ACC_LOAD},
                 '{CAUSE_LOAD_ACCESS}, core);
  `ALP_WALK_NEXT;
  page = refused_page(space, next_va, all);
  refused_a_case(space, page, kind, "store to a leaf with R, W and X", '{ACC_STORE},
                 '{CAUSE_STORE_ACCESS}, core);
  `ALP_WALK_NEXT;
  page = refused_page(space, next_va, all);
  refused_a_case(space, page, kind, "fetch from a leaf with R, W and X", '{ACC_FETCH},
                 '{CAUSE_FETCH_ACCESS}, core);
  `ALP_WALK_NEXT;

  // Merge a load, a store and a fetch on a leaf without W
  page = refused_page(space, next_va, no_write);
  refused_a_case(space, page, kind, "load, store and fetch together to a leaf without W",
                 '{ACC_LOAD, ACC_STORE, ACC_FETCH},
                 '{CAUSE_LOAD_ACCESS, CAUSE_STORE_GUEST, CAUSE_FETCH_ACCESS}, core);
  `ALP_WALK_NEXT;
  `undef ALP_WALK_NEXT
endtask

// Refused A update of the final G-stage leaf, G-stage only and two-stage
task automatic test_gstage_refused_a();
  refusal_e kinds[$] = '{REFUSE_CHECK_DENY, REFUSE_CHECK_ATOMIC, REFUSE_SLVERR_R, REFUSE_SLVERR_B,
                         REFUSE_DECERR_R, REFUSE_DECERR_B};
  sys_space gonly;
  sys_space two;
  sys_page page;
  vaddr_t gonly_va = vaddr_t'(64'h49_6500_0000);
  vaddr_t two_va = vaddr_t'(64'h12_3400_0000);
  int core = 0;
  start_test();
  case_count = 0;
  case_failures = 0;
  gonly = new_guest(AtpBare, '0, AtpSv39, vmid_t'(14'h009));
  two = new_guest(AtpSv39, asid_t'(16'h0A17), AtpSv39, vmid_t'(14'h00C));

  // Build the leaf 0x6a50b81b for guest-physical page 0x4964e20
  phase("G-stage-only store to 4964e20548 over the leaf 6a50b81b, A update refused");
  page = refused_page(gonly, vaddr_t'(64'h49_64e2_0000), alp_pte_flags("VRXU"),
                      ppn_t'(44'h1a942e));
  check(mem.read64(gonly.g.pte_addr(page.gpa, 0)) == 64'h6a50b81b,
        $sformatf("the leaf reads %h, not the planned 6a50b81b",
                  mem.read64(gonly.g.pte_addr(page.gpa, 0))));
  refused_a_case(gonly, page, REFUSE_CHECK_DENY, "the first store", '{ACC_STORE},
                 '{CAUSE_STORE_GUEST}, 0);

  foreach (kinds[k]) begin
    phase($sformatf("G-stage only, A update of the leaf refused by %s", refusal_name(kinds[k])));
    refused_a_round(gonly, kinds[k], gonly_va, core);
    phase($sformatf("two-stage, A update of the final G-stage leaf refused by %s",
                    refusal_name(kinds[k])));
    refused_a_round(two, kinds[k], two_va, core);
  end
  phase($sformatf("%0d cases, %0d with a wrong answer", case_count, case_failures));
endtask

// Two-stage space over a Bare G stage, so guest-physical addresses are host addresses
function automatic sys_space new_bare_g(asid_t asid, vmid_t vmid, priv_e priv);
  sys_space space = new();
  space.regime = REGIME_TWO;
  space.vs = new(mem, pool, AtpSv39, 0);
  space.g = null;
  space.ctx = ctx_guest(AtpSv39, space.vs.root(), asid, AtpBare, '0, vmid, priv);
  space.name = $sformatf("two-stage over Bare vmid %h asid %h", vmid, asid);
  space.index = spaces.size();
  spaces.push_back(space);
  return space;
endfunction

// Check that a store walk set D of a VS leaf with AtomicCompares
function automatic void check_dirty(string name, paddr_t leaf, pte_t clean_pte,
                                    int updates_before, int exact);
  pte_t dirty_pte = mem.read64(leaf);
  pte_t want = clean_pte;
  int updates = updates_of(leaf) - updates_before;
  want.d = 1'b1;
  phase($sformatf("%s: VS leaf at %h went from %h to %h with %0d AtomicCompares", name, leaf,
                  clean_pte, dirty_pte, updates));
  check(dirty_pte == want, $sformatf("%s: VS leaf at %h reads %h, expected %h", name, leaf,
                                     dirty_pte, want));
  if (exact > 0) begin
    check(updates == exact, $sformatf("%s: %0d AtomicCompares of the VS leaf, expected %0d", name,
                                      updates, exact));
  end else begin
    check(updates > 0, $sformatf("%s: no AtomicCompare of the VS leaf", name));
  end
endfunction

// VS-stage D update in the step that resolved the final guest-physical address at once
task automatic test_bare_g_dirty();
  sys_space user;
  sys_space supervisor;
  sys_space cached;
  vaddr_t va;
  vaddr_t root_gpa;
  paddr_t leaf;
  paddr_t root_g_leaf;
  pte_t clean_pte;
  int updates_before;
  int root_reads;
  start_test();
  case_count = 0;
  case_failures = 0;
  user = new_bare_g(asid_t'(16'h0B01), vmid_t'(14'h00D), PRIV_U);
  supervisor = new_bare_g(asid_t'(16'h0B02), vmid_t'(14'h00E), PRIV_S);

  // Store through the 2 MiB leaf 0x13510005f
  va = vaddr_t'(64'h26_a000_0000);
  user.vs.map(va, ppn_t'(44'h4d4400), SIZE_2M, alp_pte_flags("VRWXUA"));
  leaf = user.vs.pte_addr(va, 1);
  clean_pte = mem.read64(leaf);
  check(clean_pte == 64'h13510005f, $sformatf("the VS leaf reads %h, not the planned 13510005f",
                                           clean_pte));
  updates_before = updates_of(leaf);
  scoreboard.forget_history();
  phase("VU-mode store through a VS 2 MiB leaf with W and A set and D clear, G stage Bare");
  case_lookup(0, 0, va + vaddr_t'(64'h13_5a48), ACC_STORE, user.ctx, -1, '0,
              "store through the 2 MiB leaf");
  finish_case("2 MiB leaf, store alone");
  check_dirty("2 MiB leaf, store alone", leaf, clean_pte, updates_before, 1);

  // Hit the dirty entry from both DTLB ports
  case_lookup(0, 0, va + vaddr_t'(64'h1f_f008), ACC_STORE, user.ctx, -1, '0,
              "second store, D now set");
  case_lookup(0, 1, va + vaddr_t'(64'h00_0010), ACC_LOAD, user.ctx, -1, '0,
              "load, D now set");
  finish_case("2 MiB leaf after the update");
  check(updates_of(leaf) - updates_before == 1, "the VS leaf was updated again once D was set");

  // Merge a store and an AMO on a 4 KiB leaf
  va = vaddr_t'(64'h26_a040_3000);
  supervisor.vs.map(va, host_page(SIZE_4K), SIZE_4K, alp_pte_flags("VRWA"));
  leaf = supervisor.vs.pte_addr(va, 0);
  clean_pte = mem.read64(leaf);
  updates_before = updates_of(leaf);
  scoreboard.forget_history();
  phase("VS-mode store and AMO together through a VS 4 KiB leaf with D clear, G stage Bare");
  case_lookup(1 % NumCores, 0, va + vaddr_t'(64'h100), ACC_STORE, supervisor.ctx, -1, '0,
              "store through the 4 KiB leaf");
  case_lookup(1 % NumCores, 1, va + vaddr_t'(64'h108), ACC_AMO, supervisor.ctx, -1, '0,
              "AMO through the 4 KiB leaf");
  finish_case("4 KiB leaf, store and AMO");
  check_dirty("4 KiB leaf, store and AMO", leaf, clean_pte, updates_before, 0);

  // Miss on the cached clean entry
  va = vaddr_t'(64'h26_a060_0000);
  supervisor.vs.map(va, host_page(SIZE_2M), SIZE_2M, alp_pte_flags("VRWA"));
  leaf = supervisor.vs.pte_addr(va, 1);
  clean_pte = mem.read64(leaf);
  updates_before = updates_of(leaf);
  scoreboard.forget_history();
  phase("load of a clean VS 2 MiB leaf, then a store that meets the cached D = 0, G stage Bare");
  case_lookup(2 % NumCores, 0, va + vaddr_t'(64'h8_0040), ACC_LOAD, supervisor.ctx, -1, '0,
              "load of the clean 2 MiB leaf");
  finish_case("clean 2 MiB leaf, load");
  check(updates_of(leaf) == updates_before, "the load updated the VS leaf");
  case_lookup(2 % NumCores, 0, va + vaddr_t'(64'h8_0048), ACC_STORE, supervisor.ctx, -1, '0,
              "store after the load");
  finish_case("clean 2 MiB leaf, store after the load");
  check_dirty("clean 2 MiB leaf, store after the load", leaf, clean_pte, updates_before, 1);

  // Map the guest's own root table as data, so the final address hits the G leaf cache
  cached = new_guest(AtpSv39, asid_t'(16'h0B03), AtpSv39, vmid_t'(14'h00F));
  root_gpa = vaddr_t'(cached.ctx.vsatp_ppn) << PageOffsetWidth;
  root_g_leaf = cached.g.pte_addr(root_gpa, 0);
  va = vaddr_t'(64'h26_a080_0000);
  void'(cached.map(va, SIZE_4K, alp_pte_flags("VRWAD"), host_page(SIZE_4K), SIZE_4K));
  cached.vs.map(va + vaddr_t'(64'h1000), cached.ctx.vsatp_ppn, SIZE_4K, alp_pte_flags("VRWA"));
  leaf = cached.vs.host_addr(cached.vs.pte_addr(va + vaddr_t'(64'h1000), 0));
  scoreboard.forget_history();
  phase("two-stage load that puts the G leaf of the VS root table in the walk cache");
  case_lookup(0, 0, va + vaddr_t'(64'h20), ACC_LOAD, cached.ctx, -1, '0, "load of the first page");
  finish_case("G leaf cache warm-up");
  root_reads = reads_of(root_g_leaf);
  check(root_reads > 0, $sformatf("the G leaf of the root table at %h was never read",
                                  root_g_leaf));
  clean_pte = mem.read64(leaf);
  updates_before = updates_of(leaf);
  phase({"store to the root table's guest page, VS 4 KiB leaf with D clear, ",
         "final address in the G leaf cache"});
  case_lookup(0, 1, va + vaddr_t'(64'h1028), ACC_STORE, cached.ctx, -1, '0,
              "store to the root table page");
  finish_case("final address in the G leaf cache, 4 KiB VS leaf");
  check_dirty("final address in the G leaf cache, 4 KiB VS leaf", leaf, clean_pte,
              updates_before, 1);
  check(reads_of(root_g_leaf) == root_reads,
        $sformatf("the G leaf at %h was read again, so the final address missed the walk cache",
                  root_g_leaf));

  // Same through a VS 2 MiB leaf over the guest table range
  check(root_gpa - (vaddr_t'(GuestTableFirst) << PageOffsetWidth) < vaddr_t'(64'h20_0000),
        $sformatf("the root table's guest page %h is outside the first 2 MiB of guest tables",
                  root_gpa));
  va = vaddr_t'(64'h26_a0c0_0000);
  cached.vs.map(va, GuestTableFirst, SIZE_2M, alp_pte_flags("VRWA"));
  leaf = cached.vs.host_addr(cached.vs.pte_addr(va, 1));
  clean_pte = mem.read64(leaf);
  updates_before = updates_of(leaf);
  root_reads = reads_of(root_g_leaf);
  scoreboard.forget_history();
  phase({"store to the root table's guest page through a VS 2 MiB leaf with D clear, ",
         "final address in the G leaf cache"});
  case_lookup(0, 0, va + (root_gpa - (vaddr_t'(GuestTableFirst) << PageOffsetWidth)) +
              vaddr_t'(64'h30), ACC_STORE, cached.ctx, -1, '0,
              "store to the root table page through the 2 MiB leaf");
  finish_case("final address in the G leaf cache, 2 MiB VS leaf");
  check_dirty("final address in the G leaf cache, 2 MiB VS leaf", leaf, clean_pte,
              updates_before, 1);
  check(reads_of(root_g_leaf) == root_reads,
        $sformatf("the G leaf at %h was read again, so the final address missed the walk cache",
                  root_g_leaf));
  phase($sformatf("%0d cases, %0d with a wrong answer", case_count, case_failures));
endtask
