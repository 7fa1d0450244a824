// In-flight invalidation scoreboard

typedef class alp_inv_tracker;

// A testbench write of a PTE or tag word
typedef struct {
  longint unsigned cycle;
  paddr_t addr;
  ref_word_t old_value;
  ref_word_t new_value;
} alp_mem_change_t;

// A change of the control settings
typedef struct {
  longint unsigned cycle;
  ctrl_t old_ctrl;
  ctrl_t new_ctrl;
} alp_ctrl_change_t;

// One invalidation on the channel
typedef struct {
  inv_t op;
  longint unsigned start;
  longint unsigned done;
  bit finished;
} alp_inv_record_t;

// Forwards testbench writes of a memory image to a tracker
class alp_inv_tracker_listener extends alp_mem_listener;
  alp_inv_tracker tracker;

  // Listener for one tracker
  function new(alp_inv_tracker owner);
    tracker = owner;
  endfunction

  // Record writes that are not AtomicCompare updates
  virtual function void on_write(paddr_t addr, ref_word_t old_value, ref_word_t new_value,
                                 bit by_hardware);
    if (!by_hardware && old_value != new_value) tracker.mem_change(addr, old_value, new_value);
  endfunction
endclass

// Usage:
//   tracker = new(model);
//   tracker.attach(mem);                      // record testbench PTE and tag writes
//   every cycle: tracker.now = cycle;
//   on inv start: tracker.op_start(op); on completion: tracker.op_done();
//   on a ctrl change: tracker.ctrl_change(old_ctrl, new_ctrl);
//   on a response: ok = tracker.check(core, req, ctrl, accept_cycle, seen, why);
// A response may use the translation from before a memory change until an
// invalidation that started after the change, and covers that translation in
// the requesting core, has completed before the lookup was accepted. From
// then on only the translation after the change is accepted. Which
// operations settle a change follows the ISA: a leaf PTE change is settled by
// any operation that removes the old entry, a non-leaf PTE change only by a
// fence without an address of its stage, a G-stage leaf that maps a guest
// page table only by HFENCE.GVMA without an address, and a tag word or
// control change only by a tag-policy invalidation.
class alp_inv_tracker;
  alp_ref_model model;
  longint unsigned now;
  alp_mem_change_t changes[$];
  alp_ctrl_change_t ctrl_changes[$];
  alp_inv_record_t ops[$];
  int unsigned old_accepted;
  int unsigned max_combinations;

  // Tracker predicting through model
  function new(alp_ref_model ref_model);
    model = ref_model;
    now = 0;
    old_accepted = 0;
    max_combinations = 256;
  endfunction

  // Record testbench writes to mem as changes at the current cycle
  function void attach(alp_mem_image mem);
    alp_inv_tracker_listener listener = new(this);
    mem.add_listener(listener);
  endfunction

  // Record a memory change (PTE or tag word) at the current cycle
  function void mem_change(paddr_t addr, ref_word_t old_value, ref_word_t new_value);
    alp_mem_change_t change;
    change.cycle = now;
    change.addr = {addr[PaWidth-1:3], 3'b0};
    change.old_value = old_value;
    change.new_value = new_value;
    changes.push_back(change);
  endfunction

  // Record a change of the control settings at the current cycle
  function void ctrl_change(ctrl_t old_ctrl, ctrl_t new_ctrl);
    alp_ctrl_change_t change;
    change.cycle = now;
    change.old_ctrl = old_ctrl;
    change.new_ctrl = new_ctrl;
    ctrl_changes.push_back(change);
  endfunction

  // Record the start of an invalidation (inv_valid rises)
  function void op_start(inv_t op);
    alp_inv_record_t record;
    if (ops.size() != 0 && !ops[ops.size()-1].finished) begin
      $fatal(1, "alp_inv_tracker: operation %0d started while %0d runs", op.epoch,
             ops[ops.size()-1].op.epoch);
    end
    record.op = op;
    record.start = now;
    record.done = 0;
    record.finished = 0;
    ops.push_back(record);
  endfunction

  // Record the completion of the invalidation in progress
  function void op_done();
    if (ops.size() == 0 || ops[ops.size()-1].finished) begin
      $fatal(1, "alp_inv_tracker: completion without an operation in progress");
    end
    ops[ops.size()-1].done = now;
    ops[ops.size()-1].finished = 1;
  endfunction

  // Check a response against every translation still acceptable
  function bit check(core_id_t core, lookup_req_t req, ctrl_t ctrl, longint unsigned accept_cycle,
                     lookup_rsp_t actual, output string why);
    lookup_rsp_t expected;
    lookup_rsp_t candidate;
    string diff;
    bit read_set[paddr_t];
    bit is_relevant[int];
    int relevant[$];
    paddr_t addresses[$];
    ref_word_t choices[$][$];
    ctrl_t ctrl_choices[$];
    ctrl_t chosen;
    int ctrl_index;
    longint unsigned combinations;
    bit grew;

    // Accept the current translation
    why = "";
    model.overlay.delete();
    expected = model.predict(req, ctrl, core);
    if (model.rsp_match(expected, actual, diff)) return 1'b1;
    foreach (model.reads[i]) read_set[model.reads[i]] = 1;

    // Collect unsettled changes the translation depends on
    for (int round = 0; round < 8; round++) begin
      grew = 0;
      foreach (changes[k]) begin
        if (!is_relevant.exists(k) && read_set.exists(changes[k].addr)) begin
          is_relevant[k] = 1;
          if (!mem_settled(k, core, req, ctrl, accept_cycle)) begin
            relevant.push_back(k);
            grew = 1;
          end
        end
      end
      if (!grew) break;
      model.overlay.delete();
      for (int i = relevant.size() - 1; i >= 0; i--) begin
        model.overlay[changes[relevant[i]].addr] = changes[relevant[i]].old_value;
      end
      void'(model.predict(req, ctrl, core));
      foreach (model.reads[i]) read_set[model.reads[i]] = 1;
    end
    model.overlay.delete();

    // Values each address may still show, newest first
    relevant.sort();
    foreach (relevant[i]) begin
      alp_mem_change_t change = changes[relevant[i]];
      int slot = -1;
      foreach (addresses[a]) if (addresses[a] == change.addr) slot = a;
      if (slot < 0) begin
        ref_word_t current[$];
        current.push_back(model.mem.read64(change.addr));
        addresses.push_back(change.addr);
        choices.push_back(current);
        slot = addresses.size() - 1;
      end
      choices[slot].insert(1, change.old_value);
    end
    drop_settled_prefixes(addresses, choices, core, req, ctrl, accept_cycle);

    // Control settings still acceptable
    ctrl_choices.push_back(ctrl);
    foreach (ctrl_changes[k]) begin
      if (ctrl_changes[k].cycle <= now && !ctrl_settled(k, core, req, accept_cycle)) begin
        ctrl_choices.push_back(ctrl_changes[k].old_ctrl);
      end
    end

    // Try every combination of older values
    combinations = longint'(ctrl_choices.size());
    foreach (choices[a]) combinations *= longint'(choices[a].size());
    if (combinations > 1 && combinations <= longint'(max_combinations)) begin
      for (longint unsigned n = 1; n < combinations; n++) begin
        longint unsigned rest = n;
        model.overlay.delete();
        foreach (addresses[a]) begin
          longint unsigned count = longint'(choices[a].size());
          int index = int'(rest % count);
          model.overlay[addresses[a]] = choices[a][index];
          rest /= count;
        end
        ctrl_index = int'(rest);
        chosen = ctrl_choices[ctrl_index];
        candidate = model.predict(req, chosen, core);
        if (model.rsp_match(candidate, actual, diff)) begin
          model.overlay.delete();
          old_accepted++;
          return 1'b1;
        end
      end
    end else if (combinations > longint'(max_combinations)) begin
      foreach (ctrl_choices[c]) begin
        model.overlay.delete();
        foreach (addresses[a]) begin
          int oldest = choices[a].size() - 1;
          model.overlay[addresses[a]] = choices[a][oldest];
        end
        chosen = ctrl_choices[c];
        candidate = model.predict(req, chosen, core);
        if (model.rsp_match(candidate, actual, diff)) begin
          model.overlay.delete();
          old_accepted++;
          return 1'b1;
        end
      end
    end
    model.overlay.delete();
    void'(model.rsp_match(expected, actual, diff));
    why = $sformatf("%s (%0d older translations also tried)", diff, combinations - 1);
    return 1'b0;
  endfunction

  // Forget changes and operations older than cycle
  // Call it only once no lookup accepted before cycle is outstanding and
  // every change before cycle has been fenced.
  function void retire(longint unsigned cycle);
    while (changes.size() != 0 && changes[0].cycle < cycle) void'(changes.pop_front());
    while (ctrl_changes.size() != 0 && ctrl_changes[0].cycle < cycle) begin
      void'(ctrl_changes.pop_front());
    end
    while (ops.size() != 0 && ops[0].finished && ops[0].done < cycle) void'(ops.pop_front());
  endfunction

  // Tell whether a memory change is settled for a lookup
  protected function bit mem_settled(int k, core_id_t core, lookup_req_t req, ctrl_t ctrl,
                                     longint unsigned accept_cycle);
    alp_mem_change_t change = changes[k];
    alp_read_kind_e kind = READ_NONLEAF;
    bit found = 0;
    bit translated;
    bit old_global;
    entry_t entry;
    vpn_t gpa_vpn;
    page_size_e g_size;

    // Translation before the change alone
    model.overlay.delete();
    model.overlay[change.addr] = change.old_value;
    void'(model.predict(req, ctrl, core));
    model.overlay.delete();
    translated = model.last_valid;
    old_global = model.last_global;
    entry = model.last_entry;
    gpa_vpn = model.last_gpa_vpn;
    g_size = model.last_g_size;
    foreach (model.reads[i]) begin
      if (!found && model.reads[i] == change.addr) begin
        kind  = model.read_kinds[i];
        found = 1;
      end
    end
    if (!found) begin
      void'(model.predict(req, ctrl, core));
      foreach (model.reads[i]) begin
        if (!found && model.reads[i] == change.addr) begin
          kind  = model.read_kinds[i];
          found = 1;
        end
      end
    end

    // Find a settling operation
    foreach (ops[i]) begin
      if (!in_window(ops[i], change.cycle, accept_cycle)) continue;
      if (settles(ops[i].op, kind, translated, old_global, entry, gpa_vpn, g_size, core, req)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Tell whether a control change is settled for a lookup
  protected function bit ctrl_settled(int k, core_id_t core, lookup_req_t req,
                                      longint unsigned accept_cycle);
    alp_ctrl_change_t change = ctrl_changes[k];
    bit translated;
    bit old_global;
    entry_t entry;
    model.overlay.delete();
    void'(model.predict(req, change.old_ctrl, core));
    translated = model.last_valid;
    old_global = model.last_global;
    entry = model.last_entry;
    foreach (ops[i]) begin
      if (!in_window(ops[i], change.cycle, accept_cycle)) continue;
      if (settles(ops[i].op, READ_TAG, translated, old_global, entry, '0, SIZE_4K, core, req)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Tell whether an operation ran after a change and completed before a lookup
  protected function bit in_window(alp_inv_record_t record, longint unsigned change_cycle,
                                   longint unsigned accept_cycle);
    return record.finished && record.start > change_cycle && record.done < accept_cycle;
  endfunction

  // Drop values older than a settled change of the same address
  protected function void drop_settled_prefixes(paddr_t addresses[$], ref ref_word_t choices[$][$],
                                                core_id_t core, lookup_req_t req, ctrl_t ctrl,
                                                longint unsigned accept_cycle);
    foreach (addresses[a]) begin
      int last_settled = -1;
      foreach (changes[k]) begin
        if (changes[k].addr == addresses[a] && mem_settled(k, core, req, ctrl, accept_cycle)) begin
          last_settled = k;
        end
      end
      if (last_settled >= 0) begin
        int keep = 1;
        foreach (changes[k]) begin
          if (k > last_settled && changes[k].addr == addresses[a]) keep++;
        end
        while (choices[a].size() > keep) void'(choices[a].pop_back());
      end
    end
  endfunction

  // Tell whether a GVMA address falls in a G-stage leaf
  protected function bit gpa_named(inv_t op, vpn_t gpa_vpn, page_size_e g_size);
    vpn_t mask = ~vpn_t'(alp_size_pages(g_size) - 1);
    return (gpa_vpn & mask) == (op.vpn & mask);
  endfunction

  // Tell whether an operation removes what a change could leave behind
  // An old state that faults keeps the G bit its walk met, because the entry
  // it came from may be global and an SFENCE.VMA with an ASID leaves that.
  protected function bit settles(inv_t op, alp_read_kind_e kind, bit translated, bit old_global,
                                 entry_t entry, vpn_t gpa_vpn, page_size_e g_size,
                                 core_id_t core, lookup_req_t req);
    regime_e regime = alp_regime(req.ctx);
    if (!op.global_op && op.op != INV_TAG_POLICY && op.core != core) return 1'b0;
    if (!translated) begin
      entry = '0;
      entry.regime = regime;
      entry.global_page = old_global;
      entry.asid = alp_asid(req.ctx);
      entry.vmid = req.ctx.hgatp_vmid;
      entry.vpn = req.vaddr[PageOffsetWidth+:EntryVpnWidth];
      entry.size = SIZE_4K;
      entry.leaf_size = SIZE_4K;
      if (op.op == INV_TAG_POLICY) return 1'b0;
    end
    case (kind)
      READ_TAG: return op.op == INV_TAG_POLICY && model.inv_covers(op, entry, 1'b1, core);
      READ_NONLEAF: begin
        if (op.addr_valid) return 1'b0;
        if (regime == REGIME_SINGLE)
          return op.op == INV_SFENCE_VMA && model.inv_covers(op, entry, 1'b1, core);
        return op.op == INV_HFENCE_VVMA && model.inv_covers(op, entry, 1'b1, core);
      end
      READ_G_NONLEAF, READ_G_TABLE_LEAF: begin
        return op.op == INV_HFENCE_GVMA && !op.addr_valid &&
            model.inv_covers(op, entry, 1'b1, core);
      end
      READ_G_LEAF: begin
        if (op.op == INV_TAG_POLICY) return translated && model.inv_covers(op, entry, 1'b1, core);
        if (op.op != INV_HFENCE_GVMA || !model.inv_covers(op, entry, 1'b1, core)) return 1'b0;
        if (!op.addr_valid || !translated) return 1'b1;
        return gpa_named(op, gpa_vpn, g_size);
      end
      default: begin
        if (op.op == INV_HFENCE_GVMA && op.addr_valid && translated) begin
          if (!model.inv_covers(op, entry, 1'b1, core)) return 1'b0;
          return gpa_named(op, gpa_vpn, g_size);
        end
        return model.inv_covers(op, entry, 1'b1, core);
      end
    endcase
  endfunction
endclass
