// G-stage PTE fault tests

typedef enum int {
  G_RULE_NONE,
  G_RULE_W_NO_R,
  G_RULE_WX_NO_R,
  G_RULE_RESERVED_LEAF,
  G_RULE_RESERVED_POINTER,
  G_RULE_PBMT_RESERVED,
  G_RULE_PBMT_DISABLED,
  G_RULE_PBMT_POINTER,
  G_RULE_NAPOT_POINTER,
  G_RULE_NAPOT_2M,
  G_RULE_NAPOT_PPN,
  G_RULE_POINTER_A,
  G_RULE_POINTER_D,
  G_RULE_POINTER_U,
  G_RULE_POINTER_LEVEL0
} g_rule_e;

typedef enum int {
  G_PLACE_GONLY,
  G_PLACE_FINAL,
  G_PLACE_TABLE
} g_place_e;

// Level of the G-stage PTE a rule breaks
function automatic int g_rule_level(g_rule_e rule);
  case (rule)
    G_RULE_RESERVED_POINTER, G_RULE_PBMT_POINTER, G_RULE_NAPOT_POINTER, G_RULE_NAPOT_2M,
    G_RULE_POINTER_A, G_RULE_POINTER_D, G_RULE_POINTER_U:
    return 1;
    default: return 0;
  endcase
endfunction

// Break one rule in a good G-stage PTE (a 4 KiB leaf at level 0, a pointer at level 1)
function automatic pte_t g_rule_pte(g_rule_e rule, pte_t good);
  pte_t pte = good;
  case (rule)
    G_RULE_W_NO_R: {pte.x, pte.w, pte.r} = 3'b010;
    G_RULE_WX_NO_R: {pte.x, pte.w, pte.r} = 3'b110;
    G_RULE_RESERVED_LEAF: pte.reserved = 7'b0001000;
    G_RULE_RESERVED_POINTER: pte.reserved = 7'b1000000;
    G_RULE_PBMT_RESERVED: pte.pbmt = PBMT_RSV;
    G_RULE_PBMT_DISABLED: pte.pbmt = PBMT_NC;
    G_RULE_PBMT_POINTER: pte.pbmt = PBMT_IO;
    G_RULE_NAPOT_POINTER: pte.n = 1'b1;
    G_RULE_NAPOT_2M: begin
      pte = alp_pte_flags("VRWXUADN");
      pte.ppn = random_ppn() & ~ppn_t'(9'h1ff);
    end
    G_RULE_NAPOT_PPN: begin
      pte.n = 1'b1;
      pte.ppn[NapotPpnBits-1:0] = 4'b0101;
    end
    G_RULE_POINTER_A: pte.a = 1'b1;
    G_RULE_POINTER_D: pte.d = 1'b1;
    G_RULE_POINTER_U: pte.u = 1'b1;
    G_RULE_POINTER_LEVEL0: begin
      pte = alp_pte_flags("V");
      pte.ppn = good.ppn;
    end
    default: ;
  endcase
  return pte;
endfunction

