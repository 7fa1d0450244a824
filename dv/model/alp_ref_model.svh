// Translation reference model

// Walk-level prediction of one walk request
class alp_walk_result;
  // Fill as the walk hands it on: fault, store_fault, gpa_vpn and the entry
  // with tag attributes off and size = min(VS leaf, G leaf); epoch from the request.
  // A fault staged after a leaf keeps the entry permissions known by then.
  fill_t fill;
  // A/D AtomicCompares the walk makes, host addresses
  alp_ad_update_t updates[$];
  // PTE reads in walk order, host addresses
  paddr_t reads[$];
endclass

// Usage:
//   model = new(mem);
//   rsp = model.predict(req, ctrl);               // exact response of one lookup
//   if (!model.rsp_match(rsp, seen, why)) $error("%s", why);
//   result = model.walk(walk_req);                // walk subsystem view
//   fill = model.tag_join(result.fill, ctrl);     // tag engine view
//   rsp = model.answer(req, fill);                // response unit view
//   ok = model.fill_match(expected, seen, why);   // walk or tag engine result check
// A walk fault has a stage: FAULT_AT_WALK answers every waiter alike, while
// FAULT_AFTER_VS and FAULT_AFTER_LEAF keep the permissions, store_fault and
// gpa_vpn known by then, and each waiter meets its own checks first.
// The model reads mem (through overlay, which wins where set) and never
// writes it unless apply_updates is set. updates and reads describe the last
// predict or walk. deny() lists the addresses the check port refuses or the
// subordinate answers with an error.
class alp_ref_model;
  localparam vaddr_t WaiterVaddr = 64'h123;
  localparam int unsigned WaiterVariants = 128;

  alp_mem_image mem;
  bit apply_updates;
  ref_word_t overlay[paddr_t];
  alp_ad_update_t updates[$];
  paddr_t reads[$];
  alp_read_kind_e read_kinds[$];
  alp_deny_rule_t deny_rules[$];

  // Translation of the last predict or walk
  // last_global is set when the walk met a G bit, even if it then faulted.
  bit last_valid;
  bit last_global;
  entry_t last_entry;
  vpn_t last_gpa_vpn;
  page_size_e last_g_size;
  lookup_rsp_t last_rsp;
  // Set by answer when a store must miss again (D = 0, no store fault)
  bit last_replay;

  // State of the translation in progress
  protected access_e acc;
  protected bit hlvx;
  protected bit is_store;
  protected xlate_ctx_t ctx;
  protected bit walk_mode;
  protected ref_word_t scratch[paddr_t];
  protected fault_t r_fault;
  protected fault_t r_store_fault;
  protected ppn_t r_host_ppn;
  protected vpn_t r_gpa_vpn;
  protected pte_t r_vs_leaf;
  protected page_size_e r_vs_size;
  protected bit r_global;
  protected pte_t r_g_leaf;
  protected page_size_e r_g_size;
  protected bit r_g_bare;
  protected fault_stage_e r_phase;

  // Model walking mem
  function new(alp_mem_image image);
    mem = image;
    apply_updates = 0;
    last_valid = 0;
    last_replay = 0;
  endfunction

  // Refuse reads (deny_access) or AtomicCompares (deny_atomic) in first..last
  function void deny(paddr_t first, paddr_t last, bit deny_access, bit deny_atomic);
    alp_deny_rule_t rule;
    rule.first = first;
    rule.last = last;
    rule.deny_access = deny_access;
    rule.deny_atomic = deny_atomic;
    deny_rules.push_back(rule);
  endfunction

  // Drop every deny rule
  function void clear_denials();
    deny_rules.delete();
  endfunction

  // Exact response to one lookup, in the ISA's order of checks
  // last_entry holds the entry a successful translation would install.
  function lookup_rsp_t predict(lookup_req_t req, ctrl_t ctrl, core_id_t core = '0);
    lookup_rsp_t rsp = '0;
    bit ok;
    tag_attr_t attr;
    page_size_e tag_size;
    fault_t tag_fault;

    begin_call(req.access, req.hlvx, req.ctx, 1'b0);
    ok = translate(req.vaddr);
    rsp.tag = req.tag;
    last_valid = ok;
    if (ok) begin
      last_entry = make_entry(req.vaddr, core);
      tag_fault  = tag_lookup(ctrl, r_host_ppn, attr, tag_size);
      if (tag_fault.kind != FAULT_NONE) begin
        ok = 0;
        r_fault = tag_fault;
      end else begin
        last_entry.tag_attr = attr;
        last_entry.size = alp_size_min(last_entry.size, tag_size);
      end
    end
    if (ok) begin
      rsp.paddr = {r_host_ppn, req.vaddr[PageOffsetWidth-1:0]};
      rsp.pbmt = last_entry.pbmt;
      rsp.tag_attr = last_entry.tag_attr;
    end else begin
      rsp = fault_rsp(req, r_fault, 1'b0);
    end
    last_global = r_global;
    last_gpa_vpn = r_gpa_vpn;
    last_g_size = r_g_size;
    last_rsp = rsp;
    end_call();
    return rsp;
  endfunction

  // Walk-level result of one walk request, tag attributes off
  function alp_walk_result walk(walk_req_t req);
    alp_walk_result result = new();
    vaddr_t va = {req.vpn, {PageOffsetWidth{1'b0}}};
    bit ok;

    begin_call(req.access, req.hlvx, req.ctx, 1'b1);
    ok = translate(va);
    result.fill = '0;
    result.fill.epoch = req.epoch;
    result.fill.entry.regime = alp_regime(req.ctx);
    if (!ok) begin
      result.fill.fault = r_fault;
      result.fill.fault.stage = r_phase;
    end
    if (ok || r_phase != FAULT_AT_WALK) begin
      result.fill.entry = make_entry(va, req.core);
      result.fill.store_fault = r_store_fault;
      result.fill.gpa_vpn = r_gpa_vpn;
    end

    // Clear what a fault after the VS-stage leaf cannot know yet
    if (!ok && r_phase == FAULT_AFTER_VS) begin
      result.fill.entry.g_perm = '0;
      if (result.fill.entry.regime != REGIME_SINGLE) result.fill.entry.ppn = '0;
    end


    last_valid = ok;
    last_global = r_global;
    last_entry = result.fill.entry;
    last_gpa_vpn = r_gpa_vpn;
    last_g_size = r_g_size;
    result.updates = updates;
    result.reads = reads;
    end_call();
    return result;
  endfunction

  // Walk result as the walk scheduler sends it
  function walk_rsp_t walk_rsp(walk_req_t req);
    alp_walk_result result = walk(req);
    walk_rsp_t rsp = '0;
    rsp.slice = req.slice;
    rsp.miss_id = req.miss_id;
    rsp.core = req.core;
    rsp.vpn = req.vpn;
    rsp.fill = result.fill;
    return rsp;
  endfunction

  // Apply the tag attributes and the entry size rule to a walk fill
  // A denied or reserved summary or descriptor turns the fill into FAULT_ACCESS.
  function fill_t tag_join(fill_t fill, ctrl_t ctrl);
    fill_t joined = fill;
    tag_attr_t attr;
    page_size_e tag_size;
    fault_t tag_fault;
    if (fill.fault.kind != FAULT_NONE) return joined;
    reads.delete();
    read_kinds.delete();
    tag_fault = tag_lookup(ctrl, fill.entry.ppn, attr, tag_size);
    if (tag_fault.kind != FAULT_NONE) begin
      joined.fault = tag_fault;
      joined.fault.stage = FAULT_AFTER_LEAF;
      return joined;
    end
    joined.entry.tag_attr = attr;
    joined.entry.size = alp_size_min(fill.entry.size, tag_size);
    return joined;
  endfunction

  // Response of one waiting request answered from a fill
  // The checks run in the ISA's order: VS-stage permissions, a VS-stage
  // store fault (Svade, or a failed D update of the VS leaf), a fault staged
  // after the VS leaf, G-stage permissions, a G-stage store fault, then a
  // fault staged after both leaves. A fault found before the VS leaf
  // (FAULT_AT_WALK) answers every waiter. last_replay is set for a store or
  // AMO that meets D = 0 with no store fault, which misses again. A
  // two-stage store meets its VS D = 0 ahead of the checks that follow the
  // VS leaf.
  function lookup_rsp_t answer(lookup_req_t req, fill_t fill);
    lookup_rsp_t rsp = '0;
    entry_t entry = fill.entry;
    regime_e regime = alp_regime(req.ctx);
    bit store = req.access inside {ACC_STORE, ACC_AMO};
    bit faulted = fill.fault.kind != FAULT_NONE;
    pte_t leaf = '0;
    fault_t fault = '0;
    ppn_t mask;

    last_replay = 0;
    rsp.tag = req.tag;
    if (faulted && fill.fault.stage == FAULT_AT_WALK) return fault_rsp(req, fill.fault, 1'b1);

    // VS-stage or single-stage permissions
    if (regime inside {REGIME_SINGLE, REGIME_TWO}) begin
      leaf.r = entry.vs_perm.r;
      leaf.w = entry.vs_perm.w;
      leaf.x = entry.vs_perm.x;
      leaf.u = entry.vs_perm.u;
      if (!stage1_allows(leaf, req.access, req.hlvx, req.ctx)) begin
        fault.kind = FAULT_PAGE;
        return fault_rsp(req, fault, 1'b1);
      end
      if (store && vs_store_fault(fill.store_fault)) return fault_rsp(req, fill.store_fault, 1'b1);
    end

    // Send a two-stage store back to walk when its own VS D update is still to be made
    // A merged store can have rights that the starting store lacked, and its D
    // update, which the walk never made, comes ahead of every later check.
    if (store && regime == REGIME_TWO && !entry.vs_perm.d) begin
      last_replay = 1;
      return rsp;
    end
    if (faulted && fill.fault.stage == FAULT_AFTER_VS) return fault_rsp(req, fill.fault, 1'b1);

    // G-stage permissions
    if (regime inside {REGIME_TWO, REGIME_GONLY}) begin
      leaf   = '0;
      leaf.r = entry.g_perm.r;
      leaf.w = entry.g_perm.w;
      leaf.x = entry.g_perm.x;
      if (!gstage_allows(leaf, need_of(req.access, req.hlvx), req.ctx)) begin
        fault.kind = FAULT_GUEST;
        fault.gpa  = {fill.gpa_vpn, {PageOffsetWidth{1'b0}}};
        return fault_rsp(req, fault, 1'b1);
      end
    end

    // Store-only failures, faults after both leaves, D = 0
    if (store && fill.store_fault.kind != FAULT_NONE) return fault_rsp(req, fill.store_fault, 1'b1);
    if (faulted) return fault_rsp(req, fill.fault, 1'b1);
    if (store && ((regime inside {REGIME_SINGLE, REGIME_TWO} && !entry.vs_perm.d) ||
                  (regime inside {REGIME_TWO, REGIME_GONLY} && !entry.g_perm.d))) begin
      last_replay = 1;
    end

    // Translated address
    mask = ppn_t'(alp_size_pages(entry.size) - 1);
    rsp.paddr = {
      (entry.ppn & ~mask) | (ppn_t'(req.vaddr[PaWidth-1:PageOffsetWidth]) & mask),
      req.vaddr[PageOffsetWidth-1:0]
    };
    rsp.pbmt = entry.pbmt;
    rsp.tag_attr = entry.tag_attr;
    return rsp;
  endfunction

  // Compare responses on the fields that carry meaning for the outcome
  // tag and fault always; cause and tval of a fault; gpa, implicit and
  // implicit_write of a guest-page fault; paddr, pbmt and tag_attr otherwise.
  function bit rsp_match(lookup_rsp_t expected, lookup_rsp_t actual, output string diff);
    diff = "";
    if (expected.tag != actual.tag) diff = {diff, " tag"};
    if (expected.fault != actual.fault) diff = {diff, " fault"};
    else if (expected.fault) begin
      if (expected.cause != actual.cause) diff = {diff, " cause"};
      if (expected.tval != actual.tval) diff = {diff, " tval"};
      if (is_guest_cause(expected.cause)) begin
        if (expected.gpa != actual.gpa) diff = {diff, " gpa"};
        if (expected.implicit != actual.implicit) diff = {diff, " implicit"};
        if (expected.implicit_write != actual.implicit_write) diff = {diff, " implicit_write"};
      end
    end else begin
      if (expected.paddr != actual.paddr) diff = {diff, " paddr"};
      if (expected.pbmt != actual.pbmt) diff = {diff, " pbmt"};
      if (expected.tag_attr != actual.tag_attr) diff = {diff, " tag_attr"};
    end
    if (diff == "") return 1'b1;
    diff = $sformatf("mismatch in%s: expected %s, got %s", diff, rsp_string(expected),
                     rsp_string(actual));
    return 1'b0;
  endfunction

  // Compare fills on the fields that carry meaning for their regime
  // The epoch is left to the caller. Fields of a stage the regime lacks,
  // the VPN of a Bare entry and the page offset of a final-access GPA are
  // ignored. Of a fault fill, the stage, permissions, store fault and
  // gpa_vpn are compared through the answers every possible waiter gets,
  // because some faults may be reported at either of two stages with the
  // same outcome (a misaligned VS leaf, a G leaf with U = 0).
  function bit fill_match(fill_t expected, fill_t actual, output string diff);
    entry_t  exp_entry = expected.entry;
    entry_t  act_entry = actual.entry;
    regime_e regime = exp_entry.regime;
    diff = "";
    if (!fault_equal(expected.fault, actual.fault)) diff = {diff, " fault"};
    else if (expected.fault.kind != FAULT_NONE && !answers_agree(expected, actual)) begin
      diff = {diff, " stage"};
    end
    if (expected.fault.kind == FAULT_NONE && actual.fault.kind == FAULT_NONE) begin
      if (!fault_equal(expected.store_fault, actual.store_fault)) diff = {diff, " store_fault"};
      if (exp_entry.regime != act_entry.regime) diff = {diff, " regime"};
      if (regime inside {REGIME_SINGLE, REGIME_TWO}) begin
        if (exp_entry.global_page != act_entry.global_page) diff = {diff, " global_page"};
        if (exp_entry.asid != act_entry.asid) diff = {diff, " asid"};
        if (exp_entry.vs_perm != act_entry.vs_perm) diff = {diff, " vs_perm"};
      end
      if (regime inside {REGIME_TWO, REGIME_GONLY}) begin
        if (exp_entry.vmid != act_entry.vmid) diff = {diff, " vmid"};
        if (exp_entry.g_perm != act_entry.g_perm) diff = {diff, " g_perm"};
        if (expected.gpa_vpn != actual.gpa_vpn) diff = {diff, " gpa_vpn"};
      end
      if (regime != REGIME_BARE && exp_entry.vpn != act_entry.vpn) diff = {diff, " vpn"};
      if (exp_entry.core != act_entry.core) diff = {diff, " core"};
      if (exp_entry.size != act_entry.size) diff = {diff, " size"};
      if (exp_entry.leaf_size != act_entry.leaf_size) diff = {diff, " leaf_size"};
      if (exp_entry.ppn != act_entry.ppn) diff = {diff, " ppn"};
      if (exp_entry.pbmt != act_entry.pbmt) diff = {diff, " pbmt"};
      if (exp_entry.tag_attr != act_entry.tag_attr) diff = {diff, " tag_attr"};
    end
    if (diff == "") return 1'b1;
    diff = $sformatf("mismatch in%s: expected %s, got %s", diff, fill_string(expected),
                     fill_string(actual));
    return 1'b0;
  endfunction

  // Tell whether every waiter a fault fill can have gets the same answer
  // from both fills. Waiters vary in access, HLVX, privilege, SUM and MXR.
  function bit answers_agree(fill_t expected, fill_t actual);
    bit saved_replay = last_replay;
    bit agree = 1'b1;
    lookup_req_t req = '0;
    lookup_rsp_t want;
    lookup_rsp_t got;
    string diff;
    req.vaddr = WaiterVaddr;
    case (expected.entry.regime)
      REGIME_BARE: req.ctx.priv = PRIV_M;
      REGIME_SINGLE: req.ctx.satp_mode = AtpSv39;
      REGIME_TWO: begin
        req.ctx.virt = 1'b1;
        req.ctx.vsatp_mode = AtpSv39;
        req.ctx.hgatp_mode = AtpSv39;
      end
      default: begin
        req.ctx.virt = 1'b1;
        req.ctx.hgatp_mode = AtpSv39;
      end
    endcase
    for (int unsigned variant = 0; variant < WaiterVariants && agree; variant++) begin
      req.access = access_e'(variant[1:0]);
      req.hlvx = variant[2] && req.access == ACC_LOAD;
      if (expected.entry.regime != REGIME_BARE) req.ctx.priv = variant[3] ? PRIV_S : PRIV_U;
      req.ctx.sum = variant[4];
      req.ctx.vs_sum = variant[4];
      req.ctx.mxr = variant[5];
      req.ctx.vs_mxr = variant[6];
      want = answer(req, expected);
      got = answer(req, actual);
      agree = rsp_match(want, got, diff);
    end
    last_replay = saved_replay;
    return agree;
  endfunction

  // Tell whether an entry hits a lookup (key match of the shared structures)
  function bit entry_hits(entry_t entry, lookup_req_t req, core_id_t core, bit shared_ids);
    regime_e regime = alp_regime(req.ctx);
    entry_vpn_t mask = alp_size_mask(entry.size);
    longint unsigned pages = alp_size_pages(entry.size);
    bit asid_ok;
    if (entry.regime != regime) return 1'b0;
    asid_ok = entry.global_page || entry.asid == alp_asid(req.ctx);
    if (regime inside {REGIME_SINGLE, REGIME_TWO} && !asid_ok) begin
      return 1'b0;
    end
    if (regime inside {REGIME_TWO, REGIME_GONLY} && entry.vmid != req.ctx.hgatp_vmid) return 1'b0;
    if (!shared_ids && regime != REGIME_BARE && entry.core != core) return 1'b0;
    if (regime == REGIME_BARE) begin
      return (entry.ppn & ~ppn_t'(pages - 1)) ==
          (ppn_t'(req.vaddr[PaWidth-1:PageOffsetWidth]) & ~ppn_t'(pages - 1));
    end
    return (entry.vpn & mask) == (req.vaddr[PageOffsetWidth+:EntryVpnWidth] & mask);
  endfunction

  // Tell whether an invalidation covers an entry
  // in_l1 with l1_core asks for the copy in that core's L1. HFENCE.GVMA with
  // an address covers every V = 1 entry of the VMID here, because an entry
  // holds no guest-physical page; alp_inv_tracker decides that case exactly.
  function bit inv_covers(inv_t op, entry_t entry, bit in_l1, core_id_t l1_core);
    if (in_l1 && op.op != INV_TAG_POLICY && !op.global_op && op.core != l1_core) return 1'b0;
    case (op.op)
      INV_SFENCE_VMA: begin
        if (entry.regime != REGIME_SINGLE) return 1'b0;
        return asid_addr_match(op, entry);
      end
      INV_HFENCE_VVMA: begin
        if (entry.regime != REGIME_TWO || entry.vmid != op.vmid) return 1'b0;
        return asid_addr_match(op, entry);
      end
      INV_HFENCE_GVMA: begin
        if (!(entry.regime inside {REGIME_TWO, REGIME_GONLY})) return 1'b0;
        return !op.vmid_valid || entry.vmid == op.vmid;
      end
      default: return hpa_overlap(op, entry.ppn, entry.size);
    endcase
  endfunction

  // Printable form of a response
  function string rsp_string(lookup_rsp_t rsp);
    if (rsp.fault) begin
      return $sformatf(
          "{tag %0h fault cause %0d tval %h gpa %h implicit %0b/%0b}",
          rsp.tag,
          rsp.cause,
          rsp.tval,
          rsp.gpa,
          rsp.implicit,
          rsp.implicit_write
      );
    end
    return $sformatf(
        "{tag %0h paddr %h pbmt %0d tag mode %0d granule %0d storage %0b}",
        rsp.tag,
        rsp.paddr,
        rsp.pbmt,
        rsp.tag_attr.mode,
        rsp.tag_attr.granule,
        rsp.tag_attr.storage
    );
  endfunction

  // Printable form of a fill
  function string fill_string(fill_t fill);
    entry_t e = fill.entry;
    if (fill.fault.kind != FAULT_NONE) begin
      return $sformatf(
          "{fault %0d stage %0d implicit %0b/%0b gpa %h vs %b g %b store_fault %0d gpa_vpn %h}",
          fill.fault.kind,
          fill.fault.stage,
          fill.fault.implicit,
          fill.fault.implicit_write,
          fill.fault.gpa,
          e.vs_perm,
          e.g_perm,
          fill.store_fault.kind,
          fill.gpa_vpn
      );
    end
    return $sformatf(
        {
          "{regime %0d global %0b asid %h vmid %h core %0d vpn %h size %0d leaf %0d ",
          "ppn %h vs %b g %b pbmt %0d tag %b store_fault %0d gpa_vpn %h}"
        },
        e.regime,
        e.global_page,
        e.asid,
        e.vmid,
        e.core,
        e.vpn,
        e.size,
        e.leaf_size,
        e.ppn,
        e.vs_perm,
        e.g_perm,
        e.pbmt,
        e.tag_attr,
        fill.store_fault.kind,
        fill.gpa_vpn
    );
  endfunction

  // Cause of a fault kind for an access
  function cause_e cause_of(fault_e kind, access_e access);
    case (kind)
      FAULT_PAGE:
      return (access == ACC_FETCH) ? CAUSE_FETCH_PAGE :
          (access == ACC_LOAD) ? CAUSE_LOAD_PAGE : CAUSE_STORE_PAGE;
      FAULT_GUEST:
      return (access == ACC_FETCH) ? CAUSE_FETCH_GUEST :
          (access == ACC_LOAD) ? CAUSE_LOAD_GUEST : CAUSE_STORE_GUEST;
      default:
      return (access == ACC_FETCH) ? CAUSE_FETCH_ACCESS :
          (access == ACC_LOAD) ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
    endcase
  endfunction

  // Tag attributes of a host page and the largest entry size they allow
  // Tagging off gives mode off at any size. A page outside the table gives
  // mode off at 2 MiB at most, a uniform region its summary at 2 MiB at most,
  // a non-uniform region the page's descriptor at 4 KiB.
  function fault_t tag_lookup(ctrl_t ctrl, ppn_t page, output tag_attr_t attr,
                              output page_size_e max_size);
    fault_t fault = '0;
    longint unsigned region = longint'(page) >> 9;
    tag_summary_t summary;
    tag_desc_t desc;
    paddr_t addr;
    attr = '0;
    max_size = MaxEntrySize;
    if (!ctrl.tag_enable) return fault;
    max_size = SIZE_2M;
    if (region >= longint'(ctrl.tag_regions)) return fault;

    addr = ctrl.tag_base + paddr_t'(region * 8);
    note_read(addr, READ_TAG);
    if (denied(addr, 1'b0)) begin
      fault.kind = FAULT_ACCESS;
      return fault;
    end
    summary = read_word(addr);
    if (summary.reserved_high != '0 || summary.reserved_low != '0) begin
      fault.kind = FAULT_ACCESS;
      return fault;
    end
    if (summary.uniform) begin
      if (summary.granule == GRANULE_RSV) fault.kind = FAULT_ACCESS;
      attr.mode = summary.mode;
      attr.granule = summary.granule;
      attr.storage = summary.storage;
      return fault;
    end

    addr = (paddr_t'(summary.desc_base) << TagDescAlignWidth) + paddr_t'(page[8:0]) * 2;
    note_read(addr, READ_TAG);
    if (denied(addr, 1'b0)) begin
      fault.kind = FAULT_ACCESS;
      return fault;
    end
    desc = 16'(read_word(addr) >> (16 * addr[2:1]));
    if (desc.reserved != '0 || desc.granule == GRANULE_RSV) fault.kind = FAULT_ACCESS;
    attr.mode = desc.mode;
    attr.granule = desc.granule;
    attr.storage = desc.storage;
    max_size = SIZE_4K;
    return fault;
  endfunction

  // Start a translation
  protected function void begin_call(access_e access, bit hlvx_access, xlate_ctx_t lookup_ctx,
                                     bit walk_view);
    acc = access;
    hlvx = hlvx_access;
    is_store = access inside {ACC_STORE, ACC_AMO};
    ctx = lookup_ctx;
    walk_mode = walk_view;
    scratch.delete();
    updates.delete();
    reads.delete();
    read_kinds.delete();
    r_fault = '0;
    r_store_fault = '0;
    r_host_ppn = '0;
    r_gpa_vpn = '0;
    r_vs_leaf = '0;
    r_vs_size = SIZE_4K;
    r_global = 0;
    r_g_leaf = '0;
    r_g_size = SIZE_1G;
    r_g_bare = 1;
    r_phase = FAULT_AT_WALK;
  endfunction

  // Finish a translation, writing the updates back if asked to
  protected function void end_call();
    if (apply_updates) begin
      foreach (updates[i])
      void'(mem.atomic_compare64(updates[i].addr, updates[i].old_pte, updates[i].new_pte));
    end
    scratch.delete();
  endfunction

  // Read a word as this translation sees it
  protected function ref_word_t read_word(paddr_t addr);
    paddr_t key = {addr[PaWidth-1:3], 3'b0};
    if (scratch.exists(key)) return scratch[key];
    if (overlay.exists(key)) return overlay[key];
    return mem.read64(key);
  endfunction

  // Record a read and what it reads
  protected function void note_read(paddr_t addr, alp_read_kind_e kind);
    reads.push_back(addr);
    read_kinds.push_back(kind);
  endfunction

  // Mark the last read as the leaf of its walk
  protected function void note_leaf(alp_read_kind_e kind);
    read_kinds[read_kinds.size()-1] = kind;
  endfunction

  // Record an A/D update and make later reads see it
  protected function void update_pte(paddr_t addr, pte_t old_pte, pte_t new_pte, bit g_stage,
                                     int level);
    alp_ad_update_t update;
    update.addr = addr;
    update.old_pte = old_pte;
    update.new_pte = new_pte;
    update.g_stage = g_stage;
    update.level = level;
    updates.push_back(update);
    scratch[addr] = new_pte;
  endfunction

  // Tell whether a read (or an AtomicCompare) of addr is refused
  protected function bit denied(paddr_t addr, bit atomic);
    foreach (deny_rules[i]) begin
      if (addr >= deny_rules[i].first && addr <= deny_rules[i].last &&
          (deny_rules[i].deny_access || (atomic && deny_rules[i].deny_atomic))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Record a fault and stop the translation
  protected function bit fail(fault_e kind, bit implicit = 0, bit implicit_write = 0,
                              vaddr_t gpa = '0);
    r_fault.kind = kind;
    r_fault.implicit = (kind == FAULT_GUEST) ? implicit : 1'b0;
    r_fault.implicit_write = (kind == FAULT_GUEST) ? implicit_write : 1'b0;
    r_fault.gpa = (kind == FAULT_GUEST) ? gpa : '0;
    return 1'b0;
  endfunction

  // Make a fault report
  protected function fault_t make_fault(fault_e kind, bit implicit, bit implicit_write,
                                        vaddr_t gpa);
    fault_t fault = '0;
    fault.kind = kind;
    if (kind == FAULT_GUEST) begin
      fault.implicit = implicit;
      fault.implicit_write = implicit_write;
      fault.gpa = gpa;
    end
    return fault;
  endfunction

  // Response carrying a fault
  // A guest-page fault on the final access reports the GPA of the exact
  // address. from_fill rebuilds that offset from the request address.
  protected function lookup_rsp_t fault_rsp(lookup_req_t req, fault_t fault, bit from_fill);
    lookup_rsp_t rsp = '0;
    rsp.tag   = req.tag;
    rsp.fault = 1'b1;
    rsp.cause = cause_of(fault.kind, req.access);
    rsp.tval  = req.vaddr;
    if (fault.kind == FAULT_GUEST) begin
      rsp.implicit = fault.implicit;
      rsp.implicit_write = fault.implicit_write;
      rsp.gpa = fault.gpa;
      if (from_fill && !fault.implicit) begin
        rsp.gpa = {fault.gpa[XlenWidth-1:PageOffsetWidth], req.vaddr[PageOffsetWidth-1:0]};
      end
    end
    return rsp;
  endfunction

  // Equality of fault reports on their meaningful fields
  protected function bit fault_equal(fault_t expected, fault_t actual);
    if (expected.kind != actual.kind) return 1'b0;
    if (expected.kind != FAULT_GUEST) return 1'b1;
    if (expected.implicit != actual.implicit || expected.implicit_write != actual.implicit_write) begin
      return 1'b0;
    end
    if (expected.implicit) return expected.gpa == actual.gpa;
    return expected.gpa[XlenWidth-1:PageOffsetWidth] == actual.gpa[XlenWidth-1:PageOffsetWidth];
  endfunction

  // Tell whether a store fault belongs to the VS stage
  // A refused G-stage D update is an access fault too and is taken here as
  // well. That moves no answer, because it arises only where the final
  // G-stage leaf was reached and allows the store.
  protected function bit vs_store_fault(fault_t fault);
    if (fault.kind == FAULT_GUEST) return fault.implicit;
    return fault.kind != FAULT_NONE;
  endfunction

  // Tell whether a cause is a guest-page fault
  protected function bit is_guest_cause(cause_e cause);
    return cause inside {CAUSE_FETCH_GUEST, CAUSE_LOAD_GUEST, CAUSE_STORE_GUEST};
  endfunction

  // Permission an access needs in the G-stage: 0 read, 1 write, 2 execute
  protected function int need_of(access_e access, bit hlvx_access);
    if (access == ACC_FETCH || (access == ACC_LOAD && hlvx_access)) return 2;
    if (access inside {ACC_STORE, ACC_AMO}) return 1;
    return 0;
  endfunction

  // VS-stage or single-stage leaf permission check
  // With V = 1, vsstatus.SUM applies and either MXR makes execute-only pages
  // readable. HLVX needs X instead of R and is subject to SUM like any load.
  protected function bit stage1_allows(pte_t leaf, access_e access, bit hlvx_access,
                                       xlate_ctx_t lookup_ctx);
    bit sum = lookup_ctx.virt ? lookup_ctx.vs_sum : lookup_ctx.sum;
    bit mxr = lookup_ctx.mxr || (lookup_ctx.virt && lookup_ctx.vs_mxr);
    if (lookup_ctx.priv == PRIV_U) begin
      if (!leaf.u) return 1'b0;
    end else if (leaf.u) begin
      if (access == ACC_FETCH || !sum) return 1'b0;
    end
    case (access)
      ACC_FETCH: return leaf.x;
      ACC_LOAD:  return hlvx_access ? leaf.x : (leaf.r || (leaf.x && mxr));
      default:   return leaf.w;
    endcase
  endfunction

  // Context for the G-stage check of a VS page-table access
  // mstatus.MXR does not apply to these implicit reads, as in the ISA
  // reference simulator (riscv-isa-sim), so lookups that merge into one
  // walk with different MXR values meet the same implicit faults.
  protected function xlate_ctx_t without_mxr(xlate_ctx_t lookup_ctx);
    xlate_ctx_t result = lookup_ctx;
    result.mxr = 1'b0;
    return result;
  endfunction

  // G-stage leaf permission check, U already required
  // Only the HS-level MXR reaches the G-stage.
  protected function bit gstage_allows(pte_t leaf, int need, xlate_ctx_t lookup_ctx);
    case (need)
      2: return leaf.x;
      1: return leaf.w;
      default: return leaf.r || (leaf.x && lookup_ctx.mxr);
    endcase
  endfunction

  // Reserved bits and encodings of a PTE
  // Non-leaf PTEs reserve D, A, U, N and PBMT. A leaf reserves PBMT 3, any
  // PBMT while PBMTE is 0, and N outside level 0 or with PPN[3:0] other
  // than 1000 (Svnapot, 64 KiB only).
  protected function bit pte_reserved(pte_t pte, int level, bit pbmte);
    bit leaf = pte.r || pte.x;
    if (pte.reserved != '0) return 1'b1;
    if (!leaf) return pte.d || pte.a || pte.u || pte.n || pte.pbmt != PBMT_PMA;
    if (pte.pbmt == PBMT_RSV || (pte.pbmt != PBMT_PMA && !pbmte)) return 1'b1;
    if (pte.n && (level != 0 || pte.ppn[NapotPpnBits-1:0] != NapotPpnCode)) return 1'b1;
    return 1'b0;
  endfunction

  // Size of a leaf at a level
  protected function page_size_e leaf_size_of(pte_t leaf, int level);
    case (level)
      0: return leaf.n ? SIZE_64K : SIZE_4K;
      1: return SIZE_2M;
      2: return SIZE_1G;
      default: return SIZE_512G;
    endcase
  endfunction

  // PPN of the 4 KiB page at addr inside a leaf
  protected function ppn_t leaf_page(pte_t leaf, int level, vaddr_t addr);
    ppn_t mask;
    if (level == 0) mask = leaf.n ? ppn_t'(16 - 1) : '0;
    else mask = ppn_t'((64'd1 << (LevelIndexWidth * level)) - 1);
    return (leaf.ppn & ~mask) | (ppn_t'(addr[PaWidth-1:PageOffsetWidth]) & mask);
  endfunction

  // Translate one address in the regime of the context
  protected function bit translate(vaddr_t va);
    regime_e regime = alp_regime(ctx);
    fault_t  fault;
    fault_t  d_fault;
    case (regime)
      REGIME_BARE: begin
        if (va[XlenWidth-1:PaWidth] != '0) return fail(FAULT_ACCESS);
        r_host_ppn = va[PaWidth-1:PageOffsetWidth];
        return 1'b1;
      end
      REGIME_SINGLE: return stage1(va, 1'b0);
      REGIME_TWO: return stage1(va, 1'b1);
      default: begin
        r_gpa_vpn = va[XlenWidth-1:PageOffsetWidth];
        if (!gstage(
                va, need_of(acc, hlvx), 1'b0, 1'b0, !walk_mode, is_store, 1'b1, fault, d_fault
            )) begin
          r_fault = fault;
          return 1'b0;
        end
        if (d_fault.kind != FAULT_NONE) begin
          if (!walk_mode) begin
            r_fault = d_fault;
            return 1'b0;
          end
          r_store_fault = d_fault;
        end
        return 1'b1;
      end
    endcase
  endfunction

  // Single-stage or VS-stage translation (Virtual Address Translation Process)
  protected function bit stage1(vaddr_t va, bit two_stage);
    atp_mode_t mode = two_stage ? ctx.vsatp_mode : ctx.satp_mode;
    ppn_t root = two_stage ? ctx.vsatp_ppn : ctx.satp_ppn;
    bit pbmte = two_stage ? ctx.vs_pbmte : ctx.pbmte;
    bit adue = two_stage ? ctx.vs_adue : ctx.adue;
    int unsigned levels = alp_levels(mode);
    int unsigned va_bits = (mode == AtpSv48) ? Sv48VaBits : Sv39VaBits;
    vaddr_t top = va >> (va_bits - 1);
    vaddr_t table_gpa = vaddr_t'(root) << PageOffsetWidth;
    vaddr_t pte_gpa;
    paddr_t pte_addr;
    pte_t pte;
    pte_t updated;
    int level = int'(levels) - 1;
    bit allowed;
    bit need_a;
    bit want_d;
    bit store_stopped = 0;
    vaddr_t gpa;
    fault_t fault;
    fault_t d_fault;

    // Canonical address
    if (!(top == '0 || top == ('1 >> (va_bits - 1)))) return fail(FAULT_PAGE);

    // Walk to the leaf
    forever begin
      pte_gpa = table_gpa + vaddr_t'(alp_pt_index(va, level, mode, 1'b0) * PteBytes);
      if (!pte_host(pte_gpa, two_stage, 1'b0, pte_addr)) return 1'b0;
      note_read(pte_addr, READ_NONLEAF);
      if (denied(pte_addr, 1'b0)) return fail(FAULT_ACCESS);
      pte = read_word(pte_addr);
      if (!pte.v || (!pte.r && pte.w) || pte_reserved(pte, level, pbmte)) return fail(FAULT_PAGE);
      r_global |= pte.g;
      if (pte.r || pte.x) begin
        note_leaf(READ_LEAF);
        break;
      end
      level--;
      if (level < 0) return fail(FAULT_PAGE);
      table_gpa = vaddr_t'(pte.ppn) << PageOffsetWidth;
    end

    // Leaf checks
    allowed = stage1_allows(pte, acc, hlvx, ctx);
    if (!walk_mode && !allowed) return fail(FAULT_PAGE);
    if (level > 0 && (pte.ppn & ppn_t'((64'd1 << (LevelIndexWidth * level)) - 1)) != '0) begin
      return fail(FAULT_PAGE);
    end

    // Leaf known, later faults carry its permissions
    r_vs_leaf = pte;
    r_vs_size = leaf_size_of(pte, level);
    r_phase = FAULT_AFTER_VS;
    if (!two_stage) r_host_ppn = leaf_page(pte, level, va);

    // Accessed and dirty bits
    // One AtomicCompare sets A, and D for a store the leaf allows, before the
    // final guest-physical address goes through the G stage. A failed update
    // that only sets D stops the store alone, as its own fault, and the final
    // G-stage leaf then gets no D. Under Svade a store walk reports D = 0
    // whatever the starting store's rights, because a merged store with other
    // rights meets it first.
    need_a = !pte.a;
    want_d = is_store && !pte.d && allowed;
    if (need_a && !adue) return fail(FAULT_PAGE);
    if (is_store && !pte.d && !adue) begin
      if (!walk_mode) return fail(FAULT_PAGE);
      r_store_fault = make_fault(FAULT_PAGE, 0, 0, '0);
      store_stopped = 1;
      want_d = 0;
    end
    if (need_a || want_d) begin
      if (!pte_host(pte_gpa, two_stage, 1'b1, pte_addr)) begin
        if (need_a || !walk_mode) return 1'b0;
        r_store_fault = r_fault;
        r_fault = '0;
        store_stopped = 1;
      end else if (denied(pte_addr, 1'b1)) begin
        if (need_a || !walk_mode) return fail(FAULT_ACCESS);
        r_store_fault = make_fault(FAULT_ACCESS, 0, 0, '0);
        store_stopped = 1;
      end else begin
        updated   = pte;
        updated.a = 1'b1;
        if (want_d) updated.d = 1'b1;
        update_pte(pte_addr, pte, updated, 1'b0, level);
        pte = updated;
      end
    end
    r_vs_leaf = pte;
    r_vs_size = leaf_size_of(pte, level);
    gpa = vaddr_t'(leaf_page(pte, level, va)) << PageOffsetWidth;
    if (!two_stage) begin
      r_host_ppn = gpa[PaWidth-1:PageOffsetWidth];
      return 1'b1;
    end

    // G-stage of the final guest-physical address
    r_gpa_vpn = gpa[XlenWidth-1:PageOffsetWidth];
    gpa[PageOffsetWidth-1:0] = va[PageOffsetWidth-1:0];
    if (!gstage(
            gpa,
            need_of(
                acc, hlvx
            ),
            1'b0,
            1'b0,
            !walk_mode,
            is_store && !store_stopped,
            allowed,
            fault,
            d_fault
        )) begin
      r_fault = fault;
      return 1'b0;
    end
    if (d_fault.kind != FAULT_NONE) begin
      if (!walk_mode) begin
        r_fault = d_fault;
        return 1'b0;
      end
      r_store_fault = d_fault;
    end
    return 1'b1;
  endfunction

  // Host address of a VS-stage PTE, through the G-stage when two_stage
  // An implicit read needs G-stage read permission, an implicit A/D write
  // needs write permission and sets the G-stage D bit of the table page.
  protected function bit pte_host(vaddr_t pte_gpa, bit two_stage, bit write, output paddr_t addr);
    fault_t fault;
    fault_t d_fault;
    pte_t saved_leaf = r_g_leaf;
    page_size_e saved_size = r_g_size;
    bit saved_bare = r_g_bare;
    ppn_t saved_host = r_host_ppn;
    bit ok;
    addr = pte_gpa[PaWidth-1:0];
    if (!two_stage) return 1'b1;
    ok = gstage(pte_gpa, write ? 1 : 0, 1'b1, write, 1'b1, write, write, fault, d_fault);
    addr = {r_host_ppn, pte_gpa[PageOffsetWidth-1:0]};
    r_g_leaf = saved_leaf;
    r_g_size = saved_size;
    r_g_bare = saved_bare;
    r_host_ppn = saved_host;
    if (!ok) begin
      r_fault = fault;
      return 1'b0;
    end
    if (d_fault.kind != FAULT_NONE) begin
      r_fault = d_fault;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // G-stage translation of a guest-physical address (Guest Physical Address Translation)
  // need is 0 read, 1 write, 2 execute. check_perm enforces it, otherwise
  // only faults every access meets stop the walk. A store walk reports D = 0
  // under Svade, and sets D under Svadu when may_set_d and the leaf allows
  // the write; a failure of that alone is returned in d_fault. The result
  // goes to r_host_ppn, r_g_leaf and r_g_size.
  protected function bit gstage(vaddr_t gpa, int need, bit implicit, bit implicit_write,
                                bit check_perm, bit store_walk, bit may_set_d,
                                output fault_t fault, output fault_t d_fault);
    atp_mode_t mode = ctx.hgatp_mode;
    int unsigned levels = alp_levels(mode);
    int unsigned gpa_bits = (mode == AtpSv48) ? Sv48x4GpaBits : Sv39x4GpaBits;
    paddr_t table_addr = paddr_t'(ctx.hgatp_ppn) << PageOffsetWidth;
    paddr_t pte_addr;
    pte_t pte;
    pte_t updated;
    int level = int'(levels) - 1;
    bit need_a;
    bit want_d;
    fault   = '0;
    d_fault = '0;

    // Bare G-stage
    if (mode == AtpBare) begin
      r_g_bare = 1;
      r_g_leaf = '0;
      r_g_size = SIZE_1G;
      if (gpa[XlenWidth-1:PaWidth] != '0) begin
        fault = make_fault(FAULT_ACCESS, 0, 0, '0);
        return 1'b0;
      end
      r_host_ppn = gpa[PaWidth-1:PageOffsetWidth];
      if (!implicit) r_phase = FAULT_AFTER_LEAF;
      return 1'b1;
    end
    r_g_bare = 0;

    // Guest-physical address range
    if ((gpa >> gpa_bits) != '0) begin
      fault = make_fault(FAULT_GUEST, implicit, implicit_write, gpa);
      return 1'b0;
    end

    // Walk to the leaf
    forever begin
      pte_addr = table_addr + paddr_t'(alp_pt_index(gpa, level, mode, 1'b1) * PteBytes);
      note_read(pte_addr, READ_G_NONLEAF);
      if (denied(pte_addr, 1'b0)) begin
        fault = make_fault(FAULT_ACCESS, 0, 0, '0);
        return 1'b0;
      end
      pte = read_word(pte_addr);
      if (!pte.v || (!pte.r && pte.w) || pte_reserved(pte, level, ctx.pbmte)) begin
        fault = make_fault(FAULT_GUEST, implicit, implicit_write, gpa);
        return 1'b0;
      end
      if (pte.r || pte.x) begin
        note_leaf(implicit ? READ_G_TABLE_LEAF : READ_G_LEAF);
        break;
      end
      level--;
      if (level < 0) begin
        fault = make_fault(FAULT_GUEST, implicit, implicit_write, gpa);
        return 1'b0;
      end
      table_addr = paddr_t'(pte.ppn) << PageOffsetWidth;
    end

    // Leaf checks, every G-stage access being a user access
    if (!pte.u || (check_perm && !gstage_allows(
            pte, need, implicit ? without_mxr(ctx) : ctx
        )) || (level > 0 && (pte.ppn & ppn_t'((64'd1 << (LevelIndexWidth * level)) - 1)) != '0)) begin
      fault = make_fault(FAULT_GUEST, implicit, implicit_write, gpa);
      return 1'b0;
    end

    // Final leaf known, later faults carry its permissions
    if (!implicit) begin
      r_g_leaf = pte;
      r_g_size = leaf_size_of(pte, level);
      r_phase  = FAULT_AFTER_LEAF;
    end

    // Accessed and dirty bits
    need_a = !pte.a;
    want_d = store_walk && !pte.d && gstage_allows(pte, 1, ctx) && need == 1;
    if (need_a && !ctx.adue) begin
      fault = make_fault(FAULT_GUEST, implicit, implicit_write, gpa);
      return 1'b0;
    end
    if (want_d && !ctx.adue) begin
      d_fault = make_fault(FAULT_GUEST, implicit, implicit_write, gpa);
      want_d  = 0;
    end
    if (!may_set_d) want_d = 0;
    if ((need_a || want_d) && denied(pte_addr, 1'b1)) begin
      if (need_a) begin
        fault = make_fault(FAULT_ACCESS, 0, 0, '0);
        return 1'b0;
      end
      d_fault = make_fault(FAULT_ACCESS, 0, 0, '0);
      want_d  = 0;
    end
    if (need_a || want_d) begin
      updated   = pte;
      updated.a = 1'b1;
      if (want_d) updated.d = 1'b1;
      update_pte(pte_addr, pte, updated, 1'b1, level);
      pte = updated;
    end
    r_g_leaf   = pte;
    r_g_size   = leaf_size_of(pte, level);
    r_host_ppn = leaf_page(pte, level, gpa);
    return 1'b1;
  endfunction

  // Entry of a successful translation, tag attributes off
  protected function entry_t make_entry(vaddr_t va, core_id_t core);
    entry_t  entry = '0;
    regime_e regime = alp_regime(ctx);
    entry.regime = regime;
    entry.core = core;
    entry.vpn = va[PageOffsetWidth+:EntryVpnWidth];
    entry.ppn = r_host_ppn;
    entry.pbmt = PBMT_PMA;
    if (regime inside {REGIME_SINGLE, REGIME_TWO}) begin
      entry.global_page = r_global;
      entry.asid = alp_asid(ctx);
      entry.vs_perm.r = r_vs_leaf.r;
      entry.vs_perm.w = r_vs_leaf.w;
      entry.vs_perm.x = r_vs_leaf.x;
      entry.vs_perm.u = r_vs_leaf.u;
      entry.vs_perm.d = r_vs_leaf.d;
      entry.pbmt = r_vs_leaf.pbmt;
    end
    if (regime inside {REGIME_TWO, REGIME_GONLY}) begin
      entry.vmid = ctx.hgatp_vmid;
      if (r_g_bare) begin
        entry.g_perm = '1;
      end else begin
        entry.g_perm.r = r_g_leaf.r;
        entry.g_perm.w = r_g_leaf.w;
        entry.g_perm.x = r_g_leaf.x;
        entry.g_perm.d = r_g_leaf.d;
      end
      if (entry.pbmt == PBMT_PMA) entry.pbmt = r_g_leaf.pbmt;
    end
    case (regime)
      REGIME_SINGLE: begin
        entry.size = r_vs_size;
        entry.leaf_size = r_vs_size;
      end
      REGIME_TWO: begin
        entry.size = alp_size_min(r_vs_size, r_g_size);
        entry.leaf_size = r_vs_size;
      end
      REGIME_GONLY: begin
        entry.size = r_g_size;
        entry.leaf_size = r_g_size;
      end
      default: begin
        entry.size = MaxEntrySize;
        entry.leaf_size = MaxEntrySize;
      end
    endcase

    // Keep the 1 GiB piece of a 512 GiB leaf, whose leaf size still names the whole page
    entry.size = alp_size_min(entry.size, MaxEntrySize);
    return entry;
  endfunction

  // ASID and address rules of SFENCE.VMA and HFENCE.VVMA
  protected function bit asid_addr_match(inv_t op, entry_t entry);
    entry_vpn_t mask = alp_size_mask(entry.leaf_size);
    if (op.asid_valid && (entry.global_page || entry.asid != op.asid)) return 1'b0;
    if (op.addr_valid && (entry.vpn & mask) != (op.vpn[EntryVpnWidth-1:0] & mask)) return 1'b0;
    return 1'b1;
  endfunction

  // Overlap of an entry's host range with a tag-policy range
  protected function bit hpa_overlap(inv_t op, ppn_t ppn, page_size_e size);
    ppn_t first = ppn & ~ppn_t'(alp_size_pages(size) - 1);
    ppn_t last = first + ppn_t'(alp_size_pages(size) - 1);
    return first <= op.hpa_last && last >= op.hpa_first;
  endfunction
endclass
