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