// Queue a lookup and check the model's fault against the case's own address and flags
function automatic void want_guest(int core, vaddr_t va, access_e access, xlate_ctx_t ctx,
                                   bit fault, vaddr_t gpa, bit implicit, string label);
  lookup_req_t req = '0;
  lookup_rsp_t predicted;
  req.vaddr = va;
  req.access = access;
  req.ctx = ctx;
  predicted = model.predict(req, sb.ctrl, core_id_t'(core));
  if (fault && (!predicted.fault || predicted.cause != model.cause_of(FAULT_GUEST, access) ||
                predicted.tval != va || predicted.gpa != gpa ||
                predicted.implicit != implicit || predicted.implicit_write)) begin
    test_errors++;
    $error("%s: case '%s' access %0d: model predicts %s, the case intends a guest-page fault at %h, implicit %0d",
           test_name, label, access, model.rsp_string(predicted), gpa, implicit);
  end
  if (!fault && predicted.fault) begin
    test_errors++;
    $error("%s: case '%s' access %0d: model predicts %s, the case intends a translation",
           test_name, label, access, model.rsp_string(predicted));
  end
  void'(push(core, port_for(access), va, access, ctx));
endfunction

// One G-stage rule broken in one place, in an address space of its own
// Every case has its own G-stage tables and VMID, so no walk cache holds a
// good copy of the broken PTE.
task automatic g_rule_case(atp_mode_t vs_mode, atp_mode_t g_mode, g_rule_e rule,
                           g_place_e place, int index, int core);
  alp_space space = new(mem, pool);
  alp_page_pool guest_tables = new(ppn_t'(44'h10000), 64'h200);
  pte_t good = alp_pte_flags("VRWXAD");
  pte_t g_good = alp_pte_flags("VRWXUAD");
  int level = g_rule_level(rule);
  vaddr_t va;
  vaddr_t target;
  vaddr_t gpa;
  bit implicit = (place == G_PLACE_TABLE);
  string label = $sformatf("%s over %s, %s, place %0d", vs_mode == AtpSv48 ? "Sv48" : "Sv39",
                           g_mode == AtpSv48 ? "Sv48x4" : "Sv39x4", rule.name(), place);

  // Build the space
  space.guest(place == G_PLACE_GONLY ? AtpBare : vs_mode, asid_t'(16'h5000 + index), g_mode,
              vmid_t'(14'h3000 + index), guest_tables);
  if (rule == G_RULE_PBMT_DISABLED) begin
    space.ctx.pbmte = 1'b0;
    space.ctx.vs_pbmte = 1'b0;
  end
  if (place == G_PLACE_GONLY) va = vaddr_t'(space.guest_page(1)) << PageOffsetWidth;
  else va = space.random_va(SIZE_4K);
  va += vaddr_t'($urandom_range(4095, 0)) & ~vaddr_t'(7);
  space.map_page(va, random_ppn(), SIZE_4K, good, SIZE_4K, g_good);

  // Find the guest-physical address whose G-stage PTE is broken
  case (place)
    G_PLACE_GONLY: target = va;
    G_PLACE_FINAL: begin
      pte_t vs_leaf = pte_t'(space.vs.read_raw(va, 0));
      target = (vaddr_t'(vs_leaf.ppn) << PageOffsetWidth) | (va & vaddr_t'(12'hfff));
    end
    default: target = vaddr_t'(space.vs.pte_addr(va, 0));
  endcase

  // Predict the fault address
  // An implicit fault names the first VS-stage PTE whose table page the
  // broken PTE maps, which is the root for a broken pointer, because every
  // VS table page of the space lies in one 2 MiB guest-physical range.
  gpa = target;
  if (implicit) begin
    vaddr_t span = vaddr_t'(1) << (PageOffsetWidth + LevelIndexWidth * level);
    for (int vs_level = int'(space.vs.levels()) - 1; vs_level >= 0; vs_level--) begin
      vaddr_t pte_gpa = vaddr_t'(space.vs.pte_addr(va, vs_level));
      if ((pte_gpa & ~(span - 1)) == (target & ~(span - 1))) begin
        gpa = pte_gpa;
        break;
      end
    end
  end

  // Break the rule in memory
  if (rule != G_RULE_NONE) begin
    space.g.write_raw(target, level, g_rule_pte(rule, pte_t'(space.g.read_raw(target, level))));
  end
  want_guest(core, va, ACC_LOAD, space.ctx, rule != G_RULE_NONE, gpa, implicit, label);
  want_guest(core, va, ACC_STORE, space.ctx, rule != G_RULE_NONE, gpa, implicit, label);
  want_guest(core, va, ACC_FETCH, space.ctx, rule != G_RULE_NONE, gpa, implicit, label);
endtask

// Every G-stage rule at the final address, G stage alone and two stages, and on a VS table read
task automatic g_pte_fault_cases(atp_mode_t vs_mode, atp_mode_t g_mode, ref int index,
                                 ref int faults);
  for (int place = G_PLACE_GONLY; place <= G_PLACE_TABLE; place++) begin
    for (int rule = G_RULE_NONE; rule <= G_RULE_POINTER_LEVEL0; rule++) begin
      g_rule_case(vs_mode, g_mode, g_rule_e'(rule), g_place_e'(place), index, index % NumCores);
      if (rule != G_RULE_NONE) faults += 3;
      index++;
    end
  end
endtask

// Guest-page faults of every G-stage PTE rule, with htval and the implicit flag
task automatic test_g_pte_faults();
  int index = 0;
  int faults = 0;
  start_test();
  phase("Sv39 over Sv39x4");
  g_pte_fault_cases(AtpSv39, AtpSv39, index, faults);
  drain();
  phase("Sv48 over Sv48x4");
  g_pte_fault_cases(AtpSv48, AtpSv48, index, faults);
  drain();
  phase($sformatf("%0d cases, %0d lookups answered, %0d guest-page faults expected, %0d seen",
                  index, sb.answered, faults, sb.faults));
  check(sb.answered == 3 * index, $sformatf("%0d responses, expected %0d", sb.answered, 3 * index));
  check(sb.faults == faults, $sformatf("%0d faults, expected %0d", sb.faults, faults));
endtask

// PTE words that got a PTE-update check or an AtomicCompare while a case runs
bit dirty_watch;
bit dirty_updated[paddr_t];

always @(posedge clk) begin
  if (rst_n && dirty_watch) begin
    if (harness.chk_req_valid && harness.chk_req_ready && harness.chk_req.kind == CHK_PTE_UPDATE) begin
      dirty_updated[{harness.chk_req.paddr[PaWidth-1:3], 3'b000}] = 1'b1;
    end
    if (harness.axi_aw_valid && harness.axi_aw_ready && harness.axi_aw.atop == AxiAtopCompare) begin
      dirty_updated[{harness.axi_aw.addr[PaWidth-1:3], 3'b000}] = 1'b1;
    end
  end
end

typedef enum int {
  DIRTY_CHECK_DENIED,
  DIRTY_ATOMIC_REFUSED,
  DIRTY_SLVERR_ON_R,
  DIRTY_DECERR_ON_B,
  DIRTY_PTE_STORE_GUEST_FAULT
} dirty_refusal_e;

// A two-stage store whose VS leaf needs D alone, with the VS D update failing
// The VS leaf is VRWUA, the final G leaf VRXUA (W clear, case 2) or VRWXUA
// (W set), both with D clear. A refused update is an access fault, and a VS
// page-table page mapped without G-stage W a guest-page fault at the VS
// leaf's guest-physical address. Either comes ahead of the final G-stage
// check, so the final G leaf gets no update. A load beside the store still
// translates.
task automatic vs_dirty_case(dirty_refusal_e refusal, bit final_write, int index);
  alp_space space = new(mem, pool);
  alp_page_pool guest_tables = new(ppn_t'(44'h10000), 64'h200);
  int core = index % NumCores;
  vaddr_t va;
  vaddr_t leaf_gpa;
  vaddr_t data_gpa;
  paddr_t leaf_word;
  paddr_t g_leaf_word;
  pte_t g_leaf;
  pte_t vs_leaf;
  pte_t vs_after;
  lookup_req_t req = '0;
  lookup_rsp_t predicted;
  alp_lookup store;
  alp_lookup load;
  bit guest = refusal == DIRTY_PTE_STORE_GUEST_FAULT;
  cause_e cause = guest ? CAUSE_STORE_GUEST : CAUSE_STORE_ACCESS;
  string label = $sformatf("%s, final G leaf W=%0b", refusal.name(), final_write);

  // Map the page, its leaves with D clear
  space.guest(AtpSv39, asid_t'(16'h6000 + index), AtpSv39, vmid_t'(14'h3100 + index), guest_tables,
              PRIV_U);
  va = space.random_va(SIZE_4K) + (vaddr_t'($urandom_range(4095, 0)) & ~vaddr_t'(7));
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWUA"), SIZE_4K,
                 alp_pte_flags(final_write ? "VRWXUA" : "VRXUA"));
  leaf_gpa = vaddr_t'(space.vs.pte_addr(va, 0));
  leaf_word = space.vs.host_addr(space.vs.pte_addr(va, 0));
  vs_leaf = pte_t'(mem.read64(leaf_word));
  data_gpa = vaddr_t'(vs_leaf.ppn) << PageOffsetWidth;
  g_leaf_word = space.g.pte_addr(data_gpa, 0);

  // Refuse the VS leaf's update, or take W from the G leaf of its table page
  case (refusal)
    DIRTY_CHECK_DENIED: begin
      chk_knobs.deny_rules.push_back(alp_rule(leaf_word, leaf_word + 7, AxiRespOkay, -1, -1,
                                              1 << CHK_PTE_UPDATE));
    end
    DIRTY_ATOMIC_REFUSED: begin
      chk_knobs.atomic_rules.push_back(alp_rule(leaf_word, leaf_word + 7, AxiRespOkay, -1, -1,
                                                1 << CHK_PTE_UPDATE));
    end
    DIRTY_SLVERR_ON_R: begin
      axi_knobs.error_rules.push_back(alp_rule(leaf_word, leaf_word + 7, AxiRespSlverr, -1, -1, 2, 1));
    end
    DIRTY_DECERR_ON_B: begin
      axi_knobs.error_rules.push_back(alp_rule(leaf_word, leaf_word + 7, AxiRespDecerr, -1, -1, 2, 2));
    end
    default: begin
      pte_t table_leaf = pte_t'(space.g.read_raw(leaf_gpa, 0));
      table_leaf.w = 1'b0;
      space.g.write_raw(leaf_gpa, 0, table_leaf);
    end
  endcase
  if (!guest) model.deny(leaf_word, leaf_word + 7, 1'b0, 1'b1);

  // Check that the model agrees with the intent
  req.vaddr = va;
  req.access = ACC_STORE;
  req.ctx = space.ctx;
  predicted = model.predict(req, sb.ctrl, core_id_t'(core));
  if (!predicted.fault || predicted.cause != cause || predicted.implicit != guest ||
      predicted.implicit_write != guest || predicted.gpa != (guest ? leaf_gpa : vaddr_t'(0))) begin
    test_errors++;
    $error("%s: case '%s': model predicts %s, the case intends cause %0d gpa %h implicit %0d",
           test_name, label, model.rsp_string(predicted), cause, guest ? leaf_gpa : vaddr_t'(0),
           guest);
  end

  // Send the store and a load in the same cycle
  phase($sformatf("case '%s': store and load of %h, VS leaf at %h, final G leaf at %h", label, va,
                  leaf_word, g_leaf_word));
  dirty_updated.delete();
  dirty_watch = 1'b1;
  store = push(core, 0, va, ACC_STORE, space.ctx);
  load = push(core, 1, va ^ vaddr_t'(8), ACC_LOAD, space.ctx);
  drain();
  dirty_watch = 1'b0;

  // Check the answers, and that the final G leaf was left alone
  check(store.answered && store.seen.fault && store.seen.cause == cause &&
        store.seen.gpa == (guest ? leaf_gpa : vaddr_t'(0)) && store.seen.implicit == guest &&
        store.seen.implicit_write == guest,
        $sformatf("case '%s': store answered %0b with %s, expected cause %0d gpa %h implicit %0d/%0d",
                  label, store.answered, model.rsp_string(store.seen), cause,
                  guest ? leaf_gpa : vaddr_t'(0), guest, guest));
  check(load.answered && !load.seen.fault,
        $sformatf("case '%s': load answered %0b with %s, expected a translation", label,
                  load.answered, model.rsp_string(load.seen)));
  g_leaf = pte_t'(mem.read64(g_leaf_word));
  check(!g_leaf.d, $sformatf("case '%s': final G leaf at %h has D set (%h)", label, g_leaf_word,
                             g_leaf));
  check(!dirty_updated.exists(g_leaf_word),
        $sformatf("case '%s': PTE-update check or AtomicCompare at the final G leaf %h", label,
                  g_leaf_word));
  check(guest != dirty_updated.exists(leaf_word),
        $sformatf("case '%s': VS leaf at %h %s", label, leaf_word,
                  guest ? "got an update though its page has no G-stage W" : "got no update"));
  vs_after = pte_t'(mem.read64(leaf_word));
  check(!vs_after.d, $sformatf("case '%s': VS leaf at %h has D set", label, leaf_word));

  // Drop the refusals
  chk_knobs.deny_rules.delete();
  chk_knobs.atomic_rules.delete();
  axi_knobs.error_rules.delete();
  model.clear_denials();
endtask

// Failed VS-stage D updates of two-stage stores ahead of the final G-stage check
task automatic test_vs_dirty_order();
  int index = 0;
  start_test();
  for (int refusal = DIRTY_CHECK_DENIED; refusal <= DIRTY_PTE_STORE_GUEST_FAULT; refusal++) begin
    vs_dirty_case(dirty_refusal_e'(refusal), 1'b0, index++);
    if (refusal != DIRTY_PTE_STORE_GUEST_FAULT) vs_dirty_case(dirty_refusal_e'(refusal), 1'b1, index++);
  end
  phase($sformatf("%0d cases, %0d lookups answered, %0d faults", index, sb.answered, sb.faults));
  check(sb.answered == 2 * index, $sformatf("%0d responses, expected %0d", sb.answered, 2 * index));
  check(sb.faults == index, $sformatf("%0d faults, expected %0d", sb.faults, index));
endtask
