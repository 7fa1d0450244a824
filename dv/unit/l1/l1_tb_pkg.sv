// L1 unit testbench reference
package l1_tb_pkg;
  import alp_pkg::*;

  // Translation contexts used by the tests
  localparam int CtxBare = 0;
  localparam int CtxSv39 = 1;
  localparam int CtxSv48 = 2;
  localparam int CtxTwo = 3;
  localparam int CtxGuestOnly = 4;
  localparam int CtxTwoSv48 = 5;
  localparam int NumCtx = 6;

  localparam longint unsigned PageBytes = 64'h1000;
  localparam longint unsigned GigaBytes = 64'h4000_0000;

  function automatic longint unsigned size_bytes(page_size_e size);
    case (size)
      SIZE_64K: return 64'h1_0000;
      SIZE_2M:  return 64'h20_0000;
      SIZE_1G:  return GigaBytes;
      SIZE_512G: return 64'd512 * GigaBytes;
      default:  return PageBytes;
    endcase
  endfunction

  function automatic page_size_e min_size(page_size_e a, page_size_e b);
    return (a < b) ? a : b;
  endfunction

  // Leaf of a VS-stage or single-stage table
  typedef struct {
    longint unsigned va_base;
    page_size_e size;
    longint unsigned out_base;
    bit r;
    bit w;
    bit x;
    bit u;
    bit g;
    bit d;
    pbmt_e pbmt;
    fault_e walk_fault;
    bit implicit;
    bit implicit_write;
    longint unsigned fault_gpa;
    fault_e leaf_fault;
  } vs_leaf_t;

  // Run of equal G-stage leaves mapping guest-physical to host-physical
  typedef struct {
    longint unsigned gpa_base;
    longint unsigned span;
    page_size_e size;
    longint unsigned host_base;
    bit r;
    bit w;
    bit x;
    bit u;
    bit d;
    pbmt_e pbmt;
  } g_run_t;

  // Tag attributes of a host-physical byte range
  typedef struct {
    longint unsigned first;
    longint unsigned last;
    tag_attr_t attr;
    bit fault;
  } tag_range_t;

  // Outcome of a translation as the ISA defines it
  typedef struct {
    bit range_fault;
    fault_e range_kind;
    fault_e walk_fault;
    fault_stage_e fault_stage;
    bit implicit;
    bit implicit_write;
    longint unsigned fault_gpa;
    bit has_vs;
    vs_leaf_t vs;
    bit has_g;
    g_run_t g;
    longint unsigned gpa;
    longint unsigned pa;
    page_size_e size;
    page_size_e leaf_size;
    pbmt_e pbmt;
    tag_attr_t tag_attr;
  } xlate_t;

  // Privilege, SUM and MXR of one lookup
  typedef struct {
    priv_e priv;
    bit sum;
    bit mxr;
    bit vs_sum;
    bit vs_mxr;
  } perm_mode_t;

  function automatic cause_e fault_cause(fault_e kind, access_e access);
    case (kind)
      FAULT_ACCESS:
      return (access == ACC_FETCH) ? CAUSE_FETCH_ACCESS :
          (access == ACC_LOAD) ? CAUSE_LOAD_ACCESS : CAUSE_STORE_ACCESS;
      FAULT_GUEST:
      return (access == ACC_FETCH) ? CAUSE_FETCH_GUEST :
          (access == ACC_LOAD) ? CAUSE_LOAD_GUEST : CAUSE_STORE_GUEST;
      default:
      return (access == ACC_FETCH) ? CAUSE_FETCH_PAGE :
          (access == ACC_LOAD) ? CAUSE_LOAD_PAGE : CAUSE_STORE_PAGE;
    endcase
  endfunction

  function automatic bit is_store(access_e access);
    return access == ACC_STORE || access == ACC_AMO;
  endfunction

  function automatic vs_leaf_t empty_leaf();
    vs_leaf_t leaf;
    leaf.va_base = 0;
    leaf.size = SIZE_4K;
    leaf.out_base = 0;
    leaf.r = 0;
    leaf.w = 0;
    leaf.x = 0;
    leaf.u = 0;
    leaf.g = 0;
    leaf.d = 0;
    leaf.pbmt = PBMT_PMA;
    leaf.walk_fault = FAULT_NONE;
    leaf.implicit = 0;
    leaf.implicit_write = 0;
    leaf.fault_gpa = 0;
    leaf.leaf_fault = FAULT_NONE;
    return leaf;
  endfunction

  function automatic g_run_t empty_run();
    g_run_t run;
    run.gpa_base = 0;
    run.span = 0;
    run.size = SIZE_4K;
    run.host_base = 0;
    run.r = 0;
    run.w = 0;
    run.x = 0;
    run.u = 0;
    run.d = 0;
    run.pbmt = PBMT_PMA;
    return run;
  endfunction

  // Page tables, G-stage runs and tag ranges of one moment
  class l1_world;
    xlate_ctx_t base_ctx[NumCtx];
    vs_leaf_t vs[NumCtx][$];
    g_run_t g[NumCtx][$];
    tag_range_t tags[$];

    function l1_world copy();
      l1_world other;
      other = new();
      other.base_ctx = base_ctx;
      for (int ctx = 0; ctx < NumCtx; ctx++) begin
        other.vs[ctx] = vs[ctx];
        other.g[ctx]  = g[ctx];
      end
      other.tags = tags;
      return other;
    endfunction

    function regime_e regime_of(int ctx);
      return alp_regime(base_ctx[ctx]);
    endfunction

    // Tag attributes of a host page, and whether a range is uniform
    function tag_attr_t tag_at(longint unsigned pa);
      tag_attr_t attr;
      attr = '0;
      foreach (tags[index]) begin
        if (pa >= tags[index].first && pa <= tags[index].last) attr = tags[index].attr;
      end
      return attr;
    endfunction

    function bit tags_uniform(longint unsigned first, longint unsigned last);
      foreach (tags[index]) begin
        if (tags[index].first <= last && tags[index].last >= first &&
            (tags[index].first > first || tags[index].last < last)) begin
          return 0;
        end
      end
      return 1;
    endfunction

    function bit find_vs(int ctx, longint unsigned va, output vs_leaf_t leaf);
      for (int index = 0; index < vs[ctx].size(); index++) begin
        if (va >= vs[ctx][index].va_base && va - vs[ctx][index].va_base < size_bytes(
                vs[ctx][index].size
            )) begin
          leaf = vs[ctx][index];
          return 1;
        end
      end
      leaf = vs[ctx].size() > 0 ? vs[ctx][0] : leaf;
      return 0;
    endfunction

    function bit find_g(int ctx, longint unsigned gpa, output g_run_t run);
      for (int index = 0; index < g[ctx].size(); index++) begin
        if (gpa >= g[ctx][index].gpa_base && gpa - g[ctx][index].gpa_base < g[ctx][index].span) begin
          run = g[ctx][index];
          return 1;
        end
      end
      run = g[ctx].size() > 0 ? g[ctx][0] : run;
      return 0;
    endfunction

    // Canonical form and address range, checked before any walk
    function bit range_check(int ctx, longint unsigned va, output fault_e kind);
      xlate_ctx_t c;
      longint signed sva;
      c = base_ctx[ctx];
      sva = va;
      kind = FAULT_NONE;
      case (regime_of(
          ctx
      ))
        REGIME_BARE: if ((va >> PaWidth) != 0) kind = FAULT_ACCESS;
        REGIME_GONLY: begin
          if (c.hgatp_mode == AtpSv39 && (va >> 41) != 0) kind = FAULT_GUEST;
          if (c.hgatp_mode == AtpSv48 && (va >> 50) != 0) kind = FAULT_GUEST;
        end
        default: begin
          int bits;
          bits = ((regime_of(ctx) == REGIME_TWO ? c.vsatp_mode : c.satp_mode) == AtpSv48) ? 48 : 39;
          if ((sva >>> (bits - 1)) != 0 && (sva >>> (bits - 1)) != -1) kind = FAULT_PAGE;
        end
      endcase
      return kind != FAULT_NONE;
    endfunction

    // Walk a lookup to its leaf or to the fault that every access meets
    function xlate_t translate(int ctx, longint unsigned va);
      xlate_t t;
      regime_e regime;
      page_size_e vs_size;
      longint unsigned span;
      longint unsigned base;
      t.range_fault = 0;
      t.range_kind = FAULT_NONE;
      t.walk_fault = FAULT_NONE;
      t.fault_stage = FAULT_AT_WALK;
      t.implicit = 0;
      t.implicit_write = 0;
      t.fault_gpa = 0;
      t.has_vs = 0;
      t.vs = empty_leaf();
      t.has_g = 0;
      t.g = empty_run();
      t.gpa = 0;
      t.pa = 0;
      t.size = SIZE_4K;
      t.leaf_size = SIZE_4K;
      t.pbmt = PBMT_PMA;
      t.tag_attr = '0;
      regime = regime_of(ctx);
      t.range_fault = range_check(ctx, va, t.range_kind);
      if (t.range_fault) return t;

      if (regime == REGIME_BARE) begin
        t.pa = va;
        t.size = SIZE_1G;
        t.leaf_size = SIZE_1G;
      end else begin
        if (regime == REGIME_SINGLE || regime == REGIME_TWO) begin
          t.has_vs = find_vs(ctx, va, t.vs);
          if (!t.has_vs) begin
            t.walk_fault = FAULT_PAGE;
            return t;
          end
          if (t.vs.walk_fault != FAULT_NONE) begin
            t.walk_fault = t.vs.walk_fault;
            t.implicit = t.vs.implicit;
            t.implicit_write = t.vs.implicit_write;
            t.fault_gpa = t.vs.fault_gpa;
            return t;
          end
          t.gpa   = t.vs.out_base + (va - t.vs.va_base);
          vs_size = t.vs.size;
          t.pbmt  = t.vs.pbmt;
          if (t.vs.leaf_fault != FAULT_NONE) begin
            t.walk_fault  = t.vs.leaf_fault;
            t.fault_stage = FAULT_AFTER_VS;
            return t;
          end
        end else begin
          t.gpa   = va;
          vs_size = SIZE_1G;
        end

        if (regime == REGIME_SINGLE) begin
          t.pa = t.gpa;
          t.size = vs_size;
          t.leaf_size = vs_size;
        end else begin
          t.has_g = find_g(ctx, t.gpa, t.g);
          if (!t.has_g || !t.g.u) begin
            t.walk_fault  = FAULT_GUEST;
            t.fault_stage = FAULT_AFTER_VS;
            t.fault_gpa   = t.gpa;
            return t;
          end
          t.pa = t.g.host_base + (t.gpa - t.g.gpa_base);
          t.size = min_size(vs_size, t.g.size);
          t.leaf_size = (regime == REGIME_GONLY) ? t.g.size : vs_size;
          if (t.g.pbmt != PBMT_PMA) t.pbmt = t.g.pbmt;
        end
      end

      // An entry holds at most the 1 GiB piece of a larger leaf
      if (t.size > SIZE_1G) t.size = SIZE_1G;

      // Fracture a page whose tag attributes are not uniform
      span = size_bytes(t.size);
      base = t.pa & ~(span - 1);
      if (!tags_uniform(base, base + span - 1)) t.size = SIZE_4K;
      t.tag_attr = tag_at(t.pa);

      // A reserved tag encoding is an access fault after both leaves
      foreach (tags[index]) begin
        if (tags[index].fault && t.pa >= tags[index].first && t.pa <= tags[index].last) begin
          t.walk_fault  = FAULT_ACCESS;
          t.fault_stage = FAULT_AFTER_LEAF;
        end
      end
      return t;
    endfunction

    // VS-stage or single-stage leaf permissions of one access
    function bit vs_permits(xlate_t t, regime_e regime, access_e access, bit hlvx,
                            perm_mode_t mode);
      bit sum;
      bit mxr;
      bit ok;
      sum = (regime == REGIME_TWO) ? mode.vs_sum : mode.sum;
      mxr = (regime == REGIME_TWO) ? (mode.vs_mxr || mode.mxr) : mode.mxr;
      if (mode.priv == PRIV_U) ok = t.vs.u;
      else ok = !t.vs.u || (sum && access != ACC_FETCH);
      if (access == ACC_FETCH) return ok && t.vs.x;
      if (is_store(access)) return ok && t.vs.w && t.vs.r;
      if (hlvx) return ok && t.vs.x;
      return ok && (t.vs.r || (mxr && t.vs.x));
    endfunction

    // G-stage leaf permissions, MXR from mstatus only
    function bit g_permits(xlate_t t, access_e access, bit hlvx, perm_mode_t mode);
      if (access == ACC_FETCH) return t.g.x;
      if (is_store(access)) return t.g.w && t.g.r;
      if (hlvx) return t.g.x;
      return t.g.r || (mode.mxr && t.g.x);
    endfunction

    // Expected response of a lookup, written from the privileged specification
    function lookup_rsp_t expected_response(int ctx, lookup_req_t req, perm_mode_t mode);
      lookup_rsp_t rsp;
      xlate_t t;
      regime_e regime;
      access_e access;
      bit store;
      xlate_ctx_t c;
      rsp = '0;
      rsp.tag = req.tag;
      access = req.access;
      store = is_store(access);
      c = base_ctx[ctx];
      regime = regime_of(ctx);
      t = translate(ctx, req.vaddr);

      if (t.range_fault) begin
        rsp.fault = 1;
        rsp.cause = fault_cause(t.range_kind, access);
        rsp.tval  = req.vaddr;
        if (t.range_kind == FAULT_GUEST) rsp.gpa = req.vaddr;
        return rsp;
      end

      // Faults before the leaf meet every access
      if (t.walk_fault != FAULT_NONE && t.fault_stage == FAULT_AT_WALK)
        return walk_response(rsp, t, req);

      // VS stage: U bit against the privilege, then the access type, then A and D
      if (t.has_vs) begin
        if (!vs_permits(t, regime, access, req.hlvx, mode)) begin
          rsp.fault = 1;
          rsp.cause = fault_cause(FAULT_PAGE, access);
          rsp.tval  = req.vaddr;
          return rsp;
        end
        if (store && !t.vs.d && !((regime == REGIME_TWO) ? c.vs_adue : c.adue)) begin
          rsp.fault = 1;
          rsp.cause = fault_cause(FAULT_PAGE, access);
          rsp.tval  = req.vaddr;
          return rsp;
        end
      end
      if (t.walk_fault != FAULT_NONE && t.fault_stage == FAULT_AFTER_VS)
        return walk_response(rsp, t, req);

      // G stage: every access is checked as a user access
      if (t.has_g) begin
        if (!g_permits(t, access, req.hlvx, mode) || (store && !t.g.d && !c.adue)) begin
          rsp.fault = 1;
          rsp.cause = fault_cause(FAULT_GUEST, access);
          rsp.tval  = req.vaddr;
          rsp.gpa   = t.gpa;
          return rsp;
        end
      end
      if (t.walk_fault != FAULT_NONE) return walk_response(rsp, t, req);

      rsp.paddr = paddr_t'(t.pa);
      rsp.pbmt = t.pbmt;
      rsp.tag_attr = t.tag_attr;
      return rsp;
    endfunction

    // Response to a fault of the walk itself
    function lookup_rsp_t walk_response(lookup_rsp_t rsp, xlate_t t, lookup_req_t req);
      rsp.fault = 1;
      rsp.cause = fault_cause(t.walk_fault, req.access);
      rsp.tval  = req.vaddr;
      if (t.walk_fault == FAULT_GUEST) begin
        rsp.gpa = t.implicit ? t.fault_gpa : t.gpa;
        rsp.implicit = t.implicit;
        rsp.implicit_write = t.implicit_write;
      end
      return rsp;
    endfunction

    // Walk result for a miss, A/D updated as Svadu or Svade says
    function fill_t walk(int ctx, miss_req_t miss, perm_mode_t mode, core_id_t core, epoch_t epoch);
      fill_t fill;
      xlate_t t;
      regime_e regime;
      longint unsigned va;
      bit store;
      bit vs_store;
      bit vs_clean;
      bit g_store;
      fill = '0;
      va = {miss.vpn, 12'h000};
      regime = regime_of(ctx);
      store = is_store(miss.access);
      t = translate(ctx, va);
      fill.epoch = epoch;
      fill.fault.kind = FAULT_NONE;
      fill.store_fault.kind = FAULT_NONE;

      // Leaves known before a fault travel with it
      if (t.walk_fault != FAULT_NONE && t.fault_stage != FAULT_AFTER_LEAF) begin
        fill.fault.kind = t.walk_fault;
        fill.fault.stage = t.fault_stage;
        fill.fault.implicit = t.implicit;
        fill.fault.implicit_write = t.implicit_write;
        fill.fault.gpa = t.implicit ? t.fault_gpa : t.gpa;
        fill.entry.regime = regime;
        fill.entry.vpn = miss.vpn[EntryVpnWidth-1:0];
        fill.entry.global_page = t.has_vs && t.vs.g;
        fill.entry.vs_perm = '{r: t.vs.r, w: t.vs.w, x: t.vs.x, u: t.vs.u, d: t.vs.d};
        fill.entry.g_perm = '{r: t.g.r, w: t.g.w, x: t.g.x, d: t.g.d};
        fill.gpa_vpn = vpn_t'(t.gpa >> 12);
        if (store && t.fault_stage != FAULT_AT_WALK && t.has_vs && !t.vs.d && !vs_adue(
                ctx
            ) && vs_permits(
                t, regime, miss.access, miss.hlvx, mode
            )) begin
          fill.store_fault.kind  = FAULT_PAGE;
          fill.store_fault.stage = FAULT_AFTER_VS;
        end
        return fill;
      end

      // A store that passes its first-stage permissions sets D there, or meets Svade, before
      // the G stage is looked at
      vs_store = store && t.has_vs && !t.vs.d;
      if (vs_store && vs_permits(t, regime, miss.access, miss.hlvx, mode)) begin
        if (vs_adue(ctx)) begin
          set_dirty(ctx, va, 1, 0);
        end else begin
          fill.store_fault.kind  = FAULT_PAGE;
          fill.store_fault.stage = FAULT_AFTER_VS;
        end
      end
      t = translate(ctx, va);
      vs_clean = !t.has_vs || (t.vs.d && vs_permits(t, regime, miss.access, miss.hlvx, mode));
      g_store = store && fill.store_fault.kind == FAULT_NONE && t.has_g && !t.g.d;
      if (g_store && vs_clean && g_permits(t, miss.access, miss.hlvx, mode)) begin
        if (base_ctx[ctx].adue) begin
          set_dirty(ctx, va, 0, 1);
          t = translate(ctx, va);
        end else begin
          fill.store_fault.kind  = FAULT_GUEST;
          fill.store_fault.stage = FAULT_AFTER_LEAF;
          fill.store_fault.gpa   = t.gpa & ~64'hfff;
        end
      end
      fill.entry.regime = regime;
      fill.entry.global_page = t.has_vs && t.vs.g;
      fill.entry.asid = (regime == REGIME_SINGLE || regime == REGIME_TWO) ?
          alp_asid(base_ctx[ctx]) : '0;
      fill.entry.vmid = base_ctx[ctx].virt ? base_ctx[ctx].hgatp_vmid : '0;
      fill.entry.core = core;
      fill.entry.vpn = (regime == REGIME_BARE) ? '0 : miss.vpn[EntryVpnWidth-1:0];
      fill.entry.size = t.size;
      fill.entry.leaf_size = t.leaf_size;
      fill.entry.ppn = ppn_t'(t.pa >> 12);
      fill.entry.vs_perm = '{r: t.vs.r, w: t.vs.w, x: t.vs.x, u: t.vs.u, d: t.vs.d};
      fill.entry.g_perm = '{r: t.g.r, w: t.g.w, x: t.g.x, d: t.g.d};
      fill.entry.pbmt = t.pbmt;
      fill.entry.tag_attr = t.tag_attr;
      fill.gpa_vpn = vpn_t'(t.gpa >> 12);
      if (t.walk_fault != FAULT_NONE) begin
        fill.fault.kind  = t.walk_fault;
        fill.fault.stage = t.fault_stage;
      end
      return fill;
    endfunction

    // Svadu for VS-stage or single-stage updates
    function bit vs_adue(int ctx);
      return (regime_of(ctx) == REGIME_TWO) ? base_ctx[ctx].vs_adue : base_ctx[ctx].adue;
    endfunction

    // Hardware D update of the leaves of one translation
    function void set_dirty(int ctx, longint unsigned va, bit vs_stage, bit g_stage);
      xlate_t t;
      t = translate(ctx, va);
      for (int index = 0; index < vs[ctx].size(); index++) begin
        if (vs_stage && t.has_vs && vs[ctx][index].va_base == t.vs.va_base) vs[ctx][index].d = 1;
      end
      for (int index = 0; index < g[ctx].size(); index++) begin
        if (g_stage && t.has_g && g[ctx][index].gpa_base == t.g.gpa_base) g[ctx][index].d = 1;
      end
    endfunction
  endclass

endpackage
