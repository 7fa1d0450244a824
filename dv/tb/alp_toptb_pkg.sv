// Top-level testbench classes
package alp_toptb_pkg;
  import alp_pkg::*;
  import alp_tb_pkg::*;
  import alp_ref_pkg::*;

  localparam int unsigned PortsPerCore = DtlbLookupPorts + ItlbLookupPorts;
  localparam int unsigned ItlbPort = DtlbLookupPorts;
  localparam int unsigned NumTags = 1 << ReqTagWidth;

  // Memory models read and write the reference model's image
  class alp_image_store extends alp_mem_store;
    alp_mem_image image;

    function new(alp_mem_image image);
      this.image = image;
    endfunction

    virtual function word_t load(paddr_t addr);
      return image.read64(addr);
    endfunction

    virtual function void store(paddr_t addr, word_t data);
      image.write64(addr, data);
    endfunction

    virtual function word_t compare_swap(paddr_t addr, word_t compare, word_t swap);
      return image.atomic_compare64(addr, compare, swap);
    endfunction
  endclass

  // One lookup from a core model
  class alp_lookup;
    int core;
    int port;
    lookup_req_t req;
    longint accept_cycle;
    longint answer_cycle;
    bit answered;
    bit overdue;
    lookup_rsp_t seen;
  endclass

  typedef class alp_scoreboard;

  localparam ref_word_t PteAccessed = ref_word_t'(8'h40);

  // Hardware A/D updates must be ones some lookup may cause
  class alp_update_watch extends alp_mem_listener;
    bit allowed[paddr_t][ref_word_t];
    bit speculative_ok[paddr_t];
    int updates;
    int speculative;
    int errors;
    alp_scoreboard sb;

    virtual function void on_write(paddr_t addr, ref_word_t old_value, ref_word_t new_value,
                                   bit by_hardware);
      if (!by_hardware) return;
      updates++;

      // Svadu lets A be set speculatively, so a walk may set A on a leaf that
      // the lookup's own access then faults on. D updates must be exact.
      if ((!allowed.exists(addr) || !allowed[addr].exists(new_value)) &&
          new_value == (old_value | PteAccessed) && speculative_ok.exists(addr)) begin
        speculative++;
        return;
      end
      if (!allowed.exists(addr) || !allowed[addr].exists(new_value)) begin
        errors++;
        $error("scoreboard: hardware update at %h from %h to %h that no lookup needs", addr,
               old_value, new_value);
        if (sb != null) sb.show_readers(addr);
      end
    endfunction

    // A updates a walk may make whatever its access
    function void allow_speculative(alp_ad_update_t update);
      if (update.new_pte == (update.old_pte | PteAccessed)) speculative_ok[update.addr] = 1;
    endfunction

    function void allow(alp_ad_update_t update);
      allowed[update.addr][update.new_pte] = 1;
    endfunction
  endclass

  // Response checking and request bookkeeping for every core
  class alp_scoreboard;
    alp_ref_model model;
    alp_update_watch watch;
    ctrl_t ctrl;
    int num_cores;
    alp_lookup outstanding[int];
    alp_lookup recent[$];
    int accepted;
    int answered;
    int faults;
    int errors;
    bit access_faults_ok;
    int injected_faults;
    int max_latency;
    int latency_sum;
    bit verbose;

    function new(alp_ref_model model, alp_mem_image image, int num_cores);
      this.model = model;
      this.num_cores = num_cores;
      watch = new();
      watch.sb = this;
      image.add_listener(watch);
      ctrl = '0;
      verbose = 0;
      access_faults_ok = 0;
      clear();
    endfunction

    // Forget every request, as a reset does
    function void clear();
      outstanding.delete();
    endfunction

    // Key of a core's tag
    function int key(int core, int tag);
      return core * NumTags + tag;
    endfunction

    // Counters back to zero
    function void clear_counts();
      accepted = 0;
      answered = 0;
      faults = 0;
      errors = 0;
      injected_faults = 0;
      max_latency = 0;
      latency_sum = 0;
    endfunction

    // Tags a core may use now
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

    // Record an accepted lookup and the A/D updates it may cause
    function void accept(alp_lookup lookup, longint cycle);
      lookup_rsp_t expected;
      int tag = int'(lookup.req.tag);
      if (outstanding.exists(key(lookup.core, tag))) begin
        errors++;
        $error("scoreboard: core %0d reused tag %0d while outstanding", lookup.core, tag);
      end
      lookup.accept_cycle = cycle;
      outstanding[key(lookup.core, tag)] = lookup;
      accepted++;
      allow_updates(lookup);
      expected = model.predict(lookup.req, ctrl, core_id_t'(lookup.core));
      if (verbose) begin
        string reads = "";
        foreach (model.reads[i]) reads = {reads, $sformatf(" %h", model.reads[i])};
        $display("[%0d] core %0d port %0d accept tag %0d va %h acc %0d priv %0d virt %0d: expect %s, reads%s",
                 cycle, lookup.core, lookup.port, tag, lookup.req.vaddr, lookup.req.access,
                 lookup.req.ctx.priv, lookup.req.ctx.virt, model.rsp_string(expected), reads);
      end
    endfunction

    // Check one response against the model
    function void respond(int core, int port, lookup_rsp_t seen, longint cycle);
      alp_lookup lookup;
      lookup_rsp_t expected;
      string why;
      int tag = int'(seen.tag);
      int latency;
      if (!outstanding.exists(key(core, tag))) begin
        errors++;
        $error("scoreboard: core %0d port %0d response for tag %0d with no request", core, port,
               tag);
        return;
      end
      lookup = outstanding[key(core, tag)];
      outstanding.delete(key(core, tag));
      lookup.answered = 1;
      lookup.answer_cycle = cycle;
      lookup.seen = seen;
      recent.push_back(lookup);
      if (recent.size() > 256) void'(recent.pop_front());
      answered++;
      if (seen.fault) faults++;
      latency = int'(cycle - lookup.accept_cycle);
      latency_sum += latency;
      if (latency > max_latency) max_latency = latency;
      if ((lookup.port == ItlbPort) != (port == ItlbPort)) begin
        errors++;
        $error("scoreboard: core %0d tag %0d from port %0d answered on port %0d", core, tag,
               lookup.port, port);
      end
      expected = model.predict(lookup.req, ctrl, core_id_t'(core));
      if (verbose) begin
        $display("[%0d] core %0d port %0d answer tag %0d va %h: %s", cycle, core, port, tag,
                 lookup.req.vaddr, model.rsp_string(seen));
      end
      if (model.rsp_match(expected, seen, why)) return;
      if (access_faults_ok && seen.fault && seen.tval == lookup.req.vaddr &&
          seen.cause == model.cause_of(FAULT_ACCESS, lookup.req.access)) begin
        injected_faults++;
        return;
      end
      errors++;
      $error("scoreboard: core %0d port %0d tag %0d va %h access %0d priv %0d virt %0d: %s",
             core, port, tag, lookup.req.vaddr, lookup.req.access, lookup.req.ctx.priv,
             lookup.req.ctx.virt, why);
      $display("    expected %s", model.rsp_string(expected));
      $display("    seen     %s", model.rsp_string(seen));
    endfunction

    // Print the outstanding and recent lookups whose walk reads an address
    function void show_readers(paddr_t addr);
      alp_lookup lookups[$];
      foreach (outstanding[k]) lookups.push_back(outstanding[k]);
      foreach (recent[i]) lookups.push_back(recent[i]);
      foreach (lookups[k]) begin
        lookup_rsp_t rsp = model.predict(lookups[k].req, ctrl, core_id_t'(lookups[k].core));
        foreach (model.reads[i]) begin
          if (model.reads[i][PaWidth-1:PageOffsetWidth] == addr[PaWidth-1:PageOffsetWidth]) begin
            $display("    reads %h of the same table page:", model.reads[i]);
            $display("    core %0d port %0d tag %0d va %h access %0d hlvx %0d priv %0d virt %0d sum %0d/%0d mxr %0d/%0d accepted %0d answered %0d: %s",
                     lookups[k].core,
                     lookups[k].port, lookups[k].req.tag, lookups[k].req.vaddr,
                     lookups[k].req.access, lookups[k].req.hlvx, lookups[k].req.ctx.priv,
                     lookups[k].req.ctx.virt, lookups[k].req.ctx.sum, lookups[k].req.ctx.vs_sum,
                     lookups[k].req.ctx.mxr, lookups[k].req.ctx.vs_mxr, lookups[k].accept_cycle,
                     lookups[k].answered ? lookups[k].answer_cycle : -1, model.rsp_string(rsp));
            break;
          end
        end
      end
    endfunction

    // Allow the A/D updates a lookup may cause under the memory as it is now
    // A load that passes every permission check walks as far as any merged
    // access can, so its A updates bound the speculative ones.
    function void allow_updates(alp_lookup lookup);
      lookup_req_t widest = lookup.req;
      void'(model.predict(lookup.req, ctrl, core_id_t'(lookup.core)));
      foreach (model.updates[i]) watch.allow(model.updates[i]);
      if (widest.ctx.priv != PRIV_M) begin
        widest.access = ACC_LOAD;
        widest.hlvx = 1'b0;
        widest.ctx.priv = PRIV_S;
        widest.ctx.sum = 1'b1;
        widest.ctx.mxr = 1'b1;
        widest.ctx.vs_sum = 1'b1;
        widest.ctx.vs_mxr = 1'b1;
      end
      void'(model.predict(widest, ctrl, core_id_t'(lookup.core)));
      foreach (model.updates[i]) watch.allow_speculative(model.updates[i]);
    endfunction

    // Allow the updates of every outstanding lookup under the memory as it is now
    function void refresh();
      foreach (outstanding[k]) allow_updates(outstanding[k]);
    endfunction

    // Report requests older than a bound
    function int overdue(longint cycle, int bound);
      int count = 0;
      foreach (outstanding[k]) begin
        if (cycle - outstanding[k].accept_cycle > bound && !outstanding[k].overdue) begin
          outstanding[k].overdue = 1;
          count++;
          $error("scoreboard: core %0d tag %0d va %h unanswered after %0d cycles",
                 outstanding[k].core, outstanding[k].req.tag, outstanding[k].req.vaddr, bound);
        end
      end
      errors += count;
      return count;
    endfunction
  endclass

  // Software writes made by the memory model refresh the allowed updates
  class alp_race_observer extends alp_mem_observer;
    alp_scoreboard sb;
    int writes;

    function new(alp_scoreboard sb);
      this.sb = sb;
      writes = 0;
    endfunction

    virtual function void sw_write(longint cycle, paddr_t addr, word_t old_data, word_t new_data);
      writes++;
      sb.refresh();
    endfunction
  endclass

  // Latency of misses on the request links, filled by the link probe
  class alp_link_stats;
    static bit enabled = 0;
    static longint miss_start[int];
    static int latencies[$];
    static longint fill_cycles[$];
    static int fills;
    static int misses;
    static longint first_cycle;
    static longint last_cycle;

    static function void clear();
      miss_start.delete();
      latencies.delete();
      fill_cycles.delete();
      fills = 0;
      misses = 0;
      first_cycle = -1;
      last_cycle = -1;
    endfunction

    // Fills in a window of cycles
    static function int fills_between(longint first, longint last);
      int count = 0;
      foreach (fill_cycles[i]) if (fill_cycles[i] >= first && fill_cycles[i] <= last) count++;
      return count;
    endfunction

    static function int median();
      int sorted[$];
      if (latencies.size() == 0) return -1;
      sorted = latencies;
      sorted.sort();
      return sorted[sorted.size()/2];
    endfunction
  endclass

  // One address space with its tables and the pages mapped in it
  // Usage: space = new(mem, pool); space.single(AtpSv39, asid) or
  // space.guest(AtpSv48, asid, AtpSv39, vmid, g_pool); space.map_page(...);
  // lookups use space.ctx and addresses from space.pages.
  class alp_space;
    alp_mem_image mem;
    alp_page_pool pool;
    alp_page_pool guest_pool;
    alp_pt_builder vs;
    alp_pt_builder g;
    xlate_ctx_t ctx;
    vaddr_t pages[$];
    page_size_e sizes[$];
    int va_bits;
    int gpa_bits;
    ppn_t next_guest_ppn;

    function new(alp_mem_image mem, alp_page_pool pool);
      this.mem = mem;
      this.pool = pool;
      vs = null;
      g = null;
      ctx = '0;
    endfunction

    // Machine mode or satp Bare
    function void bare(priv_e priv = PRIV_M);
      ctx = '0;
      ctx.priv = priv;
      va_bits = PaWidth;
    endfunction

    // Single-stage Sv39 or Sv48
    function void single(atp_mode_t mode, asid_t asid, priv_e priv = PRIV_S, bit adue = 1'b1);
      vs = new(mem, pool, mode, 0);
      ctx = ctx_single(mode, vs.root(), asid, priv, adue);
      va_bits = (mode == AtpSv48) ? Sv48VaBits : Sv39VaBits;
    endfunction

    // Two-stage, or G-stage only when vs_mode is Bare
    function void guest(atp_mode_t vs_mode, asid_t asid, atp_mode_t g_mode, vmid_t vmid,
                        alp_page_pool guest_tables, priv_e priv = PRIV_S, bit adue = 1'b1);
      g = new(mem, pool, g_mode, 1);
      guest_pool = guest_tables;
      gpa_bits = (g_mode == AtpSv48) ? Sv48x4GpaBits : Sv39x4GpaBits;
      next_guest_ppn = ppn_t'(44'h40000);
      if (vs_mode != AtpBare) begin
        vs = new(mem, guest_tables, vs_mode, 0);
        vs.attach_gstage(g, alp_pte_flags("VRWUAD"));
        va_bits = (vs_mode == AtpSv48) ? Sv48VaBits : Sv39VaBits;
      end else begin
        va_bits = gpa_bits;
      end
      ctx = ctx_guest(vs_mode, (vs != null) ? vs.root() : '0, asid, g_mode, g.root(), vmid, priv,
                      adue);
    endfunction

    // Canonical address from random bits
    function vaddr_t canonical(vaddr_t raw);
      vaddr_t va = raw & ((vaddr_t'(1) << va_bits) - 1);
      if (ctx.virt && vs == null) return va;
      if (va[va_bits-1]) va = va | ~((vaddr_t'(1) << va_bits) - 1);
      return va;
    endfunction

    // Random page-aligned address for a page of one size
    function vaddr_t random_va(page_size_e size);
      vaddr_t raw = {$urandom, $urandom};
      raw = raw & ~((vaddr_t'(alp_size_pages(size)) << PageOffsetWidth) - 1);
      return canonical(raw);
    endfunction

    // Map a page; the G-stage (if any) backs it with pages of g_size
    function void map_page(vaddr_t va, ppn_t ppn, page_size_e size, pte_t leaf,
                           page_size_e g_size = SIZE_4K, pte_t g_leaf = alp_pte_flags("VRWXUAD"));
      ppn_t host = ppn & ~ppn_t'(alp_size_pages(size) - 1);
      if (g == null) begin
        vs.map(va, host, size, leaf);
      end else if (vs == null) begin
        g.map(va, host, size, g_leaf);
      end else begin
        page_size_e piece = (size == SIZE_1G && g_size < SIZE_2M) ? SIZE_2M : g_size;
        longint unsigned span = alp_size_pages(size > piece ? size : piece);
        longint unsigned step = alp_size_pages(piece);
        ppn_t gppn = guest_page(span);
        host = ppn & ~ppn_t'(span - 1);
        vs.map(va, gppn + ppn_t'(span > alp_size_pages(size) ? (ppn & ppn_t'(span - 1)) &
               ~ppn_t'(alp_size_pages(size) - 1) : 0), size, leaf);
        for (longint unsigned i = 0; i < span; i += step) begin
          g.map(vaddr_t'(gppn + ppn_t'(i)) << PageOffsetWidth, host + ppn_t'(i), piece, g_leaf);
        end
      end
      pages.push_back(va);
      sizes.push_back(size);
    endfunction

    // Fresh guest-physical range of count pages, aligned to its size
    function ppn_t guest_page(longint unsigned count);
      ppn_t ppn = (next_guest_ppn + ppn_t'(count - 1)) & ~ppn_t'(count - 1);
      next_guest_ppn = ppn + ppn_t'(count);
      return ppn;
    endfunction

    // Random 4 KiB piece of a mapped page
    function vaddr_t random_lookup_va(int index = -1);
      int pick = (index >= 0) ? index : int'($urandom_range(pages.size() - 1, 0));
      longint unsigned count = alp_size_pages(sizes[pick]);
      vaddr_t offset = vaddr_t'($urandom_range(int'(count - 1), 0)) << PageOffsetWidth;
      return pages[pick] + offset + vaddr_t'($urandom_range(4095, 0));
    endfunction
  endclass

  // Translation contexts
  function automatic xlate_ctx_t ctx_machine();
    xlate_ctx_t ctx = '0;
    ctx.priv = PRIV_M;
    return ctx;
  endfunction

  function automatic xlate_ctx_t ctx_single(atp_mode_t mode, ppn_t root, asid_t asid,
                                            priv_e priv = PRIV_S, bit adue = 1'b1);
    xlate_ctx_t ctx = '0;
    ctx.priv = priv;
    ctx.satp_mode = mode;
    ctx.satp_ppn = root;
    ctx.satp_asid = asid;
    ctx.adue = adue;
    ctx.pbmte = 1'b1;
    return ctx;
  endfunction

  function automatic xlate_ctx_t ctx_guest(atp_mode_t vs_mode, ppn_t vs_root, asid_t asid,
                                           atp_mode_t g_mode, ppn_t g_root, vmid_t vmid,
                                           priv_e priv = PRIV_S, bit adue = 1'b1);
    xlate_ctx_t ctx = '0;
    ctx.priv = priv;
    ctx.virt = 1'b1;
    ctx.vsatp_mode = vs_mode;
    ctx.vsatp_ppn = vs_root;
    ctx.vsatp_asid = asid;
    ctx.hgatp_mode = g_mode;
    ctx.hgatp_ppn = g_root;
    ctx.hgatp_vmid = vmid;
    ctx.adue = adue;
    ctx.vs_adue = adue;
    ctx.pbmte = 1'b1;
    ctx.vs_pbmte = 1'b1;
    return ctx;
  endfunction

endpackage
