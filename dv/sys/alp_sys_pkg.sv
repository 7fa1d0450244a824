// System testbench classes
package alp_sys_pkg;
  import alp_pkg::*;
  import alp_tb_pkg::*;
  import alp_ref_pkg::*;
  import alp_toptb_pkg::*;

  // Register map
  localparam logic [ApbAddrWidth-1:0] RegId = 12'h000;
  localparam logic [ApbAddrWidth-1:0] RegConfig = 12'h004;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegTagBaseLo = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegTagBaseHi = 12'h014;
  localparam logic [ApbAddrWidth-1:0] RegTagRegionsLo = 12'h018;
  localparam logic [ApbAddrWidth-1:0] RegTagRegionsHi = 12'h01C;
  localparam logic [ApbAddrWidth-1:0] RegCmdBaseLo = 12'h020;
  localparam logic [ApbAddrWidth-1:0] RegCmdBaseHi = 12'h024;
  localparam logic [ApbAddrWidth-1:0] RegCmdPagesLo = 12'h028;
  localparam logic [ApbAddrWidth-1:0] RegCmdPagesHi = 12'h02C;
  localparam logic [ApbAddrWidth-1:0] RegCmdPush = 12'h030;
  localparam logic [ApbAddrWidth-1:0] RegCmdStatus = 12'h034;
  localparam logic [ApbDataWidth-1:0] IdValue = 32'h414C_0100;

  // Register fields
  localparam int unsigned CtrlTagEnableBit = 0;
  localparam int unsigned CtrlSharedIdsBit = 1;
  localparam int unsigned StatusLevelWidth = 3;
  localparam int unsigned StatusBusyBit = 8;
  localparam int unsigned StatusDoneLsb = 16;
  localparam int unsigned StatusDoneWidth = 16;
  localparam int unsigned FenceIds = 1 << FenceIdWidth;
  localparam int unsigned PagesPer1G = 262144;
  localparam int unsigned PagesPer2M = 512;

  // A lookup with the checking rule it is held to
  // strict lookups must return the translation of the memory as it is when
  // they are answered, whatever the invalidation tracker would still allow.
  class sys_lookup extends alp_lookup;
    bit strict;
    string label;
    bit matched_current;
    lookup_rsp_t expected;
  endclass

  // A fence sent on a core's fence port
  class sys_fence;
    int core;
    fence_req_t req;
    longint present_cycle;
    longint accept_cycle;
    longint ack_cycle;
    bit accepted;
    bit acked;
    int op_index;
  endclass

  // A tag-policy command pushed over APB
  class sys_command;
    ppn_t first;
    ppn_t last;
    longint push_cycle;
    longint seen_done_cycle;
    int order;
    int op_index;
    bit done;
  endclass

  // One page that the tests look up and change
  // ppn is the host page for single-stage and G-stage-only pages, and the
  // guest page for two-stage pages. gpa and host describe the G-stage leaf
  // that backs the page's first 4 KiB.
  class sys_page;
    int space;
    vaddr_t va;
    page_size_e size;
    pte_t flags;
    ppn_t ppn;
    bit has_g;
    vaddr_t gpa;
    page_size_e g_size;
    pte_t g_flags;
    ppn_t host;
  endclass

  // One translation regime with its page tables and pages
  class sys_space;
    string name;
    regime_e regime;
    alp_pt_builder vs;
    alp_pt_builder g;
    xlate_ctx_t ctx;
    ppn_t next_gppn;
    sys_page pages[$];
    int index;

    // Machine mode, no tables
    function void machine();
      name = "bare";
      regime = REGIME_BARE;
      ctx = ctx_machine();
    endfunction

    // Single-stage Sv39 or Sv48
    function void single(alp_mem_image mem, alp_page_pool pool, atp_mode_t mode, asid_t asid,
                         bit adue = 1'b1);
      regime = REGIME_SINGLE;
      vs = new(mem, pool, mode, 0);
      ctx = ctx_single(mode, vs.root(), asid, PRIV_S, adue);
      name = $sformatf("%s asid %h", (mode == AtpSv48) ? "sv48" : "sv39", asid);
    endfunction

    // Two-stage, or G-stage only when vs_mode is Bare
    // The VS tables live in guest pages from guest_pool, each mapped 4 KiB
    // through the G stage with table_flags. Data pages use guest pages from
    // first_gppn upwards.
    function void guest(alp_mem_image mem, alp_page_pool host_pool, alp_page_pool guest_pool,
                        atp_mode_t vs_mode, asid_t asid, atp_mode_t g_mode, vmid_t vmid,
                        ppn_t first_gppn, pte_t table_flags = alp_pte_flags("VRWUAD"),
                        bit adue = 1'b1);
      g = new(mem, host_pool, g_mode, 1);
      if (vs_mode != AtpBare) begin
        regime = REGIME_TWO;
        vs = new(mem, guest_pool, vs_mode, 0);
        vs.attach_gstage(g, table_flags);
      end else begin
        regime = REGIME_GONLY;
        vs = null;
      end
      ctx = ctx_guest(vs_mode, (vs != null) ? vs.root() : '0, asid, g_mode, g.root(), vmid, PRIV_S,
                      adue);
      next_gppn = first_gppn;
      name = $sformatf("%s vmid %h asid %h", (vs_mode == AtpBare) ? "g-only" : "two-stage", vmid,
                       asid);
    endfunction

    // Fresh guest pages aligned to their count
    function ppn_t take_gppn(longint unsigned count);
      ppn_t ppn = (next_gppn + ppn_t'(count - 1)) & ~ppn_t'(count - 1);
      next_gppn = ppn + ppn_t'(count);
      return ppn;
    endfunction

    // Map a page to host page host, through a fresh guest range for V = 1
    function sys_page map(vaddr_t va, page_size_e size, pte_t flags, ppn_t host,
                          page_size_e g_size = SIZE_4K, pte_t g_flags = alp_pte_flags("VRWXUAD"));
      sys_page page = new();
      longint unsigned span;
      page.space = index;
      page.va = va;
      page.size = size;
      page.flags = flags;
      page.g_flags = g_flags;
      case (regime)
        REGIME_SINGLE: begin
          page.ppn = host;
          page.host = host;
          vs.map(va, host, size, flags);
        end
        REGIME_GONLY: begin
          page.has_g = 1;
          page.ppn = host;
          page.host = host;
          page.gpa = va;
          page.g_size = size;
          g.map(va, host, size, g_flags);
        end
        default: begin
          page_size_e piece = g_size;
          ppn_t gppn;
          span = alp_size_pages(size > g_size ? size : g_size);
          gppn = take_gppn(span);
          page.has_g = 1;
          page.ppn = gppn;
          page.gpa = vaddr_t'(gppn) << PageOffsetWidth;
          page.g_size = g_size;
          page.host = host;
          vs.map(va, gppn, size, flags);
          for (longint unsigned i = 0; i < span; i += alp_size_pages(piece)) begin
            g.map((vaddr_t'(gppn) + vaddr_t'(i)) << PageOffsetWidth, host + ppn_t'(i), piece, g_flags);
          end
        end
      endcase
      pages.push_back(page);
      return page;
    endfunction

    // Rewrite the leaf of a page (VS stage or single stage)
    function void set_leaf(sys_page page, ppn_t ppn, pte_t flags);
      page.ppn = ppn;
      page.flags = flags;
      if (regime == REGIME_SINGLE) page.host = ppn;
      if (regime == REGIME_GONLY) set_g_leaf(page, ppn, flags);
      else vs.map(page.va, ppn, page.size, flags);
    endfunction

    // Rewrite the G-stage leaf that backs the first 4 KiB of a page
    function void set_g_leaf(sys_page page, ppn_t host, pte_t g_flags);
      vaddr_t base = page.gpa & ~((vaddr_t'(alp_size_pages(page.g_size)) << PageOffsetWidth) - 1);
      page.host = host;
      page.g_flags = g_flags;
      if (regime == REGIME_GONLY) begin
        page.ppn = host;
        page.flags = g_flags;
      end
      g.map(base, host, page.g_size, g_flags);
    endfunction

    // Random 4 KiB piece of a page, with a random offset
    function vaddr_t piece_va(sys_page page, int piece = -1);
      longint unsigned count = alp_size_pages(page.size);
      longint unsigned pick = (piece >= 0) ? longint'(piece) :
          (count > 1 ? longint'($urandom_range(int'(count - 1), 0)) : 0);
      return page.va + (vaddr_t'(pick) << PageOffsetWidth) + (vaddr_t'($urandom_range(4095, 0)) & ~vaddr_t'(7));
    endfunction
  endclass

  // Response checking through the invalidation tracker
  class sys_checker;
    alp_ref_model model;
    alp_inv_tracker tracker;
    ctrl_t ctrl;
    alp_lookup outstanding[int];
    int accepted;
    int answered;
    int faults;
    int errors;
    int old_answers;
    int strict_answers;
    int max_latency;
    int slow_answers;
    int slow_bound;
    int slow_prints;
    bit verbose;

    // Operations on the channel, for the starving rules of the interface specification
    int mark_cycles;
    longint op_start_cycles[$];
    bit op_running;
    longint last_op_done;
    int max_late_ops;
    int max_quiet;

    function new(alp_ref_model ref_model, alp_mem_image image);
      model = ref_model;
      tracker = new(model);
      tracker.attach(image);
      ctrl = '0;
      verbose = 0;
      slow_bound = 1000;
      slow_prints = 5;
      mark_cycles = 8192;
      op_running = 0;
      last_op_done = 0;
      clear_counts();
    endfunction

    // Counters back to zero
    function void clear_counts();
      accepted = 0;
      answered = 0;
      faults = 0;
      errors = 0;
      old_answers = 0;
      strict_answers = 0;
      max_latency = 0;
      slow_answers = 0;
      max_late_ops = 0;
      max_quiet = 0;
    endfunction

    // Forget every request, as a reset does
    function void clear();
      outstanding.delete();
      op_running = 0;
    endfunction

    // Follow the shootdown controller's start and done events
    function void channel(bit start, bit done, longint cycle);
      if (done) begin
        op_running = 0;
        last_op_done = cycle;
      end
      if (start) begin
        op_running = 1;
        op_start_cycles.push_back(cycle);
      end
    endfunction

    // Operations that started after a lookup had waited mark_cycles
    function int late_ops(alp_lookup lookup);
      int count = 0;
      for (int i = op_start_cycles.size() - 1; i >= 0; i--) begin
        if (op_start_cycles[i] <= lookup.accept_cycle + longint'(mark_cycles)) break;
        count++;
      end
      return count;
    endfunction

    // Forget every change and operation, once no cached state can hold them
    function void forget_history();
      tracker.changes.delete();
      tracker.ctrl_changes.delete();
      tracker.ops.delete();
    endfunction

    // Key of a core's tag
    function int key(int core, int tag);
      return core * NumTags + tag;
    endfunction

    function bit tag_free(int core, int tag);
      return !outstanding.exists(key(core, tag));
    endfunction

    // Requests not answered yet, of one core or of all
    function int pending(int core = -1);
      int count = 0;
      if (core < 0) return outstanding.size();
      foreach (outstanding[k]) if (outstanding[k].core == core) count++;
      return count;
    endfunction

    // Change the control settings, recorded for the tracker at cycle
    function void set_ctrl(ctrl_t value, longint cycle);
      if (value == ctrl) return;
      tracker.now = cycle;
      tracker.ctrl_change(ctrl, value);
      ctrl = value;
    endfunction

    // Record an accepted lookup
    function void accept(alp_lookup lookup, longint cycle);
      int tag = int'(lookup.req.tag);
      if (outstanding.exists(key(lookup.core, tag))) begin
        errors++;
        $error("checker: core %0d reused tag %0d while outstanding", lookup.core, tag);
      end
      lookup.accept_cycle = cycle;
      outstanding[key(lookup.core, tag)] = lookup;
      accepted++;
    endfunction

    // Check one response
    function void respond(int core, int port, lookup_rsp_t seen, longint cycle);
      alp_lookup lookup;
      sys_lookup entry;
      lookup_rsp_t expected;
      string why;
      int tag = int'(seen.tag);
      bit ok;
      if (!outstanding.exists(key(core, tag))) begin
        errors++;
        $error("checker: core %0d port %0d response for tag %0d with no request", core, port, tag);
        return;
      end
      lookup = outstanding[key(core, tag)];
      outstanding.delete(key(core, tag));
      lookup.answered = 1;
      lookup.answer_cycle = cycle;
      lookup.seen = seen;
      answered++;
      if (seen.fault) faults++;
      if (int'(cycle - lookup.accept_cycle) > max_latency) max_latency = int'(cycle - lookup.accept_cycle);

      // Record the operations let go after the mark and the wait since the last operation
      begin
        int late = late_ops(lookup);
        longint quiet_from = (last_op_done > lookup.accept_cycle) ? last_op_done : lookup.accept_cycle;
        int quiet = op_running ? 0 : int'(cycle - quiet_from);
        if (late > max_late_ops) begin
          max_late_ops = late;
          $display("[%0d] checker: core %0d tag %0d accepted in cycle %0d saw %0d operations start after its mark",
                   cycle, core, tag, lookup.accept_cycle, late);
        end
        if (quiet > max_quiet) max_quiet = quiet;
      end
      if (cycle - lookup.accept_cycle > longint'(slow_bound)) begin
        slow_answers++;
        if (slow_answers <= slow_prints) begin
          $display("[%0d] checker: core %0d port %0d tag %0d va %h accepted in cycle %0d answered after %0d cycles",
                   cycle, core, port, tag, lookup.req.vaddr, lookup.accept_cycle,
                   cycle - lookup.accept_cycle);
        end
      end
      if (lookup.port != port) begin
        errors++;
        $error("checker: core %0d tag %0d accepted on port %0d answered on port %0d", core, tag,
               lookup.port, port);
      end
      expected = model.predict(lookup.req, ctrl, core_id_t'(core));
      ok = model.rsp_match(expected, seen, why);
      if (!$cast(entry, lookup)) entry = null;
      if (entry != null) begin
        entry.matched_current = ok;
        entry.expected = expected;
      end
      if (!ok && entry != null && entry.strict) begin
        strict_answers++;
        errors++;
        $error("checker: core %0d port %0d tag %0d va %h (%s) must see the current tables: %s",
               core, port, tag, lookup.req.vaddr, entry.label, why);
        return;
      end
      if (entry != null && entry.strict) strict_answers++;
      if (!ok) begin
        ok = tracker.check(core_id_t'(core), lookup.req, ctrl, lookup.accept_cycle, seen, why);
        if (ok) old_answers++;
      end
      if (verbose) begin
        $display("[%0d] core %0d port %0d tag %0d va %h acc %0d accepted %0d: %s%s", cycle, core,
                 port, tag, lookup.req.vaddr, lookup.req.access, lookup.accept_cycle,
                 model.rsp_string(seen), ok && !model.rsp_match(expected, seen, why) ? " (old)" : "");
      end
      if (!ok) begin
        errors++;
        $error("checker: core %0d port %0d tag %0d va %h access %0d accepted in cycle %0d: %s",
               core, port, tag, lookup.req.vaddr, lookup.req.access, lookup.accept_cycle, why);
      end
    endfunction

    // Start of an invalidation as the ports see it
    function int op_start(inv_t op, longint cycle);
      alp_inv_record_t record;
      record.op = op;
      record.start = cycle;
      record.done = 0;
      record.finished = 0;
      tracker.ops.push_back(record);
      return tracker.ops.size() - 1;
    endfunction

    // Completion of an invalidation, visible to lookups accepted from cycle on
    function void op_done(int index, longint cycle);
      if (index < 0 || index >= tracker.ops.size()) return;
      tracker.ops[index].done = cycle - 1;
      tracker.ops[index].finished = 1;
    endfunction

    // Report lookups waiting longer than a bound
    function int overdue(longint cycle, int bound);
      int count = 0;
      foreach (outstanding[k]) begin
        if (cycle - outstanding[k].accept_cycle > longint'(bound) && !outstanding[k].overdue) begin
          outstanding[k].overdue = 1;
          count++;
          $error("checker: core %0d tag %0d va %h unanswered after %0d cycles",
                 outstanding[k].core, outstanding[k].req.tag, outstanding[k].req.vaddr, bound);
        end
      end
      errors += count;
      return count;
    endfunction
  endclass

  // Invalidation descriptor of a fence, as the tracker matches it
  function automatic inv_t inv_of_fence(int core, fence_req_t fence);
    inv_t op = '0;
    case (fence.op)
      FENCE_HFENCE_VVMA: op.op = INV_HFENCE_VVMA;
      FENCE_HFENCE_GVMA: op.op = INV_HFENCE_GVMA;
      default: op.op = INV_SFENCE_VMA;
    endcase
    op.global_op = fence.global_op;
    op.core = core_id_t'(core);
    op.addr_valid = fence.addr_valid;
    op.vpn = fence.addr[XlenWidth-1:PageOffsetWidth];
    op.asid_valid = fence.asid_valid;
    op.asid = fence.asid;
    op.vmid_valid = fence.vmid_valid;
    op.vmid = fence.vmid;
    return op;
  endfunction

  // Invalidation descriptor of a tag-policy command
  function automatic inv_t inv_of_command(ppn_t first, ppn_t last);
    inv_t op = '0;
    op.op = INV_TAG_POLICY;
    op.global_op = 1'b1;
    op.hpa_first = first;
    op.hpa_last = last;
    return op;
  endfunction

  // Fence request from its operands
  function automatic fence_req_t make_fence(fence_op_e kind, bit global_op, bit addr_valid = 1'b0,
                                            vaddr_t addr = '0, bit asid_valid = 1'b0,
                                            asid_t asid = '0, bit vmid_valid = 1'b0,
                                            vmid_t vmid = '0);
    fence_req_t fence = '0;
    fence.op = kind;
    fence.global_op = global_op;
    fence.addr_valid = addr_valid;
    fence.addr = addr_valid ? addr : '0;
    fence.asid_valid = asid_valid;
    fence.asid = asid_valid ? asid : '0;
    fence.vmid_valid = vmid_valid;
    fence.vmid = vmid_valid ? vmid : '0;
    return fence;
  endfunction

  // Printable form of a fence
  function automatic string fence_string(fence_req_t fence);
    string kind;
    case (fence.op)
      FENCE_SFENCE_VMA: kind = "sfence.vma";
      FENCE_HFENCE_VVMA: kind = "hfence.vvma";
      FENCE_HFENCE_GVMA: kind = "hfence.gvma";
      default: kind = "inval.ir";
    endcase
    return $sformatf("%s%s%s%s%s", kind, fence.global_op ? " global" : " local",
                     fence.addr_valid ? $sformatf(" addr %h", fence.addr) : "",
                     fence.asid_valid ? $sformatf(" asid %h", fence.asid) : "",
                     fence.vmid_valid ? $sformatf(" vmid %h", fence.vmid) : "");
  endfunction

endpackage
