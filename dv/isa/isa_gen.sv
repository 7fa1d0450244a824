// ISA agreement image generator
/* verilator lint_off UNUSEDSIGNAL */
module isa_gen;
  import alp_pkg::*;
  import alp_ref_pkg::*;

  // Host memory of the emulated machine
  localparam paddr_t RamBase = 56'h8000_0000;
  localparam paddr_t GadgetBase = 56'h8020_0000;
  localparam paddr_t DataBase = 56'h8040_0000;
  localparam longint unsigned DataBytes = 64'h40_0000;
  localparam ppn_t HostPoolPpn = 44'h81000;
  localparam longint unsigned HostPoolPages = 64'h3000;
  localparam ppn_t GuestPoolPpn = 44'h20000;
  localparam int unsigned GuestPagesPerContext = 64;

  // Virtual and guest-physical layout
  localparam vaddr_t CodeVaSupervisor = 64'h8020_0000;
  localparam vaddr_t CodeVaUser = 64'h8021_0000;
  localparam vaddr_t CodeGpa = 64'h8020_0000;
  localparam vaddr_t GuestWindow = 64'h1_0000_0000;
  localparam vaddr_t GuestWindow512G = 64'h80_8000_0000;
  localparam int unsigned FirstSlotSv39 = 16;
  localparam int unsigned FirstSlotSv48 = 1;

  // Runtime encodings of a context
  localparam int unsigned PmpNone = 0;
  localparam int unsigned PmpNoAccess = 1;
  localparam int unsigned PmpReadOnly = 2;
  localparam int unsigned MaxWatches = 6;

  typedef enum int {
    CTX_BARE,
    CTX_SINGLE,
    CTX_TWO,
    CTX_GONLY
  } ctx_kind_e;

  typedef enum int {
    WINDOW_1G,
    WINDOW_2M,
    WINDOW_SMALL,
    WINDOW_512G
  } window_e;

  typedef struct {
    vaddr_t va;
    page_size_e size;
    paddr_t target;
    paddr_t leaf_table;
    pte_t leaf;
  } page_t;

  typedef struct {
    ctx_kind_e kind;
    atp_mode_t mode;
    atp_mode_t g_mode;
    ppn_t root;
    ppn_t g_root;
    asid_t asid;
    vmid_t vmid;
    window_e window;
    vaddr_t window_base;
    page_t pages[$];
    int unsigned pmp_kind;
    paddr_t pmp_page;
  } context_t;

  alp_mem_image mem;
  alp_ref_model model;
  alp_page_pool host_pool;
  context_t contexts[$];
  int unsigned seed;
  int unsigned context_count;
  int unsigned access_count;
  bit mxr_tables;
  bit table_no_write;
  bit vs_dirty;
  bit amo_only;
  bit d_refused;
  bit big_pages;
  string out_dir;
  int c_file;
  int expect_file;
  int unsigned counts[string];

  // Random number below limit
  function automatic int unsigned pick(int unsigned limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  // True with a chance of percent in a hundred
  function automatic bit chance(int unsigned percent);
    return pick(100) < percent;
  endfunction

  // Count one feature of the image
  function automatic void count(string name);
    if (!counts.exists(name)) counts[name] = 0;
    counts[name]++;
  endfunction

  // Bytes of a page size
  function automatic longint unsigned size_bytes(page_size_e size);
    return alp_size_pages(size) << PageOffsetWidth;
  endfunction

  // Guest-physical address of a host data address in a two-stage context
  function automatic vaddr_t guest_of(context_t ctx, paddr_t host);
    if (ctx.kind == CTX_SINGLE || ctx.kind == CTX_BARE) return vaddr_t'(host);
    return ctx.window_base + vaddr_t'(host - RamBase);
  endfunction

  // Random leaf flags of a stage-1 page
  function automatic pte_t random_leaf();
    pte_t leaf = alp_pte_flags("V");
    leaf.r = chance(75);
    leaf.w = leaf.r ? chance(55) : chance(4);
    leaf.x = chance(45);
    if (!leaf.r && !leaf.w && !leaf.x) leaf.x = 1'b1;
    leaf.u = chance(50);
    leaf.g = chance(15);
    leaf.a = chance(75);
    leaf.d = chance(60);
    if (chance(3)) leaf.v = 1'b0;
    if (chance(10)) leaf.pbmt = pbmt_e'(1 + pick(3));
    if (chance(3)) leaf.reserved = 7'(1 << pick(7));
    return leaf;
  endfunction

  // Random flags of a G-stage leaf, nearly always usable
  function automatic pte_t random_g_leaf(int unsigned fault_percent);
    pte_t leaf = alp_pte_flags("VRWXUAD");
    if (vs_dirty && chance(70)) return alp_pte_flags("VRXUAD");
    if (!chance(fault_percent)) return leaf;
    count("G-stage leaf with a fault bit");
    case (pick(8))
      0: leaf.w = 1'b0;
      1: leaf.x = 1'b0;
      2: leaf.u = 1'b0;
      3: leaf.a = 1'b0;
      4: leaf.d = 1'b0;
      5: begin
        leaf.r = 1'b0;
        leaf.w = 1'b0;
      end
      6: leaf.pbmt = pbmt_e'(1 + pick(3));
      default: leaf.reserved = 7'(1 << pick(7));
    endcase
    return leaf;
  endfunction

  // Flags of the G-stage page of a VS table
  function automatic pte_t random_table_flags();
    pte_t flags = alp_pte_flags("VRWUAD");
    case (pick(5))
      0: flags.w = 1'b0;
      1: flags.a = 1'b0;
      2: flags.d = 1'b0;
      3: flags.u = 1'b0;
      default: begin
        flags.r = 1'b0;
        flags.w = 1'b0;
        flags.x = 1'b1;
      end
    endcase
    return flags;
  endfunction

  // Random page size of a stage-1 mode
  function automatic page_size_e random_size(atp_mode_t mode);
    int unsigned roll = pick(100);
    if (mode == AtpSv48 && big_pages && roll < 12) return SIZE_512G;
    if (roll < 40) return SIZE_4K;
    if (roll < 58) return SIZE_64K;
    if (roll < 80) return SIZE_2M;
    return SIZE_1G;
  endfunction

  // VA of a top-level slot, sign-extended
  function automatic vaddr_t slot_va(atp_mode_t mode, int unsigned slot);
    int unsigned top = (mode == AtpSv48) ? 39 : 30;
    int unsigned va_bits = (mode == AtpSv48) ? Sv48VaBits : Sv39VaBits;
    vaddr_t va = vaddr_t'(slot) << top;
    if (va[va_bits-1]) va |= ~((vaddr_t'(1) << va_bits) - 1);
    return va;
  endfunction

  // Random 8-byte target in the data region
  function automatic paddr_t random_target();
    return DataBase + paddr_t'(pick(int'(DataBytes / 8)) * 8);
  endfunction

  // Map the G-stage window of a context over the data region
  function automatic void map_window(ref context_t ctx, alp_pt_builder g);
    case (ctx.window)
      WINDOW_1G: begin
        g.map(GuestWindow, ppn_t'(RamBase >> PageOffsetWidth), SIZE_1G, random_g_leaf(30));
        count("G-stage 1 GiB leaf");
      end
      WINDOW_512G: begin
        g.map(64'h80_0000_0000, '0, SIZE_512G, random_g_leaf(30));
        count("G-stage 512 GiB leaf");
      end
      WINDOW_2M: begin
        for (longint unsigned offset = 0; offset < DataBytes; offset += 64'h20_0000) begin
          g.map(guest_of(ctx, DataBase + paddr_t'(offset)),
                ppn_t'((DataBase + paddr_t'(offset)) >> PageOffsetWidth), SIZE_2M,
                random_g_leaf(30));
          count("G-stage 2 MiB leaf");
        end
      end
      default: ;
    endcase
  endfunction

  // Map a small G-stage page over a target when the window is made of them
  function automatic void map_small_window(context_t ctx, alp_pt_builder g, paddr_t target);
    vaddr_t gpa = guest_of(ctx, target);
    paddr_t base;
    if (ctx.window != WINDOW_SMALL) return;
    base = {target[PaWidth-1:16], 16'h0};
    if (g.read_raw(gpa, 0) != '0) return;
    if (chance(40)) begin
      g.map({gpa[XlenWidth-1:16], 16'h0}, ppn_t'(base >> PageOffsetWidth), SIZE_64K,
            random_g_leaf(30));
      count("G-stage 64 KiB leaf");
    end else begin
      g.map({gpa[XlenWidth-1:12], 12'h0}, ppn_t'(target >> PageOffsetWidth), SIZE_4K,
            random_g_leaf(30));
      count("G-stage 4 KiB leaf");
    end
  endfunction

  // Spoil one stage-1 page in one of the ways the ISA forbids
  function automatic void corrupt(alp_pt_builder pt, page_t page);
    int unsigned level = alp_size_level(page.size);
    pte_t leaf = pt.read_raw(page.va, level);
    pte_t pointer;
    case (pick(9))
      0: begin
        leaf.reserved = 7'(1 << pick(7));
        count("leaf with a reserved bit");
      end
      1: begin
        leaf.pbmt = PBMT_RSV;
        count("leaf with the reserved PBMT");
      end
      2: begin
        if (level == 0) return;
        leaf.n = 1'b1;
        count("superpage with N");
      end
      3: begin
        if (page.size != SIZE_64K) return;
        leaf.ppn[3:0] = 4'(pick(8));
        count("Svnapot leaf with a bad PPN");
      end
      4: begin
        leaf.r = 1'b0;
        leaf.w = 1'b1;
        count("leaf with W and no R");
      end
      5: begin
        if (level == 0) return;
        leaf.ppn = leaf.ppn | ppn_t'(64'd1 << pick(9 * level));
        count("misaligned superpage");
      end
      6: begin
        if (level + 1 >= pt.levels()) return;
        pointer = pt.read_raw(page.va, level + 1);
        case (pick(5))
          0: pointer.a = 1'b1;
          1: pointer.d = 1'b1;
          2: pointer.u = 1'b1;
          3: pointer.n = 1'b1;
          default: pointer.pbmt = PBMT_NC;
        endcase
        pt.write_raw(page.va, level + 1, pointer);
        count("pointer with a leaf-only bit");
        return;
      end
      7: begin
        if (level != 0) return;
        leaf = alp_pte_flags("V");
        leaf.ppn = pt.pool.alloc();
        count("pointer at level 0");
      end
      default: begin
        leaf.v = 1'b0;
        count("invalid leaf");
      end
    endcase
    pt.write_raw(page.va, level, leaf);
  endfunction

  // Map one stage-1 page so that the access lands on target
  function automatic page_t map_page(ref context_t ctx, alp_pt_builder pt, int unsigned slot,
                                     alp_pt_builder g);
    page_t page;
    vaddr_t gpa;
    vaddr_t leaf_base;
    longint unsigned bytes;
    longint unsigned slot_bytes = (ctx.mode == AtpSv48) ? 64'h80_0000_0000 : 64'h4000_0000;
    pte_t leaf = random_leaf();
    page.size = random_size(ctx.mode);
    page.target = random_target();
    if (g != null) map_small_window(ctx, g, page.target);
    gpa = guest_of(ctx, page.target);
    bytes = size_bytes(page.size);
    leaf_base = gpa & ~vaddr_t'(bytes - 1);
    page.va = slot_va(ctx.mode, slot) + vaddr_t'(pick(int'(slot_bytes / bytes)) * bytes) +
        (gpa - leaf_base);
    if (vs_dirty && ctx.kind == CTX_TWO) begin
      leaf = alp_pte_flags(chance(25) ? "VRA" : "VRWA");
      leaf.u = chance(50);
    end
    pt.map(page.va, ppn_t'(leaf_base >> PageOffsetWidth), page.size, leaf);
    page.leaf = leaf;
    page.leaf_table = pt.host_addr(pt.pte_addr(page.va, alp_size_level(page.size)));
    page.leaf_table[PageOffsetWidth-1:0] = '0;
    if (chance(18) && !vs_dirty) corrupt(pt, page);
    count($sformatf("stage-1 page of %s", size_name(page.size)));
    return page;
  endfunction

  // Name of a page size
  function automatic string size_name(page_size_e size);
    case (size)
      SIZE_4K: return "4 KiB";
      SIZE_64K: return "64 KiB";
      SIZE_2M: return "2 MiB";
      SIZE_1G: return "1 GiB";
      default: return "512 GiB";
    endcase
  endfunction

  // Build the tables of one context
  function automatic context_t build_context(ctx_kind_e kind, int unsigned index);
    context_t ctx;
    alp_page_pool guest_pool;
    alp_pt_builder pt = null;
    alp_pt_builder g = null;
    int unsigned pages = 6 + pick(6);
    int unsigned first_slot;
    ctx.kind = kind;
    ctx.mode = chance(50) ? AtpSv48 : AtpSv39;
    ctx.g_mode = chance(50) ? AtpSv48 : AtpSv39;
    ctx.asid = 16'(index + 1);
    ctx.vmid = 14'(index + 1);
    ctx.root = '0;
    ctx.g_root = '0;
    ctx.pmp_kind = PmpNone;
    ctx.pmp_page = '0;
    ctx.window = window_e'(pick(ctx.g_mode == AtpSv48 && big_pages ? 4 : 3));
    if (vs_dirty) ctx.window = WINDOW_SMALL;
    ctx.window_base = (ctx.window == WINDOW_512G) ? GuestWindow512G : GuestWindow;
    if (kind == CTX_BARE) return ctx;

    // G-stage tables, code page and data window
    if (kind inside {CTX_TWO, CTX_GONLY}) begin
      g = new(mem, host_pool, ctx.g_mode, 1'b1);
      ctx.g_root = g.root();
      g.map(CodeGpa, ppn_t'(GadgetBase >> PageOffsetWidth), SIZE_4K, alp_pte_flags("VRXUAD"));
      map_window(ctx, g);
      count(ctx.g_mode == AtpSv48 ? "Sv48x4 context" : "Sv39x4 context");
    end
    if (kind == CTX_GONLY) begin
      for (int unsigned i = 0; i < 8; i++) begin
        page_t page;
        page.target = random_target();
        page.size = SIZE_4K;
        page.va = guest_of(ctx, page.target);
        map_small_window(ctx, g, page.target);
        ctx.pages.push_back(page);
      end
      return ctx;
    end

    // Stage-1 tables, in guest memory for two-stage contexts
    pt = new(mem, host_pool, ctx.mode, 1'b0);
    if (kind == CTX_TWO) begin
      guest_pool = new(GuestPoolPpn + ppn_t'(index * GuestPagesPerContext), GuestPagesPerContext);
      pt.pool = guest_pool;
      pt.attach_gstage(g, alp_pte_flags("VRWUAD"));
    end
    ctx.root = pt.root();
    count(ctx.mode == AtpSv48 ? "Sv48 stage-1 tables" : "Sv39 stage-1 tables");
    pt.map(CodeVaSupervisor, ppn_t'(CodeGpa >> PageOffsetWidth), SIZE_4K, alp_pte_flags("VRXAD"));
    pt.map(CodeVaUser, ppn_t'(CodeGpa >> PageOffsetWidth), SIZE_4K, alp_pte_flags("VRXUAD"));
    first_slot = (ctx.mode == AtpSv48) ? FirstSlotSv48 : FirstSlotSv39;
    for (int unsigned i = 0; i < pages; i++) begin
      int unsigned slot = first_slot + i * 29 + pick(29);
      ctx.pages.push_back(map_page(ctx, pt, slot, g));
    end

    // A VS table page that the G stage refuses or sets bits on
    if (kind == CTX_TWO && (chance(35) || mxr_tables || table_no_write)) begin
      ppn_t table_pages[$];
      ppn_t chosen;
      pte_t flags;
      bit code_path[ppn_t];
      for (int level = 0; level < int'(pt.levels()); level++) begin
        code_path[pt.pte_addr(CodeVaSupervisor, level) >> PageOffsetWidth] = 1'b1;
        code_path[pt.pte_addr(CodeVaUser, level) >> PageOffsetWidth] = 1'b1;
      end
      foreach (pt.table_host[guest_page]) begin
        if (!code_path.exists(guest_page)) table_pages.push_back(guest_page);
      end
      if (table_pages.size() == 0) return ctx;
      chosen = table_pages[pick(table_pages.size())];

      // Put a leaf with A and D clear in the refused table page
      if (table_no_write) begin
        page_t page = ctx.pages[pick(ctx.pages.size())];
        int unsigned level = alp_size_level(page.size);
        ppn_t leaf_page = ppn_t'(pt.pte_addr(page.va, level) >> PageOffsetWidth);
        pte_t leaf = pt.read_raw(page.va, level);
        if (!code_path.exists(leaf_page)) chosen = leaf_page;
        leaf.a = 1'b0;
        leaf.d = 1'b0;
        pt.write_raw(page.va, level, leaf);
      end
      flags = random_table_flags();
      if (!mxr_tables && flags.x && !flags.r) flags = alp_pte_flags("VRWUAD");
      if (!table_no_write && !flags.w) flags = alp_pte_flags("VRWUAD");
      if (mxr_tables) flags = alp_pte_flags("VXUAD");
      if (table_no_write) flags = alp_pte_flags("VRUAD");

      // Keep G-stage D of the table page, which the ISA simulator never sets for the walk's
      // own store to a VS PTE
      if (vs_dirty) flags.d = 1'b1;
      flags.ppn = pt.table_host[chosen];
      g.write_raw(vaddr_t'(chosen) << PageOffsetWidth, 0, flags);
      count("G-stage leaf of a VS table with a fault bit");
    end

    // A stage-1 leaf table that physical memory protection refuses or keeps read-only
    if (d_refused && kind == CTX_TWO) begin
      ctx.pmp_kind = PmpReadOnly;
      ctx.pmp_page = ctx.pages[0].leaf_table;
      count("read-only leaf table");
    end else if (chance(20) && !vs_dirty) begin
      page_t page = ctx.pages[pick(ctx.pages.size())];
      if (page.leaf_table != pt.host_addr(paddr_t'(ctx.root) << PageOffsetWidth)) begin
        ctx.pmp_kind = chance(40) ? PmpNoAccess : PmpReadOnly;
        ctx.pmp_page = page.leaf_table;
        count(ctx.pmp_kind == PmpNoAccess ? "leaf table without access" : "read-only leaf table");
      end
    end
    return ctx;
  endfunction
  // Gadget address of a context and privilege
  function automatic vaddr_t gadget_of(context_t ctx, xlate_ctx_t xlate);
    regime_e regime = alp_regime(xlate);
    if (regime == REGIME_BARE) return vaddr_t'(GadgetBase);
    if (regime == REGIME_GONLY) return CodeGpa;
    return (xlate.priv == PRIV_U) ? CodeVaUser : CodeVaSupervisor;
  endfunction

  // Translation state of one access
  function automatic xlate_ctx_t random_state(context_t ctx);
    xlate_ctx_t xlate = '0;
    xlate.priv = chance(50) ? PRIV_U : PRIV_S;
    xlate.sum = chance(35);
    xlate.mxr = chance(30);
    xlate.vs_sum = chance(35);
    xlate.vs_mxr = chance(30);
    xlate.adue = chance(60);
    xlate.vs_adue = xlate.adue && chance(65);
    xlate.pbmte = chance(65);
    xlate.vs_pbmte = xlate.pbmte && chance(70);
    case (ctx.kind)
      CTX_BARE: begin
        if (chance(40)) xlate.priv = PRIV_M;
        xlate.satp_mode = AtpBare;
      end
      CTX_SINGLE: begin
        xlate.satp_mode = ctx.mode;
        xlate.satp_asid = ctx.asid;
        xlate.satp_ppn = ctx.root;
      end
      default: begin
        xlate.virt = 1'b1;
        if (ctx.kind == CTX_TWO) begin
          xlate.vsatp_mode = ctx.mode;
          xlate.vsatp_asid = ctx.asid;
          xlate.vsatp_ppn = ctx.root;
        end
        xlate.hgatp_mode = ctx.g_mode;
        xlate.hgatp_vmid = ctx.vmid;
        xlate.hgatp_ppn = ctx.g_root;
      end
    endcase
    return xlate;
  endfunction

  // satp, vsatp or hgatp value
  function automatic logic [63:0] atp(atp_mode_t mode, logic [15:0] id, ppn_t ppn);
    return (64'(mode) << 60) | (64'(id) << 44) | 64'(ppn);
  endfunction

  // Write the initial memory image
  function automatic void write_image();
    paddr_t keys[$];
    foreach (mem.words[key]) keys.push_back(key);
    keys.sort();
    $fdisplay(c_file, "const struct isa_word isa_image[] = {");
    foreach (keys[i]) begin
      paddr_t addr = keys[i] << 3;
      if (mem.words[keys[i]] == '0) continue;
      if (addr >= DataBase && addr < DataBase + paddr_t'(DataBytes) || addr < 56'h8100_0000)
        $fatal(1, "isa_gen: image word %h outside the table pool", addr);
      $fdisplay(c_file, "  {0x%h, 0x%h},", addr, mem.words[keys[i]]);
    end
    $fdisplay(c_file, "};");
    $fdisplay(c_file, "const unsigned long isa_image_count = sizeof isa_image / sizeof isa_image[0];");
  endfunction

  // Text of a regime for the access list
  function automatic string state_text(context_t ctx, xlate_ctx_t xlate);
    string mode_text[4] = '{"U", "S", "?", "M"};
    string text = $sformatf("%s%s", xlate.virt ? "V" : "", mode_text[xlate.priv]);
    case (alp_regime(xlate))
      REGIME_BARE: text = {text, " Bare"};
      REGIME_SINGLE: text = {text, ctx.mode == AtpSv48 ? " Sv48" : " Sv39"};
      REGIME_TWO: text = {text, ctx.mode == AtpSv48 ? " Sv48" : " Sv39",
                          ctx.g_mode == AtpSv48 ? "/Sv48x4" : "/Sv39x4"};
      default: text = {text, ctx.g_mode == AtpSv48 ? " Bare/Sv48x4" : " Bare/Sv39x4"};
    endcase
    return $sformatf("%s sum %0b/%0b mxr %0b/%0b adue %0b/%0b pbmte %0b/%0b pmp %0d", text,
                     xlate.sum, xlate.vs_sum, xlate.mxr, xlate.vs_mxr, xlate.adue, xlate.vs_adue,
                     xlate.pbmte, xlate.vs_pbmte, ctx.pmp_kind);
  endfunction

  // Tell whether an AMO meets a VS leaf with D = 0 and then a faulting final G stage
  // The probe runs with Svadu on and no refusals, and changes nothing.
  function automatic bit amo_dirty_before_g_fault(lookup_req_t req);
    lookup_rsp_t rsp;
    alp_deny_rule_t saved[$] = model.deny_rules;
    if (alp_regime(req.ctx) != REGIME_TWO || req.access != ACC_AMO) return 1'b0;
    req.ctx.adue = 1'b1;
    req.ctx.vs_adue = 1'b1;
    model.apply_updates = 1'b0;
    model.clear_denials();
    rsp = model.predict(req, '0);
    model.apply_updates = 1'b1;
    model.deny_rules = saved;
    if (!rsp.fault || rsp.cause != CAUSE_STORE_GUEST || rsp.implicit) return 1'b0;
    foreach (model.reads[r]) begin
      if (model.read_kinds[r] == READ_LEAF) begin
        pte_t leaf = mem.read64(model.reads[r]);
        return leaf.w && !leaf.d;
      end
    end
    return 1'b0;
  endfunction

  // Tell whether a two-stage AMO meets a VS-stage page fault
  function automatic bit vs_refused_amo(lookup_req_t req);
    lookup_rsp_t rsp;
    if (alp_regime(req.ctx) != REGIME_TWO || req.access != ACC_AMO) return 1'b0;
    model.apply_updates = 1'b0;
    rsp = model.predict(req, '0);
    model.apply_updates = 1'b1;
    return rsp.fault && rsp.cause == CAUSE_STORE_PAGE;
  endfunction

  // Check that the model fetches every gadget of a context from the gadget page
  function automatic void check_gadgets(context_t ctx);
    for (int priv = 0; priv < 2; priv++) begin
      xlate_ctx_t xlate = random_state(ctx);
      lookup_req_t req = '0;
      lookup_rsp_t rsp;
      xlate.priv = priv_e'(priv);
      xlate.adue = 1'b0;
      xlate.vs_adue = 1'b0;
      req.ctx = xlate;
      req.access = ACC_FETCH;
      req.vaddr = gadget_of(ctx, xlate);
      model.clear_denials();
      rsp = model.predict(req, '0);
      if (rsp.fault || rsp.paddr != GadgetBase) begin
        $fatal(1, "isa_gen: gadget %h of a %s context: %s", req.vaddr, ctx.kind.name(),
               model.rsp_string(rsp));
      end
    end
  endfunction

  // Generate, predict and write every access
  function automatic void write_accesses(int list_file);
    string kind_text[4] = '{"load", "store", "amo", "fetch"};
    $fdisplay(c_file, "const struct isa_access isa_accesses[] = {");
    for (int unsigned i = 0; i < access_count; i++) begin
      int unsigned index = pick(contexts.size());
      context_t ctx = contexts[index];
      xlate_ctx_t xlate = random_state(ctx);
      lookup_req_t req = '0;
      lookup_rsp_t rsp;
      paddr_t watches[$];
      bit seen[paddr_t];
      page_t page;
      int unsigned roll = pick(100);

      // Pick the address and kind
      if (ctx.kind == CTX_BARE) begin
        page.target = random_target();
        page.va = vaddr_t'(page.target);
        page.leaf = '0;
      end else begin
        page = ctx.pages[pick(ctx.pages.size())];
      end

      // Mostly use the privilege the page is meant for, to keep translations common
      if (ctx.kind inside {CTX_SINGLE, CTX_TWO} && chance(60)) begin
        xlate.priv = page.leaf.u ? PRIV_U : PRIV_S;
      end
      req.vaddr = page.va;
      if (ctx.kind inside {CTX_SINGLE, CTX_TWO} && chance(3)) begin
        req.vaddr ^= vaddr_t'(1) << (ctx.mode == AtpSv48 ? 47 + pick(16) : 38 + pick(25));
        count("non-canonical address");
      end
      if (ctx.kind == CTX_GONLY && chance(5)) begin
        req.vaddr |= vaddr_t'(1) << (ctx.g_mode == AtpSv48 ? Sv48x4GpaBits : Sv39x4GpaBits);
        count("guest-physical address beyond the G-stage range");
      end
      req.access = (roll < 40) ? ACC_LOAD : (roll < 65) ? ACC_STORE : (roll < 75) ? ACC_AMO :
          ACC_FETCH;
      if (vs_dirty) begin
        req.access = amo_only ? ACC_AMO : (roll < 75) ? ACC_STORE : ACC_LOAD;
        if (d_refused && ctx.kind == CTX_TWO && chance(70)) req.vaddr = ctx.pages[0].va;
        xlate.adue = 1'b1;
        xlate.vs_adue = chance(80);
      end
      if (mxr_tables) xlate.mxr = chance(70);
      req.tag = 8'(i);
      req.ctx = xlate;
      if (ctx.kind inside {CTX_SINGLE, CTX_TWO} && xlate.priv == PRIV_S && page.leaf.u) begin
        count((xlate.virt ? xlate.vs_sum : xlate.sum) ? "S-level access to a U page, SUM set" :
              "S-level access to a U page, SUM clear");
      end
      if (ctx.kind inside {CTX_SINGLE, CTX_TWO} && page.leaf.x && !page.leaf.r) begin
        count((xlate.mxr || (xlate.virt && xlate.vs_mxr)) ? "access to an X-only page, MXR set" :
              "access to an X-only page, MXR clear");
      end

      // Keep the ISA simulator's known ordering differences out of random images
      if (!vs_dirty && amo_dirty_before_g_fault(req)) begin
        req.access = ACC_LOAD;
        count("AMO made a load: VS D = 0 over a faulting final G stage");
      end
      if (!vs_dirty && vs_refused_amo(req)) begin
        req.access = ACC_STORE;
        count("AMO made a store: VS stage refuses the write");
      end

      // Predict in order, keeping the A/D updates for later accesses
      model.clear_denials();
      if (ctx.pmp_kind != PmpNone) begin
        model.deny(ctx.pmp_page, ctx.pmp_page + 'hfff, ctx.pmp_kind == PmpNoAccess,
                   ctx.pmp_kind == PmpReadOnly);
      end
      rsp = model.predict(req, '0);
      foreach (model.reads[r]) begin
        if (model.read_kinds[r] inside {READ_LEAF, READ_G_LEAF, READ_G_TABLE_LEAF} &&
            !seen.exists(model.reads[r]) && watches.size() < MaxWatches) begin
          watches.push_back(model.reads[r]);
          seen[model.reads[r]] = 1'b1;
        end
      end
      if (model.updates.size() != 0) count("access with a hardware A/D update");
      count(rsp.fault ? $sformatf("cause %0d", rsp.cause) : "translated");
      if (rsp.fault && rsp.implicit) begin
        count("guest-page fault on a VS page-table address");
      end else if (rsp.fault && rsp.cause inside {CAUSE_FETCH_GUEST, CAUSE_LOAD_GUEST, CAUSE_STORE_GUEST}) begin
        count("guest-page fault on the final address");
      end
      if (!rsp.fault && ctx.kind inside {CTX_SINGLE, CTX_TWO} && page.size == SIZE_512G) begin
        count("translated through a stage-1 512 GiB leaf");
      end
      if (!rsp.fault && ctx.kind inside {CTX_TWO, CTX_GONLY} && ctx.window == WINDOW_512G) begin
        count("translated through a G-stage 512 GiB leaf");
      end

      // Access record for the runtime
      $fwrite(c_file, "  {0x%h, %0d, %0d, %0d, 0x%h, 0x%h, 0x%h, %0d, %0d, %0d, %0d, %0d, %0d, %0d, ",
              req.vaddr, req.access, xlate.priv, xlate.virt,
              atp(xlate.satp_mode, xlate.satp_asid, xlate.satp_ppn),
              atp(xlate.vsatp_mode, xlate.vsatp_asid, xlate.vsatp_ppn),
              atp(xlate.hgatp_mode, 16'(xlate.hgatp_vmid), xlate.hgatp_ppn), xlate.adue,
              xlate.pbmte, xlate.vs_adue, xlate.vs_pbmte, xlate.sum, xlate.mxr, xlate.vs_sum);
      $fwrite(c_file, "%0d, %0d, 0x%h, 0x%h, %0d, {", xlate.vs_mxr, ctx.pmp_kind, ctx.pmp_page,
              gadget_of(ctx, xlate), watches.size());
      foreach (watches[w]) $fwrite(c_file, "0x%h, ", watches[w]);
      $fwrite(c_file, "}, {");
      foreach (watches[w]) $fwrite(c_file, "0x%h, ", mem.read64(watches[w]));
      $fdisplay(c_file, "}},");

      // Expected lines, in the runtime's format
      if (rsp.fault) begin
        $fdisplay(expect_file, "%0d trap %0d %h %h", i, rsp.cause, rsp.tval, rsp.gpa >> 2);
      end else begin
        $fdisplay(expect_file, "%0d ok %h", i, rsp.paddr);
      end
      foreach (watches[w]) begin
        $fdisplay(expect_file, "%0d pte %h %h", i, watches[w], mem.read64(watches[w]));
      end
      $fdisplay(list_file, "%0d context %0d %s %s va %h", i, index, kind_text[req.access],
                state_text(ctx, xlate), req.vaddr);
    end
    $fdisplay(c_file, "};");
    $fdisplay(c_file,
              "const unsigned long isa_access_count = sizeof isa_accesses / sizeof isa_accesses[0];");
  endfunction

  // Build one image and its expected results
  initial begin
    int list_file;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("contexts=%d", context_count)) context_count = 8;
    if (!$value$plusargs("accesses=%d", access_count)) access_count = 300;
    if (!$value$plusargs("out=%s", out_dir)) $fatal(1, "isa_gen: +out=DIR is required");
    mxr_tables = $test$plusargs("mxr_tables");
    table_no_write = $test$plusargs("table_no_write");
    d_refused = $test$plusargs("d_refused");
    amo_only = $test$plusargs("amo_only");
    vs_dirty = d_refused || amo_only || $test$plusargs("vs_dirty");
    big_pages = !$test$plusargs("no_512g");
    void'($urandom(seed));
    $display("isa_gen: seed %0d, %0d contexts, %0d accesses", seed, context_count, access_count);

    mem = new();
    model = new(mem);
    model.apply_updates = 1'b1;
    host_pool = new(HostPoolPpn, HostPoolPages);
    contexts.push_back(build_context(CTX_BARE, 0));
    for (int unsigned i = 1; i < context_count; i++) begin
      automatic int unsigned roll = pick(100);
      automatic ctx_kind_e kind = (roll < 30) ? CTX_SINGLE : (roll < 85) ? CTX_TWO : CTX_GONLY;
      if (vs_dirty || mxr_tables || table_no_write) kind = CTX_TWO;
      contexts.push_back(build_context(kind, i));
    end
    foreach (contexts[i]) check_gadgets(contexts[i]);

    c_file = $fopen({out_dir, "/case.c"}, "w");
    expect_file = $fopen({out_dir, "/expected.txt"}, "w");
    list_file = $fopen({out_dir, "/accesses.txt"}, "w");
    if (c_file == 0 || expect_file == 0 || list_file == 0) $fatal(1, "isa_gen: cannot write %s", out_dir);
    $fdisplay(c_file, "/* Generated by dv/isa/isa_gen.sv, seed %0d */", seed);
    $fdisplay(c_file, "#include \"isa_case.h\"");
    write_image();
    write_accesses(list_file);
    $fclose(c_file);
    $fclose(expect_file);
    $fclose(list_file);
    foreach (counts[name]) $display("  %5d %s", counts[name], name);
    $display("PASS isa_gen: image and %0d predictions written to %s", access_count, out_dir);
    $finish;
  end
endmodule
/* verilator lint_on UNUSEDSIGNAL */
