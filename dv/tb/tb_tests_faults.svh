// Fault and permission tests

// Every PTE fault rule of one single-stage mode
task automatic pte_fault_cases(atp_mode_t mode);
  alp_space space = new(mem, pool);
  alp_space svade = new(mem, pool);
  alp_space no_pbmt = new(mem, pool);
  pte_t good = alp_pte_flags("VRWXAD");
  pte_t pte;
  vaddr_t va;
  int core = 0;
  int region = 1;
  string name = (mode == AtpSv48) ? "Sv48" : "Sv39";

  space.single(mode, asid_t'(16'h0101) + asid_t'(mode));
  svade.single(mode, asid_t'(16'h0202) + asid_t'(mode), PRIV_S, 1'b0);
  no_pbmt.single(mode, asid_t'(16'h0303) + asid_t'(mode));
  no_pbmt.ctx.pbmte = 1'b0;

  // Each case owns a 1 GiB region, so raw writes above the leaf touch no other case
  `define ALP_CASE_VA(s) (s.canonical(vaddr_t'(region++) << 30) + \
      (vaddr_t'($urandom_range(511, 0)) << 12))
  `define ALP_NEXT_CORE core = (core + 1) % NumCores

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, good);
  want_all(core, va, space.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE, {name, " good leaf"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  pte = good;
  pte.v = 1'b0;
  space.map_page(va, random_ppn(), SIZE_4K, pte);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " leaf V=0"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, good);
  space.vs.write_raw(va, 1, 64'h0);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " non-leaf V=0"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VWAD"));
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " W without R"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VWXAD"));
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " WX without R"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  pte = good;
  pte.reserved = 7'b0000100;
  space.map_page(va, random_ppn(), SIZE_4K, pte);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " leaf reserved bit"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, good);
  pte = pte_t'(space.vs.read_raw(va, 1));
  pte.reserved = 7'b1000000;
  space.vs.write_raw(va, 1, pte);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE,
           {name, " non-leaf reserved bit"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(no_pbmt);
  pte = good;
  pte.pbmt = PBMT_NC;
  no_pbmt.map_page(va, random_ppn(), SIZE_4K, pte);
  want_all(core, va, no_pbmt.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE,
           {name, " PBMT with Svpbmt off"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  pte = good;
  pte.pbmt = PBMT_IO;
  space.map_page(va, random_ppn(), SIZE_4K, pte);
  want_all(core, va, space.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE, {name, " PBMT IO"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  pte = good;
  pte.pbmt = PBMT_RSV;
  space.map_page(va, random_ppn(), SIZE_4K, pte);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " PBMT reserved"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, good);
  pte = pte_t'(space.vs.read_raw(va, 1));
  pte.pbmt = PBMT_NC;
  space.vs.write_raw(va, 1, pte);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " non-leaf PBMT"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  pte = good;
  pte.n = 1'b1;
  space.vs.map_level(va & ~vaddr_t'(21'h1fffff), random_ppn() & ~ppn_t'(9'h1ff), 1, pte);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " N on a 2 MiB leaf"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  pte = good;
  pte.n = 1'b1;
  space.vs.map_level(va, (random_ppn() & ~ppn_t'(4'hf)) | ppn_t'(4'h5), 0, pte);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " N with bad PPN"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, good);
  pte = pte_t'(space.vs.read_raw(va, 1));
  pte.n = 1'b1;
  space.vs.write_raw(va, 1, pte);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " non-leaf N"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.vs.map_level(va & ~vaddr_t'(21'h1fffff), (random_ppn() & ~ppn_t'(9'h1ff)) | 1, 1, good);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE,
           {name, " misaligned 2 MiB leaf"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.vs.map_level(va & ~vaddr_t'(30'h3fffffff), (random_ppn() & ~ppn_t'(18'h3ffff)) |
                     ppn_t'(18'h200), 2, good);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE,
           {name, " misaligned 1 GiB leaf"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.vs.map_level(va, random_ppn(), 0, alp_pte_flags("V"));
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " pointer at level 0"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(svade);
  svade.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXD"));
  want_all(core, va, svade.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " A=0 under Svade"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(svade);
  svade.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXA"));
  want_all(core, va, svade.ctx, FAULT_NONE, FAULT_PAGE, FAULT_NONE, {name, " D=0 under Svade"});
  `ALP_NEXT_CORE;

  for (int flag = 0; flag < 3; flag++) begin
    va = `ALP_CASE_VA(space);
    space.map_page(va, random_ppn(), SIZE_4K, good);
    pte = pte_t'(space.vs.read_raw(va, 1));
    if (flag == 0) pte.a = 1'b1;
    if (flag == 1) pte.d = 1'b1;
    if (flag == 2) pte.u = 1'b1;
    space.vs.write_raw(va, 1, pte);
    want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE,
             $sformatf("%s non-leaf with %s", name, flag == 0 ? "A" : flag == 1 ? "D" : "U"));
    `ALP_NEXT_CORE;
  end

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, good);
  va[XlenWidth-1] = ~va[XlenWidth-1];
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " non-canonical"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  pte = good;
  pte.rsw = 2'b11;
  pte.g = 1'b1;
  space.map_page(va, random_ppn(), SIZE_4K, pte);
  want_all(core, va, space.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE, {name, " RSW and G set"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXUAD"));
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE,
           {name, " U page from S without SUM"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VXAD"));
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_NONE, {name, " execute only"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRAD"));
  want_all(core, va, space.ctx, FAULT_NONE, FAULT_PAGE, FAULT_PAGE, {name, " read only"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXD"));
  want_all(core, va, space.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE, {name, " A=0 under Svadu"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXA"));
  want_all(core, va, space.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE, {name, " D=0 under Svadu"});
  `ALP_NEXT_CORE;

  // Check-port denial and AXI error on the leaf read
  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, good);
  begin
    paddr_t leaf = space.vs.host_addr(space.vs.pte_addr(va, 0));
    chk_knobs.deny_rules.push_back(alp_rule(leaf, leaf + 7));
    model.deny(leaf, leaf + 7, 1'b1, 1'b0);
  end
  want_all(core, va, space.ctx, FAULT_ACCESS, FAULT_ACCESS, FAULT_ACCESS,
           {name, " check port denies the leaf read"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, good);
  begin
    paddr_t leaf = space.vs.host_addr(space.vs.pte_addr(va, 1));
    axi_knobs.error_rules.push_back(alp_rule(leaf, leaf + 7, AxiRespDecerr));
    model.deny(leaf, leaf + 7, 1'b1, 1'b0);
  end
  want_all(core, va, space.ctx, FAULT_ACCESS, FAULT_ACCESS, FAULT_ACCESS,
           {name, " DECERR on a non-leaf read"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA(space);
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXD"));
  begin
    paddr_t leaf = space.vs.host_addr(space.vs.pte_addr(va, 0));
    chk_knobs.atomic_rules.push_back(alp_rule(leaf, leaf + 7, AxiRespOkay, -1, -1,
                                              1 << CHK_PTE_UPDATE));
    model.deny(leaf, leaf + 7, 1'b0, 1'b1);
  end
  want_all(core, va, space.ctx, FAULT_ACCESS, FAULT_ACCESS, FAULT_ACCESS,
           {name, " check port refuses the A update"});
  `ALP_NEXT_CORE;

  // Translate a 512 GiB leaf like any other leaf
  if (mode == AtpSv48) begin
    va = space.canonical(vaddr_t'(3) << 39) + (vaddr_t'($urandom & 32'h07ff_ffff) << 12);
    space.vs.map_level(va & ~((vaddr_t'(1) << 39) - 1), random_ppn() & ~((ppn_t'(1) << 27) - 1), 3,
                       good);
    want_all(core, va, space.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE, {name, " 512 GiB leaf"});
    `ALP_NEXT_CORE;
  end
  `undef ALP_CASE_VA
  `undef ALP_NEXT_CORE
endtask

// Every PTE fault rule under Sv39 and Sv48
task automatic test_pte_faults();
  start_test();
  phase("Sv39 cases");
  pte_fault_cases(AtpSv39);
  drain();
  phase("Sv48 cases");
  pte_fault_cases(AtpSv48);
  drain();
  check(sb.faults > 0 && sb.faults < sb.answered, "cases gave no mix of faults and translations");
endtask

// Permission outcome of one stage, written from the ISA's rules
// user_page is the leaf's U bit; a G-stage check passes user_mode = 1.
function automatic bit perm_ok(pte_t leaf, access_e access, bit hlvx, bit user_mode,
                               bit check_user, bit sum, bit mxr);
  if (check_user) begin
    if (user_mode && !leaf.u) return 0;
    if (!user_mode && leaf.u && (access == ACC_FETCH || !sum)) return 0;
  end
  case (access)
    ACC_FETCH: return leaf.x;
    ACC_LOAD: return hlvx ? leaf.x : (leaf.r || (mxr && leaf.x));
    default: return leaf.w;
  endcase
endfunction

// Leaf flags of a permission case: R, RW, X, RX, RWX with U on or off
function automatic pte_t perm_leaf(int index);
  pte_t leaf = alp_pte_flags("VAD");
  case (index % 5)
    0: leaf.r = 1'b1;
    1: {leaf.r, leaf.w} = 2'b11;
    2: leaf.x = 1'b1;
    3: {leaf.r, leaf.x} = 2'b11;
    default: {leaf.r, leaf.w, leaf.x} = 3'b111;
  endcase
  leaf.u = (index >= 5);
  return leaf;
endfunction

// U/S and M permissions, SUM and MXR under Sv39
task automatic single_stage_perms();
  alp_space space = new(mem, pool);
  alp_space bare_space = new(mem, pool);
  vaddr_t vas[10];
  space.single(AtpSv39, asid_t'(16'h0badc));
  bare_space.bare();
  for (int page = 0; page < 10; page++) begin
    vas[page] = space.random_va(SIZE_4K);
    space.map_page(vas[page], random_ppn(), SIZE_4K, perm_leaf(page));
  end
  for (int variant = 0; variant < 8; variant++) begin
    xlate_ctx_t ctx = space.ctx;
    ctx.priv = variant[0] ? PRIV_U : PRIV_S;
    ctx.sum = variant[1];
    ctx.mxr = variant[2];
    for (int page = 0; page < 10; page++) begin
      for (int kind = 0; kind < 4; kind++) begin
        access_e access = access_e'(kind);
        bit ok = perm_ok(perm_leaf(page), access, 1'b0, ctx.priv == PRIV_U, 1'b1, ctx.sum,
                         ctx.mxr);
        void'(want((variant + page) % NumCores, vas[page] + vaddr_t'($urandom_range(4095, 0)),
                   access, ctx, ok ? FAULT_NONE : FAULT_PAGE,
                   $sformatf("priv %0d sum %0d mxr %0d page %0d", ctx.priv, ctx.sum, ctx.mxr,
                             page)));
      end
    end
  end
  phase("M-mode lookups translate nothing");
  for (int core = 0; core < NumCores; core++) begin
    for (int kind = 0; kind < 4; kind++) begin
      xlate_ctx_t ctx = space.ctx;
      vaddr_t pa = vas[kind] & ((vaddr_t'(1) << PaWidth) - 1);
      ctx.priv = PRIV_M;
      void'(want(core, pa + vaddr_t'(core), access_e'(kind), ctx, FAULT_NONE,
                 "M-mode ignores satp"));
      void'(want(core, pa | (vaddr_t'(1) << (PaWidth + core)), access_e'(kind), ctx, FAULT_ACCESS,
                 "M-mode address beyond the physical range"));
    end
  end
