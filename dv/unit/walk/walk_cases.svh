// Walk subsystem test sequences

// Address-space and page helpers
asid_t next_asid = 16'h0100;
vmid_t next_vmid = 14'h0010;
ppn_t next_data = 44'h0_0100_0000;
ppn_t first_data;

// Fresh single-stage tables under their own ASID
function automatic alp_pt_builder new_space(atp_mode_t mode, output asid_t asid);
  alp_pt_builder space = new(mem, table_pool, mode, 1'b0);
  asid = next_asid;
  next_asid++;
  void'(space.root());
  return space;
endfunction

// Fresh data page number aligned to its size
function automatic ppn_t data_page(page_size_e size);
  ppn_t pages = ppn_t'(alp_size_pages(size));
  ppn_t page = (next_data + pages - 1) & ~(pages - 1);
  next_data = page + pages;
  return page;
endfunction

function automatic pte_t flags(string letters);
  return alp_pte_flags(letters);
endfunction

// Walk with the hand-expected fault kind, alone
task automatic expect_walk(string name, xlate_ctx_t ctx, vaddr_t va, access_e access, fault_e kind,
                           bit hlvx = 1'b0);
  solo_walk(name, ctx, va, access, int'(kind), hlvx);
endtask

// Every PTE fault rule of one mode
task automatic pte_fault_cases(atp_mode_t mode);
  alp_pt_builder space;
  asid_t asid;
  xlate_ctx_t ctx;
  vaddr_t va = 64'h0000_0000_4020_3000;
  int unsigned levels = alp_levels(mode);
  pte_t pte;
  string tag = (mode == AtpSv48) ? "sv48" : "sv39";

  // Build one fresh 4 KiB mapping, then break it
  `define FRESH(ACC_FLAGS) \
      space = new_space(mode, asid); \
      ctx = ctx_single(mode, space.root(), asid); \
      space.map(va, data_page(SIZE_4K), SIZE_4K, flags(ACC_FLAGS));

  `FRESH("VRWXAD")
  expect_walk({tag, " valid page"}, ctx, va, ACC_LOAD, FAULT_NONE);

  // V = 0 at the leaf and at every non-leaf level
  `FRESH("VRWAD")
  pte   = space.read_raw(va, 0);
  pte.v = 1'b0;
  space.write_raw(va, 0, pte);
  expect_walk({tag, " leaf V=0"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  for (int unsigned level = 1; level < levels; level++) begin
    `FRESH("VRWAD")
    pte   = space.read_raw(va, level);
    pte.v = 1'b0;
    space.write_raw(va, level, pte);
    expect_walk($sformatf("%s level %0d V=0", tag, level), ctx, va, ACC_LOAD, FAULT_PAGE);
  end

  // W without R, leaf and non-leaf
  `FRESH("VWAD")
  expect_walk({tag, " leaf W without R"}, ctx, va, ACC_STORE, FAULT_PAGE);
  `FRESH("VWXAD")
  expect_walk({tag, " leaf WX without R"}, ctx, va, ACC_FETCH, FAULT_PAGE);
  for (int unsigned level = 1; level < levels; level++) begin
    `FRESH("VRWAD")
    pte   = space.read_raw(va, level);
    pte.w = 1'b1;
    space.write_raw(va, level, pte);
    expect_walk($sformatf("%s level %0d pointer with W", tag, level), ctx, va, ACC_LOAD,
                FAULT_PAGE);
  end

  // Reserved bits 60:54
  `FRESH("VRWAD")
  pte = space.read_raw(va, 0);
  pte.reserved = 7'h01;
  space.write_raw(va, 0, pte);
  expect_walk({tag, " leaf bit 54"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  `FRESH("VRWAD")
  pte = space.read_raw(va, 0);
  pte.reserved = 7'h40;
  space.write_raw(va, 0, pte);
  expect_walk({tag, " leaf bit 60"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  `FRESH("VRWAD")
  pte = space.read_raw(va, 1);
  pte.reserved = 7'h08;
  space.write_raw(va, 1, pte);
  expect_walk({tag, " pointer bit 57"}, ctx, va, ACC_LOAD, FAULT_PAGE);

  // Svpbmt
  `FRESH("VRWAD")
  pte = space.read_raw(va, 0);
  pte.pbmt = PBMT_NC;
  space.write_raw(va, 0, pte);
  expect_walk({tag, " PBMT NC"}, ctx, va, ACC_LOAD, FAULT_NONE);
  expect_walk({tag, " PBMT NC, PBMTE clear"}, ctx_single(
              mode, space.root(), asid, PRIV_S, 1'b1, 1'b0), va, ACC_LOAD, FAULT_PAGE);
  `FRESH("VRWAD")
  pte = space.read_raw(va, 0);
  pte.pbmt = PBMT_IO;
  space.write_raw(va, 0, pte);
  expect_walk({tag, " PBMT IO"}, ctx, va, ACC_STORE, FAULT_NONE);
  `FRESH("VRWAD")
  pte = space.read_raw(va, 0);
  pte.pbmt = PBMT_RSV;
  space.write_raw(va, 0, pte);
  expect_walk({tag, " PBMT 3"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  `FRESH("VRWAD")
  pte = space.read_raw(va, 1);
  pte.pbmt = PBMT_NC;
  space.write_raw(va, 1, pte);
  expect_walk({tag, " pointer with PBMT"}, ctx, va, ACC_LOAD, FAULT_PAGE);

  // A pointer with D, A, U or N is reserved
  `FRESH("VRWAD")
  pte   = space.read_raw(va, 1);
  pte.d = 1'b1;
  space.write_raw(va, 1, pte);
  expect_walk({tag, " pointer with D"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  `FRESH("VRWAD")
  pte   = space.read_raw(va, 1);
  pte.a = 1'b1;
  space.write_raw(va, 1, pte);
  expect_walk({tag, " pointer with A"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  `FRESH("VRWAD")
  pte   = space.read_raw(va, levels - 1);
  pte.u = 1'b1;
  space.write_raw(va, levels - 1, pte);
  expect_walk({tag, " root pointer with U"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  `FRESH("VRWAD")
  pte   = space.read_raw(va, 1);
  pte.n = 1'b1;
  space.write_raw(va, 1, pte);
  expect_walk({tag, " pointer with N"}, ctx, va, ACC_LOAD, FAULT_PAGE);

  // Svnapot encodings
  `FRESH("VRWAD")
  pte = space.read_raw(va, 0);
  pte.n = 1'b1;
  pte.ppn[3:0] = 4'b0100;
  space.write_raw(va, 0, pte);
  expect_walk({tag, " N with PPN[3:0] 0100"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  `FRESH("VRWAD")
  pte = space.read_raw(va, 0);
  pte.n = 1'b1;
  pte.ppn[3:0] = 4'b1000;
  space.write_raw(va, 0, pte);
  expect_walk({tag, " N with PPN[3:0] 1000"}, ctx, va, ACC_LOAD, FAULT_NONE);
  space = new_space(mode, asid);
  ctx   = ctx_single(mode, space.root(), asid);
  pte   = flags("VRWADN");
  space.map_level(va, {data_page(SIZE_2M)} | 44'h8, 1, pte);
  expect_walk({tag, " N on a 2 MiB leaf"}, ctx, va, ACC_LOAD, FAULT_PAGE);

  // Misaligned superpages
  space = new_space(mode, asid);
  ctx   = ctx_single(mode, space.root(), asid);
  space.map_level(va, data_page(SIZE_2M) + 44'h1, 1, flags("VRWAD"));
  expect_walk({tag, " misaligned 2 MiB"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  space = new_space(mode, asid);
  ctx   = ctx_single(mode, space.root(), asid);
  space.map_level(va, data_page(SIZE_1G) + 44'h200, 2, flags("VRWAD"));
  expect_walk({tag, " misaligned 1 GiB"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  if (mode == AtpSv48) begin
    space = new_space(mode, asid);
    ctx   = ctx_single(mode, space.root(), asid);
    space.map_level(va, 44'h0_0080_0000_0 | 44'h40000, 3, flags("VRWAD"));
    expect_walk({tag, " misaligned 512 GiB"}, ctx, va, ACC_LOAD, FAULT_PAGE);
  end

  // A pointer at level 0
  `FRESH("VRWAD")
  pte   = space.read_raw(va, 0);
  pte.r = 1'b0;
  pte.w = 1'b0;
  pte.x = 1'b0;
  pte.a = 1'b0;
  pte.d = 1'b0;
  space.write_raw(va, 0, pte);
  expect_walk({tag, " pointer at level 0"}, ctx, va, ACC_LOAD, FAULT_PAGE);

  // Non-canonical addresses
  `FRESH("VRWAD")
  if (mode == AtpSv48) begin
    expect_walk({tag, " bit 48 without 47"}, ctx, va | 64'h0001_0000_0000_0000, ACC_LOAD,
                FAULT_PAGE);
    expect_walk({tag, " bit 63 alone"}, ctx, va | 64'h8000_0000_0000_0000, ACC_FETCH, FAULT_PAGE);
  end else begin
    expect_walk({tag, " bit 39 without 38"}, ctx, va | 64'h0000_0080_0000_0000, ACC_LOAD,
                FAULT_PAGE);
    expect_walk({tag, " bit 63 alone"}, ctx, va | 64'h8000_0000_0000_0000, ACC_STORE, FAULT_PAGE);
  end
  space.map(64'hffff_ffff_fff0_0000, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  expect_walk({tag, " canonical upper half"}, ctx, 64'hffff_ffff_fff0_0000, ACC_LOAD, FAULT_NONE);

  // Leaves are returned whatever the access may do, each waiter is checked later
  `FRESH("VXA")
  expect_walk({tag, " execute-only leaf, load"}, ctx, va, ACC_LOAD, FAULT_NONE);
  `FRESH("VRUAD")
  expect_walk({tag, " user leaf, supervisor fetch"}, ctx, va, ACC_FETCH, FAULT_NONE);
  `FRESH("VRWXAD")
  expect_walk({tag, " supervisor leaf, user load"}, ctx_single(mode, space.root(), asid, PRIV_U),
              va, ACC_LOAD, FAULT_NONE);
  `FRESH("VRWXGAD")
  expect_walk({tag, " global leaf"}, ctx, va, ACC_LOAD, FAULT_NONE);
  `FRESH("VRXAD")
  expect_walk({tag, " HLVX"}, ctx, va, ACC_LOAD, FAULT_NONE, 1'b1);

  // Access faults on every level: check port, SLVERR and DECERR
  for (int unsigned level = 0; level < levels; level++) begin
    paddr_t addr;
    for (int how = REFUSE_CHECK; how <= REFUSE_DECERR; how++) begin
      `FRESH("VRWAD")
      addr = space.pte_addr(va, level);
      refuse(addr, addr + 7, 1'b1, 1'b0, refuse_e'(how));
      expect_walk($sformatf("%s level %0d PTE refused (%0d)", tag, level, how), ctx, va, ACC_LOAD,
                  FAULT_ACCESS);
      clear_refusals();
    end
  end
  `undef FRESH
endtask

// Superpages, Svnapot and PBMT
task automatic page_cases(atp_mode_t mode);
  alp_pt_builder space;
  asid_t asid;
  xlate_ctx_t ctx;
  string tag = (mode == AtpSv48) ? "sv48" : "sv39";
  vaddr_t va;
  pte_t pte;

  space = new_space(mode, asid);
  ctx = ctx_single(mode, space.root(), asid);
  va = 64'h0000_0000_8040_0000;
  space.map(va, data_page(SIZE_2M), SIZE_2M, flags("VRWAD"));
  expect_walk({tag, " 2 MiB base"}, ctx, va, ACC_LOAD, FAULT_NONE);
  expect_walk({tag, " 2 MiB inside"}, ctx, va + 64'h1_5123, ACC_STORE, FAULT_NONE);
  va = 64'h0000_0001_0000_0000;
  space.map(va, data_page(SIZE_1G), SIZE_1G, flags("VRXAD"));
  expect_walk({tag, " 1 GiB base"}, ctx, va, ACC_FETCH, FAULT_NONE);
  expect_walk({tag, " 1 GiB inside"}, ctx, va + 64'h2345_6789, ACC_LOAD, FAULT_NONE);
  va = 64'h0000_0000_c012_0000;
  space.map(va, data_page(SIZE_64K), SIZE_64K, flags("VRWAD"));
  for (int unsigned part = 0; part < 16; part += 5) begin
    expect_walk($sformatf("%s 64 KiB part %0d", tag, part), ctx, va + vaddr_t'(part * 4096),
                ACC_LOAD, FAULT_NONE);
  end
  va = 64'h0000_0000_c040_0000;
  space.map(va, data_page(SIZE_64K), SIZE_64K, flags("VRWUGAD"));
  expect_walk({tag, " global user 64 KiB"}, ctx_single(mode, space.root(), asid, PRIV_U),
              va + 64'h3000, ACC_STORE, FAULT_NONE);
  va = 64'h0000_0000_c060_0000;
  pte = flags("VRWAD");
  pte.pbmt = PBMT_IO;
  space.map(va, data_page(SIZE_2M), SIZE_2M, pte);
  expect_walk({tag, " 2 MiB IO"}, ctx, va + 64'h7000, ACC_LOAD, FAULT_NONE);
endtask

// Hardware A/D updates and their refusals
task automatic ad_cases(atp_mode_t mode);
  alp_pt_builder space;
  asid_t asid;
  xlate_ctx_t ctx;
  xlate_ctx_t svade;
  vaddr_t va = 64'h0000_0000_1234_5000;
  paddr_t addr;
  pte_t pte_before;
  pte_t after;
  int unsigned atomics;
  string tag = (mode == AtpSv48) ? "sv48" : "sv39";

  `define AD_FRESH(ACC_FLAGS) \
      space = new_space(mode, asid); \
      ctx = ctx_single(mode, space.root(), asid); \
      svade = ctx_single(mode, space.root(), asid, PRIV_S, 1'b0); \
      space.map(va, data_page(SIZE_4K), SIZE_4K, flags(ACC_FLAGS)); \
      addr = space.pte_addr(va, 0); \
      pte_before = mem.read64(addr); \
      atomics = memory.u_axi.atomics;

  `define AD_EXPECT(WHAT, A_BIT, D_BIT, UPDATES) \
      after = mem.read64(addr); \
      if (after.a !== A_BIT || after.d !== D_BIT || after.ppn !== pte_before.ppn) \
        fail($sformatf("%s %s: PTE %h after the walk, expected A %0d D %0d", tag, WHAT, after, \
                       A_BIT, D_BIT)); \
      if (memory.u_axi.atomics - atomics != UPDATES) \
        fail($sformatf("%s %s: %0d AtomicCompares, expected %0d", tag, WHAT, \
                       memory.u_axi.atomics - atomics, UPDATES));

  // Svadu sets A, and D on store walks only
  `AD_FRESH("VRW")
  expect_walk({tag, " A=0 load"}, ctx, va, ACC_LOAD, FAULT_NONE);
  `AD_EXPECT("A=0 load", 1'b1, 1'b0, 1)
  `AD_FRESH("VRW")
  expect_walk({tag, " A=0 D=0 store"}, ctx, va, ACC_STORE, FAULT_NONE);
  `AD_EXPECT("A=0 D=0 store", 1'b1, 1'b1, 1)
  `AD_FRESH("VRWA")
  expect_walk({tag, " D=0 AMO"}, ctx, va, ACC_AMO, FAULT_NONE);
  `AD_EXPECT("D=0 AMO", 1'b1, 1'b1, 1)
  `AD_FRESH("VRWA")
  expect_walk({tag, " D=0 load"}, ctx, va, ACC_LOAD, FAULT_NONE);
  `AD_EXPECT("D=0 load", 1'b1, 1'b0, 0)
  `AD_FRESH("VRWAD")
  expect_walk({tag, " A=1 D=1 store"}, ctx, va, ACC_STORE, FAULT_NONE);
  `AD_EXPECT("A=1 D=1 store", 1'b1, 1'b1, 0)

  // A store that would fault on permission never sets D
  `AD_FRESH("VRA")
  expect_walk({tag, " D=0 store to read-only"}, ctx, va, ACC_STORE, FAULT_NONE);
  `AD_EXPECT("D=0 store to read-only", 1'b1, 1'b0, 0)
  `AD_FRESH("VR")
  expect_walk({tag, " A=0 store to read-only"}, ctx, va, ACC_STORE, FAULT_NONE);
  `AD_EXPECT("A=0 store to read-only", 1'b1, 1'b0, 1)
  `AD_FRESH("VRWA")
  expect_walk({tag, " D=0 user store to supervisor page"}, ctx_single(
              mode, space.root(), asid, PRIV_U), va, ACC_STORE, FAULT_NONE);
  `AD_EXPECT("D=0 user store to supervisor page", 1'b1, 1'b0, 0)

  // Svade faults instead
  `AD_FRESH("VRW")
  expect_walk({tag, " Svade A=0"}, svade, va, ACC_LOAD, FAULT_PAGE);
  `AD_EXPECT("Svade A=0", 1'b0, 1'b0, 0)
  `AD_FRESH("VRWA")
  expect_walk({tag, " Svade D=0 store"}, svade, va, ACC_STORE, FAULT_NONE);
  `AD_EXPECT("Svade D=0 store", 1'b1, 1'b0, 0)
  if (last_store_fault != FAULT_PAGE)
    fail({tag, " Svade D=0 store: expected a store-only page fault"});

  // Refused updates: an access fault for A, a store-only fault for D
  for (int how = REFUSE_CHECK; how <= REFUSE_DECERR; how++) begin
    `AD_FRESH("VRW")
    refuse(addr, addr + 7, 1'b0, 1'b1, refuse_e'(how));
    expect_walk($sformatf("%s A update refused (%0d)", tag, how), ctx, va, ACC_LOAD, FAULT_ACCESS);
    `AD_EXPECT("A update refused", 1'b0, 1'b0, (how == REFUSE_CHECK) ? 0 : 1)
    clear_refusals();
    `AD_FRESH("VRWA")
    refuse(addr, addr + 7, 1'b0, 1'b1, refuse_e'(how));
    expect_walk($sformatf("%s D update refused (%0d)", tag, how), ctx, va, ACC_STORE, FAULT_NONE);
    `AD_EXPECT("D update refused", 1'b1, 1'b0, (how == REFUSE_CHECK) ? 0 : 1)
    if (last_store_fault != FAULT_ACCESS)
      fail($sformatf("%s D update refused (%0d): expected a store-only access fault", tag, how));
    clear_refusals();
  end
  `undef AD_FRESH
  `undef AD_EXPECT
endtask

// An AtomicCompare that loses to a software write of the PTE
task automatic race_cases();
  alp_pt_builder space;
  asid_t asid;
  xlate_ctx_t ctx;
  vaddr_t va = 64'h0000_0000_2222_3000;
  paddr_t addr;
  pte_t original;
  pte_t raced;
  pte_t after;
  int unsigned atomics;
  int unsigned races;

  for (int variant = 0; variant < 3; variant++) begin
    space = new_space(AtpSv39, asid);
    ctx   = ctx_single(AtpSv39, space.root(), asid);
    space.map(va, data_page(SIZE_4K), SIZE_4K, flags("VRW"));
    addr = space.pte_addr(va, 0);
    original = mem.read64(addr);
    raced = original;
    case (variant)
      0: raced.ppn = data_page(SIZE_4K);
      1: raced.v = 1'b0;
      default: raced.a = 1'b1;
    endcase
    store.race(addr, raced);
    atomics = memory.u_axi.atomics;
    races   = store.races_fired;
    @(negedge clk);
    if (!queue_walk($sformatf("race %0d", variant), ctx, va, ACC_LOAD)) fail("race not queued");
    begin
      alp_walk_item item = board.last_queued;
      model.overlay[addr] = raced;
      item.changed = model.walk(item.req);
      model.overlay.delete();
      item.has_changed   = 1'b1;
      item.force_changed = 1'b1;
    end
    wait_idle("race");
    after = mem.read64(addr);
    if (store.races_fired != races + 1)
      fail($sformatf("race %0d: the race write never fired", variant));
    case (variant)
      0: begin
        if (memory.u_axi.atomics - atomics != 2 || after != (raced | 64'h40))
          fail($sformatf(
               "race 0: %0d AtomicCompares, PTE %h, expected 2 and %h",
               memory.u_axi.atomics - atomics,
               after,
               raced | 64'h40
               ));
      end
      1: begin
        if (memory.u_axi.atomics - atomics != 1 || after != raced)
          fail($sformatf(
               "race 1: %0d AtomicCompares, PTE %h, expected 1 and %h",
               memory.u_axi.atomics - atomics,
               after,
               raced
               ));
      end
      default: begin
        if (memory.u_axi.atomics - atomics != 1 || after != raced)
          fail($sformatf(
               "race 2: %0d AtomicCompares, PTE %h, expected 1 and %h",
               memory.u_axi.atomics - atomics,
               after,
               raced
               ));
      end
    endcase
  end
endtask

// An AXI error on one walk while fifteen others and a shootdown wait
task automatic error_cases();
  alp_pt_builder space;
  asid_t asid;
  xlate_ctx_t ctx;
  vaddr_t base = 64'h0000_0000_4000_0000;
  paddr_t addr;
  int unsigned walks = (Walkers < 16) ? Walkers : 16;
  int unsigned waited = 0;
  inv_t op = '0;

  space = new_space(AtpSv48, asid);
  ctx   = ctx_single(AtpSv48, space.root(), asid);
  for (int unsigned index = 0; index < walks; index++) begin
    space.map(base + vaddr_t'(index) * 64'h20_0000, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  end
  addr = space.pte_addr(base + vaddr_t'(walks / 2) * 64'h20_0000, 0);
  refuse(addr, addr + 7, 1'b1, 1'b0, REFUSE_SLVERR);
  axi_knobs.hold_responses = 1'b1;
  for (int unsigned index = 0; index < walks; index++) begin
    send_walk($sformatf("pending %0d", index), ctx, base + vaddr_t'(index) * 64'h20_0000, ACC_LOAD,
              (index == walks / 2) ? FAULT_ACCESS : FAULT_NONE);
  end
  while (held_walks() < walks && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  repeat (200) @(posedge clk);
  $display("  %0d walks held, %0d busy contexts, %0d AXI accesses outstanding", held_walks(), busy,
           memory.u_axi.outstanding);
  if (int'(busy) != walks) fail($sformatf("%0d busy contexts, expected %0d", busy, walks));

  // An unrelated fence stays pending while the error returns
  op.op = INV_SFENCE_VMA;
  op.global_op = 1'b1;
  op.asid_valid = 1'b1;
  op.asid = asid + 16'h7000;
  start_op(op);
  axi_knobs.hold_responses = 1'b0;
  wait_idle("error among fifteen");
  clear_refusals();
endtask

// More walks than contexts, and more contexts than AXI IDs when so built
task automatic exhaustion_cases();
  alp_pt_builder space;
  asid_t asid;
  xlate_ctx_t ctx;
  vaddr_t base = 64'h0000_0010_0000_0000;
  int unsigned walks = Walkers + 2 * Slices + 6;
  int unsigned waited = 0;

  space = new_space(AtpSv48, asid);
  ctx   = ctx_single(AtpSv48, space.root(), asid);
  for (int unsigned index = 0; index < walks; index++) begin
    space.map(base + vaddr_t'(index) * 64'h20_0000, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  end
  axi_knobs.hold_responses = 1'b1;
  walk_valid_percent = 100;
  @(negedge clk);
  for (int unsigned index = 0; index < walks; index++) begin
    void'(queue_walk($sformatf("crowd %0d", index), ctx, base + vaddr_t'(index) * 64'h20_0000,
                     ACC_LOAD));
  end
  while (int'(busy) < Walkers && waited < 4000) begin
    @(posedge clk);
    waited++;
  end
  repeat (300) @(posedge clk);
  $display("  %0d walks offered, %0d held, %0d busy contexts, %0d AXI accesses outstanding", walks,
           held_walks(), busy, memory.u_axi.outstanding);
  if (int'(busy) != Walkers) fail($sformatf("%0d busy contexts, expected %0d", busy, Walkers));
  if (memory.u_axi.outstanding > AxiIds || memory.u_axi.outstanding > Walkers)
    fail($sformatf("%0d AXI accesses outstanding", memory.u_axi.outstanding));
  if (AxiIds < Walkers && memory.u_axi.outstanding != AxiIds)
    fail($sformatf(
         "%0d AXI accesses outstanding, expected every ID (%0d)", memory.u_axi.outstanding, AxiIds));
  axi_knobs.hold_responses = 1'b0;
  wait_idle("exhaustion");
  default_knobs();
endtask

// Invalidations: marked walks restart, others keep going
task automatic inv_cases();
  alp_pt_builder space;
  alp_pt_builder other;
  asid_t asid;
  asid_t other_asid;
  xlate_ctx_t ctx;
  xlate_ctx_t other_ctx;
  vaddr_t base = 64'h0000_0000_6000_0000;
  paddr_t leaf;
  pte_t pte;
  inv_t op;
  int unsigned waited;
  int unsigned acked;

  space = new_space(AtpSv39, asid);
  other = new_space(AtpSv39, other_asid);
  ctx = ctx_single(AtpSv39, space.root(), asid);
  other_ctx = ctx_single(AtpSv39, other.root(), other_asid);
  for (int unsigned index = 0; index < 8; index++) begin
    space.map(base + vaddr_t'(index) * 64'h1000, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
    other.map(base + vaddr_t'(index) * 64'h1000, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  end

  // Walks held in memory across a covering fence restart with the new PTE
  $display("  restart of walks held across a covering fence");
  axi_knobs.hold_responses = 1'b1;
  for (int unsigned index = 0; index < 4; index++) begin
    send_walk($sformatf("held %0d", index), ctx, base + vaddr_t'(index) * 64'h1000, ACC_LOAD);
    send_walk($sformatf("other %0d", index), other_ctx, base + vaddr_t'(index) * 64'h1000,
              ACC_LOAD);
  end
  waited = 0;
  while (held_walks() < 8 && waited < 2000) begin
    @(posedge clk);
    waited++;
  end
  repeat (50) @(posedge clk);
  @(negedge clk);
  board.mark_restart(asid);
  leaf = space.pte_addr(base, 0);
  pte = mem.read64(leaf);
  pte.ppn = data_page(SIZE_4K);
  change_word(leaf, pte);
  op = '0;
  op.op = INV_SFENCE_VMA;
  op.global_op = 1'b1;
  op.addr_valid = 1'b1;
  op.vpn = base[XlenWidth-1:PageOffsetWidth];
  op.asid_valid = 1'b1;
  op.asid = asid;
  acked = ops_done;
  start_op(op);
  waited = 0;
  while (ops_done == acked && waited < 200) begin
    @(posedge clk);
    waited++;
  end
  if (ops_done == acked) fail("fence not acknowledged while memory holds its responses");
  axi_knobs.hold_responses = 1'b0;
  wait_idle("restart");

  // A fence of another address space leaves walks alone
  $display("  fence of another address space");
  for (int unsigned index = 0; index < 8; index++) begin
    send_walk($sformatf("unrelated %0d", index), ctx, base + vaddr_t'(index) * 64'h1000, ACC_LOAD);
  end
  op = '0;
  op.op = INV_SFENCE_VMA;
  op.asid_valid = 1'b1;
  op.asid = other_asid;
  run_op(op);
  op.op = INV_HFENCE_GVMA;
  op.asid_valid = 1'b0;
  run_op(op);
  wait_idle("unrelated");

  // A pointer change is seen once a fence without address completes
  $display("  pointer change and fence without address");
  solo_walk("pte_before pointer change", ctx, base + 64'h2000, ACC_LOAD);
  begin
    paddr_t pointer = space.pte_addr(base, 1);
    ppn_t   fresh_table = table_pool.alloc(1, 1);
    pte_t   new_leaf = flags("VRWAD");
    pte_t   new_pointer;
    new_pointer = mem.read64(pointer);
    for (int unsigned index = 0; index < 512; index++) begin
      mem.write64((paddr_t'(fresh_table) << PageOffsetWidth) + paddr_t'(index * PteBytes),
                  mem.read64(
                  (paddr_t'(new_pointer.ppn) << PageOffsetWidth) + paddr_t'(index * PteBytes)));
    end
    new_leaf.ppn = data_page(SIZE_4K);
    mem.write64((paddr_t'(fresh_table) << PageOffsetWidth) + paddr_t'(alp_pt_index(
                base + 64'h2000, 0, AtpSv39, 1'b0) * PteBytes), new_leaf);
    new_pointer = mem.read64(pointer);
    new_pointer.ppn = fresh_table;
    send_walk("during pointer change", ctx, base + 64'h2000, ACC_LOAD);
    @(negedge clk);
    change_word(pointer, new_pointer);
    send_walk("window", ctx, base + 64'h2000, ACC_LOAD);
    op = '0;
    op.op = INV_SFENCE_VMA;
    op.global_op = 1'b1;
    op.asid_valid = 1'b1;
    op.asid = asid;
    run_op(op);
    wait_idle("pointer change");
    solo_walk("after pointer fence", ctx, base + 64'h2000, ACC_LOAD);
  end

  // A tag-policy operation while walks wait
  $display("  tag-policy operation over walks in flight");
  axi_knobs.hold_responses = 1'b1;
  for (int unsigned index = 4; index < 8; index++) begin
    send_walk($sformatf("tag window %0d", index), ctx, base + vaddr_t'(index) * 64'h1000, ACC_LOAD);
  end
  repeat (100) @(posedge clk);
  op = '0;
  op.op = INV_TAG_POLICY;
  op.global_op = 1'b1;
  op.hpa_first = '0;
  op.hpa_last = '1;
  start_op(op);
  repeat (50) @(posedge clk);
  axi_knobs.hold_responses = 1'b0;
  wait_idle("tag policy");

  // Requests far behind the epoch count
  $display("  walk requests more than the history behind");
  for (int unsigned index = 0; index < 6; index++) begin
    op = '0;
    op.op = INV_SFENCE_VMA;
    op.asid_valid = 1'b1;
    op.asid = other_asid;
    run_op(op);
  end
  @(negedge clk);
  if (queue_walk("far behind", ctx, base + 64'h5000, ACC_LOAD)) begin
    alp_walk_item item = board.last_queued;
    item.keep_epoch = 1'b1;
    item.req.epoch  = epoch_t'(epoch - 6);
  end
  wait_idle("far behind");
endtask

// Reset with walks in flight, then a walk in the first cycle
task automatic reset_cases();
  alp_pt_builder space;
  asid_t asid;
  xlate_ctx_t ctx;
  vaddr_t base = 64'h0000_0000_7000_0000;

  space = new_space(AtpSv48, asid);
  ctx   = ctx_single(AtpSv48, space.root(), asid);
  for (int unsigned index = 0; index < 64; index++) begin
    pte_t pte = flags("VRW");
    if (index % 3 == 0) pte = flags("VRWAD");
    space.map(base + vaddr_t'(index) * 64'h20_0000, data_page(SIZE_4K), SIZE_4K, pte);
  end
  axi_knobs.latency_min = 10;
  axi_knobs.latency_max = 80;
  for (int unsigned round = 0; round < 4; round++) begin
    int unsigned done_before = walks_done;
    int unsigned waited = 0;
    $display("  reset %0d with walks in flight", round);
    for (int unsigned index = 0; index < 24; index++) begin
      @(negedge clk);
      void'(queue_walk(
          $sformatf(
              "reset %0d walk %0d", round, index
          ),
          ctx,
          base + vaddr_t'((round * 16 + index) % 64) * 64'h20_0000,
          (index % 2) ? ACC_STORE : ACC_LOAD
      ));
    end

    // Reset once some walks are answered and others are still held
    while ((walks_done - done_before < 2 || held_walks() < 2) && waited < 5000) begin
      @(posedge clk);
      waited++;
    end
    repeat ($urandom % 8) @(posedge clk);
    $display("    %0d answered, %0d held, %0d AXI accesses open at reset",
             walks_done - done_before, held_walks(), memory.u_axi.outstanding);
    if (held_walks() == 0) fail("reset: no walk in flight");
    apply_reset(urange(1, 4));
    wait_idle("after reset");
  end
  default_knobs();

  // First-cycle request
  $display("  walk in the first cycle after reset");
  @(negedge clk);
  rst_n = 1'b0;
  drop_in_flight();
  if (!queue_walk("first cycle", ctx, base + 64'h3000, ACC_LOAD)) fail("first walk not queued");
  repeat (3) @(posedge clk);
  @(negedge clk);
  release_pending = 1'b1;
  @(posedge clk);
  rst_n <= 1'b1;
  @(negedge clk);
  release_pending = 1'b0;
  begin
    int unsigned slice = int'(alp_slice_of(vpn_t'((base + 64'h3000) >> 12), Slices));
    if (!walk_valid[slice]) fail("first-cycle walk not offered");
    else if (!walk_ready[slice]) $display("  first-cycle walk waits: ready low after reset");
  end
  wait_idle("first cycle");
endtask

// Bare translations read no PTE
task automatic bare_cases();
  xlate_ctx_t  machine = ctx_single(AtpSv39, 44'h12345, 16'h1, PRIV_M);
  xlate_ctx_t  bare = ctx_single(AtpBare, '0, '0, PRIV_S);
  int unsigned reads = memory.u_axi.reads;
  expect_walk("bare M-mode", machine, 64'h0000_1234_5678_9000, ACC_LOAD, FAULT_NONE);
  expect_walk("bare M-mode top of PA", machine, 64'h00ff_ffff_ffff_f000, ACC_FETCH, FAULT_NONE);
  expect_walk("bare M-mode past PA", machine, 64'h0100_0000_0000_0000, ACC_LOAD, FAULT_ACCESS);
  expect_walk("bare satp", bare, 64'h0000_0000_8000_0000, ACC_STORE, FAULT_NONE);
  expect_walk("bare satp past PA", bare, 64'hff00_0000_0000_0000, ACC_STORE, FAULT_ACCESS);
  if (memory.u_axi.reads != reads) fail("a Bare walk read memory");
endtask

// Random walks over many spaces, sizes, bits and refusals
task automatic random_cases(int unsigned count);
  alp_pt_builder spaces[4];
  asid_t asids[4];
  atp_mode_t modes[4];
  int unsigned blocks[4];
  int unsigned regions[4];
  int unsigned issued = 0;
  int unsigned attempts = 0;
  for (int unsigned index = 0; index < 4; index++) begin
    modes[index]   = (index % 2) ? AtpSv48 : AtpSv39;
    spaces[index]  = new_space(modes[index], asids[index]);
    blocks[index]  = 0;
    regions[index] = 128;
  end
  while (issued < count && attempts < count * 20) begin
    int unsigned which = $urandom % 4;
    alp_pt_builder space = spaces[which];
    vaddr_t va = vaddr_t'(blocks[which]) << 21;
    page_size_e size;
    pte_t pte = '0;
    int unsigned pick = $urandom % 100;
    attempts++;
    blocks[which]++;
    size = (pick < 60) ? SIZE_4K : (pick < 80) ? SIZE_64K : SIZE_2M;
    if ($urandom % 30 == 0 && regions[which] < 250) begin
      size = SIZE_1G;
      va   = vaddr_t'(regions[which]) << 30;
      regions[which]++;
    end
    pte.v = 1'b1;
    pte.r = chance(85);
    pte.w = chance(60);
    pte.x = chance(40);
    pte.u = chance(30);
    pte.g = chance(10);
    pte.a = chance(70);
    pte.d = chance(60);
    if (chance(5)) pte.pbmt = pbmt_e'($urandom % 4);
    if (!pte.r && !pte.x) pte.r = 1'b1;
    space.map(va, data_page(size), size, pte);

    // Break or refuse some of them
    if (chance(6)) begin
      pte_t raw = space.read_raw(va, alp_size_level(size));
      raw[$urandom%64] ^= 1'b1;
      space.write_raw(va, alp_size_level(size), raw);
    end
    if (chance(6)) begin
      paddr_t addr = space.pte_addr(va, alp_size_level(size));
      refuse(addr, addr + 7, chance(50), 1'b1, refuse_e'($urandom % 3));
    end
    if (size != SIZE_1G && chance(3)) begin
      paddr_t addr = space.pte_addr(va, 1);
      refuse(addr, addr + 7, 1'b1, 1'b0, refuse_e'($urandom % 3));
    end

    // One to three walks into the page
    for (int unsigned walk = 0; walk < 1 + $urandom % 3; walk++) begin
      xlate_ctx_t ctx = ctx_single(
          modes[which],
          space.root(),
          asids[which],
          chance(
              30
          ) ? PRIV_U : PRIV_S,
          chance(
              70
          ),
          chance(
              80
          ),
          chance(
              30
          ),
          chance(
              20)
      );
      vaddr_t offset = vaddr_t'($urandom) & vaddr_t'(alp_size_pages(size) * 4096 - 1);
      access_e access = access_e'($urandom % 4);
      @(negedge clk);
      if (queue_walk(
              $sformatf(
                  "random %0d", issued
              ),
              ctx,
              va | (offset & ~64'hfff),
              access,
              -1,
              access == ACC_LOAD && chance(
                  10)
          ))
        issued++;
      if (open_walks() > 40) repeat (20) @(negedge clk);
    end
  end
  wait_idle("random");
  clear_refusals();
endtask

// Two-stage translation and guest-page faults
task automatic two_stage_cases(atp_mode_t vs_mode, atp_mode_t g_mode);
  alp_page_pool guest_pool = new(44'h40000, 64'h10000);
  alp_pt_builder gstage = new(mem, table_pool, g_mode, 1'b1);
  alp_pt_builder vs = new(mem, guest_pool, vs_mode, 1'b0);
  vmid_t vmid = next_vmid;
  asid_t asid = next_asid;
  xlate_ctx_t ctx;
  xlate_ctx_t gonly;
  vaddr_t va = 64'h0000_0000_5555_6000;
  ppn_t guest_page;
  paddr_t table_gpa;
  pte_t pte;
  string tag = $sformatf(
      "%s/%s", vs_mode == AtpSv48 ? "sv48" : "sv39", g_mode == AtpSv48 ? "sv48x4" : "sv39x4"
  );
  next_vmid++;
  next_asid++;
  vs.attach_gstage(gstage, flags("VRWUAD"));
  ctx = ctx_two(vs_mode, vs.root(), asid, g_mode, gstage.root(), vmid);
  gonly = ctx_two(AtpBare, '0, asid, g_mode, gstage.root(), vmid);

  // Guest page over a host 4 KiB page and over a host 2 MiB page
  guest_page = 44'h0_1000_0;
  vs.map(va, guest_page, SIZE_4K, flags("VRWAD"));
  gstage.map(vaddr_t'(guest_page) << 12, data_page(SIZE_4K), SIZE_4K, flags("VRWUAD"));
  expect_walk({tag, " 4 KiB over 4 KiB"}, ctx, va, ACC_LOAD, FAULT_NONE);
  vs.map(va + 64'h20_0000, 44'h0_2000_0, SIZE_2M, flags("VRWAD"));
  gstage.map((vaddr_t'(44'h0_2000_0) << 12) + ((va + 64'h20_0000) & 64'h1f_f000), data_page(SIZE_4K
             ), SIZE_4K, flags("VRWUAD"));
  expect_walk({tag, " 2 MiB over 4 KiB"}, ctx, va + 64'h20_0000, ACC_STORE, FAULT_NONE);
  vs.map(va + 64'h40_0000, 44'h0_3000_1, SIZE_4K, flags("VRXAD"));
  gstage.map(vaddr_t'(44'h0_3000_0) << 12, data_page(SIZE_2M), SIZE_2M, flags("VRXUAD"));
  expect_walk({tag, " 4 KiB over 2 MiB"}, ctx, va + 64'h40_0000, ACC_FETCH, FAULT_NONE);

  // G-stage fault of the final guest-physical address
  vs.map(va + 64'h60_0000, 44'h0_8000_0, SIZE_4K, flags("VRWAD"));
  expect_walk({tag, " final GPA unmapped"}, ctx, va + 64'h60_0000, ACC_LOAD, FAULT_GUEST);
  vs.map(va + 64'h80_0000, 44'h0_9000_0, SIZE_4K, flags("VRWAD"));
  gstage.map(vaddr_t'(44'h0_9000_0) << 12, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  expect_walk({tag, " final G leaf without U"}, ctx, va + 64'h80_0000, ACC_LOAD, FAULT_GUEST);

  // G-stage fault of a guest page-table page, an implicit access
  vs.map(va + 64'h4000_0000, 44'h0_a000_0, SIZE_4K, flags("VRWAD"));
  table_gpa = vs.pte_addr(va + 64'h4000_0000, 0);
  pte = '0;
  gstage.write_raw(vaddr_t'(table_gpa) & ~64'hfff, 0, pte);
  expect_walk({tag, " table page unmapped"}, ctx, va + 64'h4000_0000, ACC_LOAD, FAULT_GUEST);

  // VS-stage A update needs write permission on the table page
  vs.map(va + 64'h8000_0000, 44'h0_7000_0, SIZE_4K, flags("VRW"));
  gstage.map(vaddr_t'(44'h0_7000_0) << 12, data_page(SIZE_4K), SIZE_4K, flags("VRWUAD"));
  table_gpa = vs.pte_addr(va + 64'h8000_0000, 0);
  pte = gstage.read_raw(vaddr_t'(table_gpa) & ~64'hfff, 0);
  pte.w = 1'b0;
  gstage.write_raw(vaddr_t'(table_gpa) & ~64'hfff, 0, pte);
  expect_walk({tag, " VS A update to read-only table"}, ctx, va + 64'h8000_0000, ACC_LOAD,
              FAULT_GUEST);

  // The A update and the final guest-physical address both fault
  vs.map(va + 64'h8000_0000 + 64'h1000, 44'h0_b000_0, SIZE_4K, flags("VRW"));
  expect_walk({tag, " VS A update and final GPA both fault"}, ctx, va + 64'h8000_0000 + 64'h1000,
              ACC_LOAD, FAULT_GUEST);

  // G-stage only
  gstage.map(64'h0000_0001_2000_0000, data_page(SIZE_4K), SIZE_4K, flags("VRWUAD"));
  expect_walk({tag, " G-stage only"}, gonly, 64'h0000_0001_2000_0000, ACC_LOAD, FAULT_NONE);
  expect_walk({tag, " G-stage only, GPA out of range"}, gonly, 64'h0008_0000_0000_0000, ACC_LOAD,
              FAULT_GUEST);
  gstage.map(64'h0000_0001_2000_1000, data_page(SIZE_4K), SIZE_4K, flags("VRWU"));
  expect_walk({tag, " G-stage only, A=0 under Svade"}, ctx_two(
              AtpBare, '0, asid, g_mode, gstage.root(), vmid, PRIV_S, 1'b0),
              64'h0000_0001_2000_1000, ACC_LOAD, FAULT_GUEST);
endtask

// Entry of the last result against a hand-computed page and sizes
task automatic expect_entry(string name, ppn_t ppn, page_size_e size, page_size_e leaf_size);
  entry_t entry = last_result.fill.entry;
  if (last_result.fill.fault.kind != FAULT_NONE || entry.ppn != ppn || entry.size != size ||
      entry.leaf_size != leaf_size) begin
    fail($sformatf("%s: fault %0d, ppn %h size %s leaf %s, expected ppn %h size %s leaf %s", name,
                   last_result.fill.fault.kind, entry.ppn, entry.size.name(),
                   entry.leaf_size.name(), ppn, size.name(), leaf_size.name()));
  end
endtask

// Sv48 and Sv48x4 leaves at level 3
task automatic terapage_cases();
  localparam ppn_t VsLeaf = 44'h0_0800_0000_0;
  localparam ppn_t GLeaf = 44'h0_1000_0000_0;
  localparam ppn_t BothLeaf = 44'h0_1800_0000_0;
  localparam vaddr_t VsBase = 64'h0000_0080_0000_0000;
  localparam vaddr_t GuestBase = 64'h0000_0100_0000_0000;
  localparam vaddr_t Offset = 64'h12_3456_7000;
  alp_page_pool guest_pool = new(44'h40000, 64'h10000);
  alp_pt_builder space;
  alp_pt_builder gstage;
  alp_pt_builder vs;
  alp_pt_builder identity_g;
  alp_pt_builder flat_vs;
  asid_t asid;
  vmid_t vmid;
  xlate_ctx_t ctx;
  xlate_ctx_t svade;
  xlate_ctx_t gonly;
  paddr_t addr;
  pte_t after;
  ppn_t offset_pages = ppn_t'(Offset >> PageOffsetWidth);
  int unsigned atomics;
  int unsigned reads;

  // Single stage: the 1 GiB piece looked up, leaf size kept for fences
  space = new_space(AtpSv48, asid);
  ctx = ctx_single(AtpSv48, space.root(), asid);
  space.map_level(VsBase, VsLeaf, 3, flags("VRWXAD"));
  expect_walk("sv48 512 GiB load", ctx, VsBase + Offset, ACC_LOAD, FAULT_NONE);
  expect_entry("sv48 512 GiB load", VsLeaf + offset_pages, SIZE_1G, SIZE_512G);
  expect_walk("sv48 512 GiB base store", ctx, VsBase, ACC_STORE, FAULT_NONE);
  expect_entry("sv48 512 GiB base store", VsLeaf, SIZE_1G, SIZE_512G);
  expect_walk("sv48 512 GiB last page", ctx, VsBase + 64'h7f_ffff_f000, ACC_FETCH, FAULT_NONE);
  expect_entry("sv48 512 GiB last page", VsLeaf + ppn_t'(27'h7ffffff), SIZE_1G, SIZE_512G);

  // Misaligned: any of PPN bits 26:0 set
  space = new_space(AtpSv48, asid);
  ctx = ctx_single(AtpSv48, space.root(), asid);
  space.map_level(VsBase, VsLeaf | 44'h1, 3, flags("VRWAD"));
  expect_walk("sv48 512 GiB misaligned by one page", ctx, VsBase + Offset, ACC_LOAD, FAULT_PAGE);

  // A and D on a level-3 leaf, Svadu then Svade
  space = new_space(AtpSv48, asid);
  ctx = ctx_single(AtpSv48, space.root(), asid);
  svade = ctx_single(AtpSv48, space.root(), asid, PRIV_S, 1'b0);
  space.map_level(VsBase, VsLeaf, 3, flags("VRW"));
  addr = space.pte_addr(VsBase, 3);
  atomics = memory.u_axi.atomics;
  expect_walk("sv48 512 GiB Svade A=0", svade, VsBase + Offset, ACC_LOAD, FAULT_PAGE);
  expect_walk("sv48 512 GiB A=0 load", ctx, VsBase + Offset, ACC_LOAD, FAULT_NONE);
  after = mem.read64(addr);
  if (!after.a || after.d || memory.u_axi.atomics - atomics != 1)
    fail($sformatf("sv48 512 GiB A=0 load: PTE %h after %0d AtomicCompares", after,
                   memory.u_axi.atomics - atomics));
  expect_walk("sv48 512 GiB Svade D=0 store", svade, VsBase + Offset, ACC_STORE, FAULT_NONE);
  if (last_store_fault != FAULT_PAGE)
    fail("sv48 512 GiB Svade D=0 store: expected a store-only page fault");
  expect_walk("sv48 512 GiB D=0 store", ctx, VsBase + Offset, ACC_STORE, FAULT_NONE);
  after = mem.read64(addr);
  if (!after.a || !after.d || memory.u_axi.atomics - atomics != 2)
    fail($sformatf("sv48 512 GiB D=0 store: PTE %h after %0d AtomicCompares", after,
                   memory.u_axi.atomics - atomics));
  expect_entry("sv48 512 GiB D=0 store", VsLeaf + offset_pages, SIZE_1G, SIZE_512G);

  // G stage: alone, under a 4 KiB first-stage page, and under a first-stage 512 GiB leaf
  gstage = new(mem, table_pool, AtpSv48, 1'b1);
  vs = new(mem, guest_pool, AtpSv48, 1'b0);
  vmid = next_vmid;
  asid = next_asid;
  next_vmid++;
  next_asid++;
  vs.attach_gstage(gstage, flags("VRWUAD"));
  ctx = ctx_two(AtpSv48, vs.root(), asid, AtpSv48, gstage.root(), vmid);
  gonly = ctx_two(AtpBare, '0, asid, AtpSv48, gstage.root(), vmid);
  gstage.map_level(GuestBase, GLeaf, 3, flags("VRWXUAD"));
  expect_walk("sv48x4 512 GiB G-stage only", gonly, GuestBase + Offset, ACC_LOAD, FAULT_NONE);
  expect_entry("sv48x4 512 GiB G-stage only", GLeaf + offset_pages, SIZE_1G, SIZE_512G);
  vs.map(64'h0000_0000_5555_6000, ppn_t'((GuestBase + Offset) >> PageOffsetWidth), SIZE_4K,
         flags("VRWAD"));
  expect_walk("sv48/sv48x4 4 KiB over 512 GiB", ctx, 64'h0000_0000_5555_6000, ACC_STORE,
              FAULT_NONE);
  expect_entry("sv48/sv48x4 4 KiB over 512 GiB", GLeaf + offset_pages, SIZE_4K, SIZE_4K);
  gstage.map_level(GuestBase + 64'h80_0000_0000, BothLeaf, 3, flags("VRWXUAD"));
  vs.map_level(VsBase, ppn_t'((GuestBase + 64'h80_0000_0000) >> PageOffsetWidth), 3,
               flags("VRWXAD"));
  expect_walk("sv48/sv48x4 512 GiB over 512 GiB", ctx, VsBase + Offset, ACC_LOAD, FAULT_NONE);
  expect_entry("sv48/sv48x4 512 GiB over 512 GiB", BothLeaf + offset_pages, SIZE_1G, SIZE_512G);

  // G-stage misaligned leaf, and its A bit set by the walk
  gstage.map_level(GuestBase + 64'h100_0000_0000, GLeaf | 44'h200, 3, flags("VRWXUAD"));
  expect_walk("sv48x4 512 GiB misaligned", gonly, GuestBase + 64'h100_0000_0000, ACC_LOAD,
              FAULT_GUEST);
  gstage.map_level(GuestBase + 64'h180_0000_0000, GLeaf, 3, flags("VRWXU"));
  addr = gstage.pte_addr(GuestBase + 64'h180_0000_0000, 3);
  atomics = memory.u_axi.atomics;
  expect_walk("sv48x4 512 GiB A=0 D=0 store", gonly, GuestBase + 64'h180_0000_0000 + Offset,
              ACC_STORE, FAULT_NONE);
  after = mem.read64(addr);
  if (!after.a || !after.d || memory.u_axi.atomics - atomics != 1)
    fail($sformatf("sv48x4 512 GiB A=0 D=0 store: PTE %h after %0d AtomicCompares", after,
                   memory.u_axi.atomics - atomics));
  expect_entry("sv48x4 512 GiB A=0 D=0 store", GLeaf + offset_pages, SIZE_1G, SIZE_512G);

  // Guest tables behind one G-stage 512 GiB leaf: the G leaf cache keeps it as a leaf, so the
  // second walk reads only its first-stage level-0 PTE
  identity_g = new(mem, table_pool, AtpSv48, 1'b1);
  flat_vs = new(mem, table_pool, AtpSv48, 1'b0);
  vmid = next_vmid;
  asid = next_asid;
  next_vmid++;
  next_asid++;
  identity_g.map_level(64'h0, 44'h0, 3, flags("VRWXUAD"));
  ctx = ctx_two(AtpSv48, flat_vs.root(), asid, AtpSv48, identity_g.root(), vmid);
  flat_vs.map(64'h0000_0000_7000_0000, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  flat_vs.map(64'h0000_0000_7000_1000, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  expect_walk("guest tables in a G-stage 512 GiB leaf, first", ctx, 64'h0000_0000_7000_0000,
              ACC_LOAD, FAULT_NONE);
  reads = memory.u_axi.reads;
  expect_walk("guest tables in a G-stage 512 GiB leaf, second", ctx, 64'h0000_0000_7000_1000,
              ACC_LOAD, FAULT_NONE);
  expect_entry("guest tables in a G-stage 512 GiB leaf, second", next_data - 1, SIZE_4K, SIZE_4K);
  if (memory.u_axi.reads - reads != 1)
    fail($sformatf("guest tables in a G-stage 512 GiB leaf: second walk read %0d PTEs, expected 1",
                   memory.u_axi.reads - reads));
endtask

task automatic run_test(string test);
  case (test)
    "walk_sv39": pte_fault_cases(AtpSv39);
    "walk_sv48": pte_fault_cases(AtpSv48);
    "walk_pages": begin
      page_cases(AtpSv39);
      page_cases(AtpSv48);
    end
    "walk_ad": begin
      ad_cases(AtpSv39);
      ad_cases(AtpSv48);
    end
    "walk_race": race_cases();
    "walk_error": error_cases();
    "walk_exhaust": exhaustion_cases();
    "walk_inv": inv_cases();
    "walk_reset": reset_cases();
    "walk_bare": bare_cases();
    "walk_random": begin
      random_cases(600);
      axi_knobs.latency_min = 20;
      axi_knobs.latency_max = 90;
      result_ready_percent  = 40;
      random_cases(400);
    end
    "walk_two_stage": begin
      two_stage_cases(AtpSv39, AtpSv39);
      two_stage_cases(AtpSv48, AtpSv48);
    end
    "walk_starving": starving_cases();
    "walk_grant_ops": grant_ops_cases();
    "walk_held_ops": held_ops_cases();
    "walk_gvma_leaf": gvma_leaf_cases();
    "walk_cache_fill": cache_fill_cases();
    "walk_terapage": terapage_cases();
    "walk_gpa": begin
      gpa_cases(AtpSv39, AtpSv39);
      gpa_cases(AtpSv48, AtpSv48);
    end
    "walk_gstage_a_refused": begin
      gstage_a_refused_cases(AtpSv39, AtpSv39);
      gstage_a_refused_cases(AtpSv48, AtpSv48);
    end
    "walk_vs_dirty_chain": begin
      vs_dirty_chain_cases(AtpSv39);
      vs_dirty_chain_cases(AtpSv48);
    end
    "walk_vs_ad_before_g": begin
      vs_ad_order_cases(AtpSv39, AtpSv39);
      vs_ad_order_cases(AtpSv48, AtpSv48);
    end
    "walk_vs_dirty_refused": begin
      vs_dirty_refused_cases(AtpSv39, AtpSv39);
      vs_dirty_refused_cases(AtpSv48, AtpSv48);
    end
    "walk_vs_dirty_gfault": begin
      vs_dirty_gfault_cases(AtpSv39, AtpSv39);
      vs_dirty_gfault_cases(AtpSv48, AtpSv48);
    end
    "walk_vs_dirty_then_g": begin
      vs_dirty_then_g_cases(AtpSv39, AtpSv39);
      vs_dirty_then_g_cases(AtpSv48, AtpSv48);
    end
    default: fail($sformatf("unknown test %s", test));
  endcase
endtask
