// Reference model walk and answer against predict
/* verilator lint_off UNUSEDSIGNAL */
module alp_ref_consistency;
  import alp_pkg::*;
  import alp_ref_pkg::*;

  localparam int unsigned DefaultCases = 20000;
  localparam int unsigned WaitersPerWalk = 4;
  localparam int unsigned ProgressEvery = 2000;
  localparam longint unsigned WatchdogSteps = 1000000;
  localparam int unsigned MaxReported = 8;

  // Memory layout
  localparam ppn_t HostTablePpn = 44'h80000;
  localparam ppn_t GuestTablePpn = 44'h10000;
  localparam ppn_t HostDataPpn = 44'h800_0000;
  localparam ppn_t GuestDataPpn = 44'h1000_0000;
  localparam longint unsigned PoolPages = 4096;
  localparam paddr_t TagBase = 56'h7000_0000;
  localparam ppn_t TagDescPpn = 44'h78000;

  typedef enum int {
    CASE_BARE,
    CASE_SINGLE,
    CASE_TWO,
    CASE_TWO_GBARE,
    CASE_GONLY
  } case_kind_e;

  alp_mem_image mem;
  alp_ref_model model;
  int unsigned cases;
  int unsigned compared;
  int unsigned replays;
  int unsigned disagreements;
  int unsigned successes;
  int unsigned stage_count[3];
  int unsigned kind_count[5];
  int unsigned class_count[string];
  longint unsigned step;

  // Stop a run that hangs
  initial begin
    for (longint unsigned i = 0; i < WatchdogSteps; i++) #1;
    $fatal(1, "FAIL alp_ref_consistency: watchdog after %0d steps", WatchdogSteps);
  end

  // Random number below limit
  function automatic int unsigned pick(int unsigned limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  // True with a chance of percent in a hundred
  function automatic bit chance(int unsigned percent);
    return pick(100) < percent;
  endfunction

  // Random PTE bits, mostly valid leaves
  function automatic pte_t random_leaf(bit g_stage);
    pte_t leaf = '0;
    leaf.v = chance(92);
    leaf.r = chance(70);
    leaf.w = chance(55);
    leaf.x = chance(45);
    if (!leaf.r && !leaf.w && !leaf.x) leaf.r = 1'b1;
    leaf.u = g_stage ? chance(88) : chance(50);
    leaf.g = chance(20);
    leaf.a = chance(70);
    leaf.d = chance(60);
    if (chance(15)) leaf.pbmt = pbmt_e'(pick(4));
    if (chance(3)) leaf.reserved = 7'(1 << pick(7));
    return leaf;
  endfunction

  // Flags of the G-stage pages that hold VS tables
  function automatic pte_t random_table_flags();
    pte_t flags = alp_pte_flags("VRWUAD");
    if (chance(8)) flags.w = 1'b0;
    if (chance(8)) flags.a = 1'b0;
    if (chance(10)) flags.d = 1'b0;
    if (chance(3)) flags.u = 1'b0;
    if (chance(3)) begin
      flags.r = 1'b0;
      flags.w = 1'b0;
      flags.x = 1'b1;
    end
    return flags;
  endfunction

  // Random address bits of a page at a level, sometimes misaligned
  function automatic ppn_t random_page(ppn_t base, int unsigned level, bit napot);
    ppn_t page = base + ppn_t'($urandom_range((1 << 18) - 1, 0));
    if (level > 0 && !chance(8)) page &= ~ppn_t'((64'd1 << (LevelIndexWidth * level)) - 1);
    if (napot) page = {page[PpnWidth-1:NapotPpnBits], chance(90) ? NapotPpnCode : 4'(pick(16))};
    return page;
  endfunction

  // Leaf level: 0 4 KiB or 64 KiB, 1 2 MiB, 2 1 GiB, 3 512 GiB on Sv48
  function automatic int unsigned random_level(atp_mode_t mode);
    int unsigned roll = pick(100);
    if (mode == AtpSv48 && roll < 6) return 3;
    if (roll < 50) return 0;
    if (roll < 75) return 1;
    return 2;
  endfunction

  // Canonical VA of a mode, sometimes not
  function automatic vaddr_t random_va(atp_mode_t mode);
    int unsigned va_bits = (mode == AtpSv48) ? Sv48VaBits : Sv39VaBits;
    vaddr_t va = {$urandom, $urandom};
    va &= (vaddr_t'(1) << va_bits) - 1;
    if (va[va_bits-1]) va |= ~((vaddr_t'(1) << va_bits) - 1);
    if (chance(3)) va ^= vaddr_t'(1) << (va_bits + pick(64 - va_bits));
    return va;
  endfunction

  // Write one leaf of a builder, corrupting a table on the way now and then
  // Returns the page the leaf gives for va.
  function automatic ppn_t place_leaf(alp_pt_builder pt, vaddr_t va, ppn_t base, bit g_stage);
    int unsigned level = random_level(pt.mode);
    bit napot = level == 0 && chance(25);
    pte_t leaf = random_leaf(g_stage);
    ppn_t page = random_page(base, level, napot);
    ppn_t offset_mask = napot ? ppn_t'(15) : ppn_t'((64'd1 << (LevelIndexWidth * level)) - 1);
    leaf.n = napot || (level > 0 && chance(2));
    pt.map_level(va, page, level, leaf);
    if (chance(6) && level + 1 < pt.levels()) begin
      int unsigned bad_level = level + 1 + pick(pt.levels() - level - 1);
      pte_t pointer = pt.read_raw(va, bad_level);
      case (pick(6))
        0: pointer.v = 1'b0;
        1: pointer.a = 1'b1;
        2: pointer.d = 1'b1;
        3: pointer.u = 1'b1;
        4: pointer.n = 1'b1;
        default: pointer.w = 1'b1;
      endcase
      pt.write_raw(va, bad_level, pointer);
    end
    return (page & ~offset_mask) | (ppn_t'(va[PaWidth-1:PageOffsetWidth]) & offset_mask);
  endfunction

  // Tag table for a host page: uniform, per page or reserved encodings
  function automatic ctrl_t random_tags(ppn_t host_page);
    ctrl_t ctrl = '0;
    longint unsigned region = longint'(host_page) >> 9;
    tag_summary_t summary = '0;
    tag_desc_t desc = '0;
    paddr_t desc_block = paddr_t'(TagDescPpn) << PageOffsetWidth;
    if (!chance(35)) return ctrl;
    ctrl.tag_enable = 1'b1;
    ctrl.tag_base = TagBase;
    ctrl.tag_regions = TagRegionsWidth'(chance(85) ? region + 1 : region);
    if (chance(60)) begin
      summary.uniform = 1'b1;
      summary.mode = tag_mode_e'(pick(4));
      summary.granule = tag_granule_e'(chance(90) ? pick(3) : 3);
      summary.storage = chance(50);
    end else begin
      summary.desc_base = TagDescBaseWidth'(desc_block >> TagDescAlignWidth);
      desc.mode = tag_mode_e'(pick(4));
      desc.granule = tag_granule_e'(chance(90) ? pick(3) : 3);
      desc.storage = chance(50);
      if (chance(4)) desc.reserved = 11'(1 << pick(11));
      mem.write16(desc_block + paddr_t'(host_page[8:0]) * 2, desc);
    end
    if (chance(3)) summary.reserved_low = 4'(1 << pick(4));
    mem.write64(TagBase + paddr_t'(region * 8), summary);
    return ctrl;
  endfunction

  // Refuse one read or one AtomicCompare the walk would make
  function automatic void random_denials(walk_req_t request, ctrl_t ctrl);
    alp_walk_result probe = model.walk(request);
    paddr_t addr;
    void'(model.tag_join(probe.fill, ctrl));
    if (chance(10) && probe.reads.size() + model.reads.size() != 0) begin
      int unsigned which = pick(probe.reads.size() + model.reads.size());
      addr = (which < probe.reads.size()) ? probe.reads[which] :
          model.reads[which-probe.reads.size()];
      model.deny(addr, addr | 7, 1'b1, 1'b0);
    end
    if (chance(15) && probe.updates.size() != 0) begin
      addr = probe.updates[pick(probe.updates.size())].addr;
      model.deny(addr, addr | 7, 1'b0, 1'b1);
    end
  endfunction

  // Context and tables of one random case; returns the walk's VA
  function automatic vaddr_t build_case(case_kind_e kind, output xlate_ctx_t ctx);
    alp_page_pool host_pool = new(HostTablePpn, PoolPages);
    alp_page_pool guest_pool = new(GuestTablePpn, PoolPages);
    alp_pt_builder g;
    alp_pt_builder pt;
    atp_mode_t mode = chance(50) ? AtpSv48 : AtpSv39;
    atp_mode_t g_mode = chance(50) ? AtpSv48 : AtpSv39;
    vaddr_t va;
    vaddr_t gpa;
    ppn_t page;
    ctx = '0;
    ctx.priv = chance(50) ? PRIV_S : PRIV_U;
    ctx.satp_asid = 16'h0011;
    ctx.vsatp_asid = 16'h0022;
    ctx.hgatp_vmid = 14'h0033;
    ctx.adue = chance(65);
    ctx.vs_adue = chance(65);
    ctx.pbmte = chance(60);
    ctx.vs_pbmte = chance(60);
    ctx.mxr = chance(30);

    case (kind)
      CASE_BARE: begin
        if (chance(50)) ctx.priv = PRIV_M;
        va = {$urandom, $urandom} & ((vaddr_t'(1) << PaWidth) - 1);
        if (chance(5)) va |= vaddr_t'(1) << (PaWidth + pick(XlenWidth - PaWidth));
        return va;
      end
      CASE_SINGLE: begin
        pt = new(mem, host_pool, mode, 1'b0);
        ctx.satp_mode = mode;
        ctx.satp_ppn = pt.root();
        va = random_va(mode);
        void'(place_leaf(pt, va, HostDataPpn, 1'b0));
        return va;
      end
      CASE_GONLY: begin
        g = new(mem, host_pool, g_mode, 1'b1);
        ctx.virt = 1'b1;
        ctx.hgatp_mode = g_mode;
        ctx.hgatp_ppn = g.root();
        va = (vaddr_t'(GuestDataPpn) << PageOffsetWidth) + vaddr_t'($urandom_range(32'h3fff_ffff, 0));
        if (chance(5)) va |= vaddr_t'(1) << (Sv39x4GpaBits + pick(XlenWidth - Sv39x4GpaBits));
        void'(place_leaf(g, va, HostDataPpn, 1'b1));
        return va;
      end
      default: begin
        ctx.virt = 1'b1;
        ctx.vs_sum = chance(50);
        ctx.vs_mxr = chance(30);
        ctx.vsatp_mode = mode;
        pt = new(mem, guest_pool, mode, 1'b0);
        if (kind == CASE_TWO) begin
          g = new(mem, host_pool, g_mode, 1'b1);
          ctx.hgatp_mode = g_mode;
          ctx.hgatp_ppn = g.root();
          pt.attach_gstage(g, random_table_flags());
        end
        ctx.vsatp_ppn = pt.root();
        va = random_va(mode);
        page = place_leaf(pt, va, GuestDataPpn, 1'b0);

        // G-stage mapping of the final guest-physical page
        gpa = vaddr_t'(page) << PageOffsetWidth;
        if (chance(4)) gpa |= vaddr_t'(1) << (Sv39x4GpaBits + pick(6));
        if (kind == CASE_TWO && chance(95)) void'(place_leaf(g, gpa, HostDataPpn, 1'b1));
        return va;
      end
    endcase
  endfunction

  // A waiter merged into the walk: the walk's context with other rights
  // A store or AMO waits only on a walk started for a store or AMO.
  function automatic lookup_req_t random_waiter(lookup_req_t walk_req, int unsigned index);
    lookup_req_t req = walk_req;
    req.tag = 8'(index);
    if (index == 0) return req;
    req.vaddr[PageOffsetWidth-1:0] = 12'(pick(4096) & ~7);
    req.access = access_e'(pick(4));
    if (!(walk_req.access inside {ACC_STORE, ACC_AMO}) && req.access inside {ACC_STORE, ACC_AMO}) begin
      req.access = chance(50) ? ACC_LOAD : ACC_FETCH;
    end
    req.hlvx = req.access == ACC_LOAD && req.ctx.virt && chance(25);
    if (req.ctx.priv != PRIV_M) req.ctx.priv = chance(50) ? PRIV_S : PRIV_U;
    req.ctx.sum = chance(50);
    req.ctx.vs_sum = chance(50);
    req.ctx.vs_mxr = chance(30);
    return req;
  endfunction

  // Run one case and compare every waiter
  task automatic run_case(int unsigned index);
    case_kind_e kind = case_kind_e'(pick(5));
    xlate_ctx_t ctx;
    lookup_req_t walk_req = '0;
    walk_req_t request = '0;
    ctrl_t ctrl;
    alp_walk_result result;
    fill_t fill;
    lookup_rsp_t expected;
    lookup_rsp_t seen;
    string diff;
    string key;

    mem = new();
    model = new(mem);
    walk_req.vaddr = build_case(kind, ctx);
    walk_req.access = access_e'(pick(4));
    walk_req.hlvx = walk_req.access == ACC_LOAD && ctx.virt && chance(20);
    walk_req.ctx = ctx;
    request.vpn = walk_req.vaddr[XlenWidth-1:PageOffsetWidth];
    request.access = walk_req.access;
    request.hlvx = walk_req.hlvx;
    request.ctx = ctx;
    kind_count[kind]++;

    // Tags of the page the walk reaches, then refusals
    result = model.walk(request);
    ctrl = '0;
    if (result.fill.fault.kind == FAULT_NONE) ctrl = random_tags(result.fill.entry.ppn);
    random_denials(request, ctrl);

    // Walk, tag join, then every waiter
    result = model.walk(request);
    fill = model.tag_join(result.fill, ctrl);
    if (fill.fault.kind == FAULT_NONE) successes++;
    else stage_count[fill.fault.stage]++;
    for (int unsigned w = 0; w < WaitersPerWalk; w++) begin
      lookup_req_t waiter = random_waiter(walk_req, w);
      seen = model.answer(waiter, fill);
      if (model.last_replay) begin
        replays++;
        continue;
      end
      expected = model.predict(waiter, ctrl);
      compared++;
      if (!model.rsp_match(expected, seen, diff)) begin
        key = $sformatf("case %s walk %s waiter %s: predict cause %0d, answer cause %0d",
                        kind.name(), walk_req.access.name(), waiter.access.name(),
                        expected.fault ? int'(expected.cause) : -1,
                        seen.fault ? int'(seen.cause) : -1);
        disagreements++;
        if (!class_count.exists(key)) begin
          class_count[key] = 0;
          if (class_count.num() <= MaxReported) begin
            $display("  disagreement in case %0d, %s", index, key);
            $display("    %s", diff);
            $display("    fill %s", model.fill_string(fill));
            $display("    walk priv %0d sum %0b/%0b mxr %0b/%0b adue %0b/%0b hlvx %0b, waiter priv %0d sum %0b/%0b mxr %0b/%0b hlvx %0b",
                     walk_req.ctx.priv, walk_req.ctx.sum, walk_req.ctx.vs_sum, walk_req.ctx.mxr,
                     walk_req.ctx.vs_mxr, walk_req.ctx.adue, walk_req.ctx.vs_adue, walk_req.hlvx,
                     waiter.ctx.priv, waiter.ctx.sum, waiter.ctx.vs_sum, waiter.ctx.mxr,
                     waiter.ctx.vs_mxr, waiter.hlvx);
          end
        end
        class_count[key]++;
      end
    end
  endtask

  // Run the cases
  initial begin
    int unsigned total;
    int unsigned seed;
    total = DefaultCases;
    seed = 1;
    void'($value$plusargs("cases=%d", total));
    void'($value$plusargs("model_seed=%d", seed));
    void'($urandom(seed));
    cases = 0;
    compared = 0;
    replays = 0;
    disagreements = 0;
    successes = 0;
    step = 0;
    $display("alp_ref_consistency: %0d random walks, answers against predictions", total);
    for (int unsigned i = 0; i < total; i++) begin
      run_case(i);
      cases++;
      #1;
      if ((i + 1) % ProgressEvery == 0) begin
        $display("  %0d walks, %0d answers compared, %0d disagreements", i + 1, compared,
                 disagreements);
      end
    end

    // Summary
    $display("alp_ref_consistency: regimes bare %0d single %0d two %0d two/G-bare %0d G-only %0d",
             kind_count[CASE_BARE], kind_count[CASE_SINGLE], kind_count[CASE_TWO],
             kind_count[CASE_TWO_GBARE], kind_count[CASE_GONLY]);
    $display("alp_ref_consistency: fills ok %0d, faults at walk %0d, after VS %0d, after leaf %0d",
             successes, stage_count[FAULT_AT_WALK], stage_count[FAULT_AFTER_VS],
             stage_count[FAULT_AFTER_LEAF]);
    $display("alp_ref_consistency: %0d answers compared, %0d replays, %0d disagreements",
             compared, replays, disagreements);
    foreach (class_count[key]) $display("  %6d  %s", class_count[key], key);
    if (disagreements != 0) $fatal(1, "FAIL alp_ref_consistency: %0d disagreements", disagreements);
    if (successes == 0 || stage_count[FAULT_AT_WALK] == 0 || stage_count[FAULT_AFTER_VS] == 0 ||
        stage_count[FAULT_AFTER_LEAF] == 0 || replays == 0) begin
      $fatal(1, "FAIL alp_ref_consistency: a class of fills was never generated");
    end
    $display("PASS alp_ref_consistency");
    $finish;
  end
endmodule
/* verilator lint_on UNUSEDSIGNAL */