endtask

// VS and VU permissions, vsstatus and mstatus SUM and MXR, HLVX
task automatic two_stage_perms(int samples);
  alp_space space = new(mem, pool);
  alp_page_pool guest_tables = new(ppn_t'(44'h10000), 64'h10000);
  vaddr_t vas[50];
  space.guest(AtpSv39, asid_t'(16'h00a5), AtpSv39, vmid_t'(14'h0123), guest_tables);
  for (int page = 0; page < 50; page++) begin
    pte_t g_leaf = perm_leaf(5 + page / 10);
    vas[page] = space.random_va(SIZE_4K);
    space.map_page(vas[page], random_ppn(), SIZE_4K, perm_leaf(page % 10), SIZE_4K, g_leaf);
  end
  for (int sample = 0; sample < samples; sample++) begin
    int page = $urandom_range(49, 0);
    xlate_ctx_t ctx = space.ctx;
    access_e access = access_e'($urandom_range(3, 0));
    bit hlvx = (access == ACC_LOAD) && ($urandom_range(3, 0) == 0);
    pte_t vs_leaf = perm_leaf(page % 10);
    pte_t g_leaf = perm_leaf(5 + page / 10);
    fault_e kind;
    ctx.priv = $urandom_range(1, 0) ? PRIV_U : PRIV_S;
    ctx.vs_sum = $urandom_range(1, 0);
    ctx.vs_mxr = $urandom_range(1, 0);
    ctx.mxr = $urandom_range(1, 0);
    if (!perm_ok(vs_leaf, access, hlvx, ctx.priv == PRIV_U, 1'b1, ctx.vs_sum,
                 ctx.vs_mxr || ctx.mxr)) begin
      kind = FAULT_PAGE;
    end else if (!perm_ok(g_leaf, access, hlvx, 1'b1, 1'b1, 1'b0, ctx.mxr)) begin
      kind = FAULT_GUEST;
    end else begin
      kind = FAULT_NONE;
    end
    void'(want(sample % NumCores, vas[page] + vaddr_t'($urandom_range(4095, 0)), access, ctx,
               kind, $sformatf("virt priv %0d vs_sum %0d vs_mxr %0d mxr %0d hlvx %0d page %0d",
                               ctx.priv, ctx.vs_sum, ctx.vs_mxr, ctx.mxr, hlvx, page), hlvx));
  end
endtask

// Every permission rule
task automatic test_perms();
  start_test();
  phase("single-stage permissions");
  single_stage_perms();
  drain();
  phase("two-stage permissions");
  two_stage_perms(600);
  drain();
  check(sb.faults > 0 && sb.faults < sb.answered, "no mix of faults and translations");
endtask

// Guest faults: G-stage rules, implicit accesses, guest-physical range
task automatic guest_fault_cases(atp_mode_t vs_mode, atp_mode_t g_mode);
  alp_space space = new(mem, pool);
  alp_space svade = new(mem, pool);
  alp_space gonly = new(mem, pool);
  alp_page_pool guest_tables = new(ppn_t'(44'h10000), 64'h10000);
  alp_page_pool svade_tables = new(ppn_t'(44'h10000), 64'h10000);
  pte_t good = alp_pte_flags("VRWXAD");
  pte_t g_good = alp_pte_flags("VRWXUAD");
  pte_t pte;
  vaddr_t va;
  int core = 0;
  int region = 1;
  string name = $sformatf("%s over %s", vs_mode == AtpSv48 ? "Sv48" : "Sv39",
                          g_mode == AtpSv48 ? "Sv48x4" : "Sv39x4");
  space.guest(vs_mode, asid_t'(16'h7001), g_mode, vmid_t'(14'h2001) + vmid_t'(g_mode << 4),
              guest_tables);
  svade.guest(vs_mode, asid_t'(16'h7002), g_mode, vmid_t'(14'h2002) + vmid_t'(g_mode << 4),
              svade_tables, PRIV_S, 1'b0);
  gonly.guest(AtpBare, asid_t'(16'h0), g_mode, vmid_t'(14'h2003) + vmid_t'(g_mode << 4),
              guest_tables);

  `define ALP_CASE_VA (space.canonical(vaddr_t'(region++) << 30) + \
      (vaddr_t'($urandom_range(511, 0)) << 12))
  `define ALP_NEXT_CORE core = (core + 1) % NumCores

  va = `ALP_CASE_VA;
  space.map_page(va, random_ppn(), SIZE_4K, good, SIZE_4K, g_good);
  want_all(core, va, space.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE, {name, " good"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA;
  space.map_page(va, random_ppn(), SIZE_4K, good, SIZE_2M, g_good);
  want_all(core, va, space.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE, {name, " 2 MiB G-stage leaf"});
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA;
  space.map_page(va, random_ppn(), SIZE_2M, good, SIZE_4K, g_good);
  want_all(core, va, space.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE,
           {name, " 2 MiB VS leaf over 4 KiB G-stage"});
  `ALP_NEXT_CORE;

  for (int flag = 0; flag < 5; flag++) begin
    fault_e load_kind = FAULT_NONE;
    fault_e store_kind = FAULT_NONE;
    fault_e fetch_kind = FAULT_NONE;
    pte = g_good;
    case (flag)
      0: begin
        pte.v = 1'b0;
        {load_kind, store_kind, fetch_kind} = {FAULT_GUEST, FAULT_GUEST, FAULT_GUEST};
      end
      1: begin
        pte.u = 1'b0;
        {load_kind, store_kind, fetch_kind} = {FAULT_GUEST, FAULT_GUEST, FAULT_GUEST};
      end
      2: begin
        pte.w = 1'b0;
        store_kind = FAULT_GUEST;
      end
      3: begin
        pte.x = 1'b0;
        fetch_kind = FAULT_GUEST;
      end
      default: begin
        pte.r = 1'b0;
        pte.w = 1'b0;
        {load_kind, store_kind} = {FAULT_GUEST, FAULT_GUEST};
      end
    endcase
    va = `ALP_CASE_VA;
    space.map_page(va, random_ppn(), SIZE_4K, good, SIZE_4K, pte);
    want_all(core, va, space.ctx, load_kind, store_kind, fetch_kind,
             $sformatf("%s G-stage leaf case %0d", name, flag));
    `ALP_NEXT_CORE;
  end

  // mstatus.MXR makes an execute-only G-stage page readable
  va = `ALP_CASE_VA;
  pte = g_good;
  pte.r = 1'b0;
  pte.w = 1'b0;
  space.map_page(va, random_ppn(), SIZE_4K, good, SIZE_4K, pte);
  begin
    xlate_ctx_t ctx = space.ctx;
    ctx.mxr = 1'b1;
    void'(want(core, va, ACC_LOAD, ctx, FAULT_NONE, {name, " G-stage X with MXR"}));
    ctx.mxr = 1'b0;
    ctx.vs_mxr = 1'b1;
    void'(want(core, va, ACC_LOAD, ctx, FAULT_GUEST, {name, " G-stage X with vsstatus.MXR"}));
  end
  `ALP_NEXT_CORE;

  va = `ALP_CASE_VA;
  pte = good;
  pte.v = 1'b0;
  space.map_page(va, random_ppn(), SIZE_4K, pte, SIZE_4K, g_good);
  want_all(core, va, space.ctx, FAULT_PAGE, FAULT_PAGE, FAULT_PAGE, {name, " VS leaf V=0"});
  `ALP_NEXT_CORE;

  // G-stage fault on the VS leaf table page: an implicit access
  va = `ALP_CASE_VA;
  space.map_page(va, random_ppn(), SIZE_4K, good, SIZE_4K, g_good);
  begin
    paddr_t table_gpa = space.vs.pte_addr(va, 0);
    space.g.write_raw(vaddr_t'(table_gpa), 0, 64'h0);
  end
  want_all(core, va, space.ctx, FAULT_GUEST, FAULT_GUEST, FAULT_GUEST,
           {name, " G-stage fault on a VS table read"});
  `ALP_NEXT_CORE;

  // Guest-physical address beyond the G-stage range
  va = `ALP_CASE_VA;
  pte = good;
  space.vs.map_level(va, ppn_t'(1) << (space.gpa_bits - PageOffsetWidth + 1), 0, pte);
  want_all(core, va, space.ctx, FAULT_GUEST, FAULT_GUEST, FAULT_GUEST,
           {name, " guest-physical address out of range"});
  `ALP_NEXT_CORE;

  // G-stage misaligned 2 MiB leaf
  va = `ALP_CASE_VA;
  begin
    ppn_t gppn = space.guest_page(512);
    space.vs.map(va, gppn, SIZE_4K, good);
    space.g.map_level(vaddr_t'(gppn) << PageOffsetWidth, (random_ppn() & ~ppn_t'(9'h1ff)) | 2, 1,
                      g_good);
  end
  want_all(core, va, space.ctx, FAULT_GUEST, FAULT_GUEST, FAULT_GUEST,
           {name, " misaligned G-stage 2 MiB leaf"});
  `ALP_NEXT_CORE;

  // Svade in each stage
  va = svade.canonical(vaddr_t'(region++) << 30);
  svade.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWXA"), SIZE_4K, g_good);
  want_all(core, va, svade.ctx, FAULT_NONE, FAULT_PAGE, FAULT_NONE, {name, " VS D=0 under Svade"});
  `ALP_NEXT_CORE;

  va = svade.canonical(vaddr_t'(region++) << 30);
  svade.map_page(va, random_ppn(), SIZE_4K, good, SIZE_4K, alp_pte_flags("VRWXUA"));
  want_all(core, va, svade.ctx, FAULT_NONE, FAULT_GUEST, FAULT_NONE,
           {name, " G D=0 under Svade"});
  `ALP_NEXT_CORE;

  va = svade.canonical(vaddr_t'(region++) << 30);
  svade.map_page(va, random_ppn(), SIZE_4K, good, SIZE_4K, alp_pte_flags("VRWXUD"));
  want_all(core, va, svade.ctx, FAULT_GUEST, FAULT_GUEST, FAULT_GUEST,
           {name, " G A=0 under Svade"});
  `ALP_NEXT_CORE;

  // Svadu in each stage
  va = `ALP_CASE_VA;
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRWX"), SIZE_4K,
                 alp_pte_flags("VRWXU"));
  want_all(core, va, space.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE, {name, " A=D=0 under Svadu"});
  `ALP_NEXT_CORE;

  // HLVX needs execute permission in both stages
  va = `ALP_CASE_VA;
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VRAD"), SIZE_4K, g_good);
  void'(want(core, va, ACC_LOAD, space.ctx, FAULT_PAGE, {name, " HLVX on a read-only page"},
             1'b1));
  `ALP_NEXT_CORE;
  va = `ALP_CASE_VA;
  space.map_page(va, random_ppn(), SIZE_4K, alp_pte_flags("VXAD"), SIZE_4K,
                 alp_pte_flags("VXUAD"));
  void'(want(core, va, ACC_LOAD, space.ctx, FAULT_NONE, {name, " HLVX on an execute-only page"},
             1'b1));
  `ALP_NEXT_CORE;

  // G-stage only: the guest-physical address is the request address
  va = vaddr_t'(region++) << 30;
  gonly.map_page(va, random_ppn(), SIZE_4K, good, SIZE_4K, g_good);
  want_all(core, va + 12'h123, gonly.ctx, FAULT_NONE, FAULT_NONE, FAULT_NONE,
           {name, " G-stage only"});
  `ALP_NEXT_CORE;
  va = (vaddr_t'(1) << gonly.gpa_bits) | (vaddr_t'(region++) << 30);
  want_all(core, va, gonly.ctx, FAULT_GUEST, FAULT_GUEST, FAULT_GUEST,
           {name, " G-stage only beyond the range"});
  `ALP_NEXT_CORE;
  `undef ALP_CASE_VA
  `undef ALP_NEXT_CORE
endtask

// Guest-page faults, with htval and the implicit-access flags
task automatic test_guest_faults();
  start_test();
  phase("Sv39 over Sv39x4");
  guest_fault_cases(AtpSv39, AtpSv39);
  drain();
  phase("Sv48 over Sv48x4");
  guest_fault_cases(AtpSv48, AtpSv48);
  drain();
  check(sb.faults > 0 && sb.faults < sb.answered, "no mix of faults and translations");
endtask
