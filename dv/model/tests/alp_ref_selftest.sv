// Reference model self-test
// Responses and fills are checked on a few fields each.
/* verilator lint_off UNUSEDSIGNAL */
module alp_ref_selftest;
  import alp_pkg::*;
  import alp_ref_pkg::*;

  // PTE flag bits (Sv39 page table entry)
  localparam logic [63:0] FlagV = 64'h1;
  localparam logic [63:0] FlagR = 64'h2;
  localparam logic [63:0] FlagW = 64'h4;
  localparam logic [63:0] FlagX = 64'h8;
  localparam logic [63:0] FlagU = 64'h10;
  localparam logic [63:0] FlagG = 64'h20;
  localparam logic [63:0] FlagA = 64'h40;
  localparam logic [63:0] FlagD = 64'h80;
  localparam logic [63:0] FlagN = 64'h8000_0000_0000_0000;
  localparam logic [63:0] PbmtNc = 64'h2000_0000_0000_0000;
  localparam logic [63:0] PbmtIo = 64'h4000_0000_0000_0000;
  localparam logic [63:0] PbmtRsv = 64'h6000_0000_0000_0000;
  localparam logic [63:0] Rsv54 = 64'h0040_0000_0000_0000;
  localparam logic [63:0] Leaf = FlagV | FlagR | FlagW | FlagA | FlagD;
  localparam longint unsigned WatchdogSteps = 100000;

  alp_mem_image mem;
  alp_ref_model model;
  int unsigned passed;
  int unsigned failed;
  longint unsigned step;

  // Stop a run that hangs
  initial begin
    for (longint unsigned i = 0; i < WatchdogSteps; i++) #1;
    $fatal(1, "FAIL alp_ref_selftest: watchdog after %0d steps", WatchdogSteps);
  end

  // PTE value from a PPN and flags
  function automatic logic [63:0] pte(logic [43:0] ppn, logic [63:0] flags);
    return (64'(ppn) << 10) | flags;
  endfunction

  // Tell whether the last lookup made one A/D update only, to the given PTE with the given value
  function automatic bit one_update(paddr_t addr, logic [63:0] new_pte);
    return model.updates.size() == 1 && model.updates[0].addr == addr &&
        model.updates[0].new_pte == new_pte;
  endfunction

  // Context of an Sv39 single-stage lookup
  function automatic xlate_ctx_t sv39(priv_e priv);
    xlate_ctx_t ctx = '0;
    ctx.priv = priv;
    ctx.satp_mode = AtpSv39;
    ctx.satp_asid = 16'h0001;
    ctx.satp_ppn = 44'h80000;
    ctx.adue = 1'b1;
    return ctx;
  endfunction

  // Context of an Sv39 over Sv39x4 lookup
  function automatic xlate_ctx_t two_stage(priv_e priv);
    xlate_ctx_t ctx = '0;
    ctx.priv = priv;
    ctx.virt = 1'b1;
    ctx.vsatp_mode = AtpSv39;
    ctx.vsatp_asid = 16'h0002;
    ctx.vsatp_ppn = 44'h10000;
    ctx.hgatp_mode = AtpSv39;
    ctx.hgatp_vmid = 14'h0005;
    ctx.hgatp_ppn = 44'h90000;
    ctx.adue = 1'b1;
    ctx.vs_adue = 1'b1;
    return ctx;
  endfunction

  // Lookup request
  function automatic lookup_req_t request(vaddr_t vaddr, access_e access, xlate_ctx_t ctx,
                                          bit hlvx = 1'b0);
    lookup_req_t req = '0;
    req.tag = 8'(passed + failed);
    req.vaddr = vaddr;
    req.access = access;
    req.hlvx = hlvx;
    req.ctx = ctx;
    return req;
  endfunction

  // Compare one prediction with a hand-written response
  task automatic expect_rsp(string name, lookup_req_t req, ctrl_t ctrl, lookup_rsp_t expected);
    lookup_rsp_t seen;
    string diff;
    #1;
    step++;
    expected.tag = req.tag;
    seen = model.predict(req, ctrl);
    if (model.rsp_match(expected, seen, diff)) begin
      passed++;
      $display("  ok    %s", name);
    end else begin
      failed++;
      $error("  FAIL  %s: %s", name, diff);
    end
  endtask

  // Expect a translation
  task automatic expect_pa(string name, lookup_req_t req, paddr_t paddr, pbmt_e pbmt = PBMT_PMA,
                           ctrl_t ctrl = '0, tag_attr_t attr = '0);
    lookup_rsp_t expected = '0;
    expected.paddr = paddr;
    expected.pbmt = pbmt;
    expected.tag_attr = attr;
    expect_rsp(name, req, ctrl, expected);
  endtask

  // Expect a fault
  task automatic expect_fault(string name, lookup_req_t req, cause_e cause, vaddr_t gpa = '0,
                              bit implicit = 1'b0, bit implicit_write = 1'b0, ctrl_t ctrl = '0);
    lookup_rsp_t expected = '0;
    expected.fault = 1'b1;
    expected.cause = cause;
    expected.tval = req.vaddr;
    expected.gpa = gpa;
    expected.implicit = implicit;
    expected.implicit_write = implicit_write;
    expect_rsp(name, req, ctrl, expected);
  endtask

  // Check a condition
  task automatic expect_true(string name, bit condition);
    #1;
    if (condition) begin
      passed++;
      $display("  ok    %s", name);
    end else begin
      failed++;
      $error("  FAIL  %s", name);
    end
  endtask

  // Sv39 tables: root 0x8000_0000, L1 0x8000_1000, L0 0x8000_2000
  // VA 0x4020_3xxx has VPN[2] = 1, VPN[1] = 1, VPN[0] = 3.
  task automatic build_sv39();
    mem.write64(56'h8000_0008, pte(44'h80001, FlagV));
    mem.write64(56'h8000_1008, pte(44'h80002, FlagV));
    mem.write64(56'h8000_2018, pte(44'h12345, Leaf));
  endtask

  // Two-stage tables
  // G-stage: root 0x9000_0000 (16 KiB), L1 0x9000_4000; GPA 0x1000_0000 is a
  // 2 MiB page at HPA 0xA000_0000. VS-stage in guest memory: root GPA
  // 0x1000_0000, L1 0x1000_1000, L0 0x1000_2000; VA 0x4020_3xxx maps to GPA
  // 0x1005_0xxx.
  task automatic build_two_stage();
    mem.write64(56'h9000_0000, pte(44'h90004, FlagV));
    mem.write64(56'h9000_4400, pte(44'hA0000, Leaf | FlagU));
    mem.write64(56'hA000_0008, pte(44'h10001, FlagV));
    mem.write64(56'hA000_1008, pte(44'h10002, FlagV));
    mem.write64(56'hA000_2018, pte(44'h10050, Leaf));
  endtask

  // Single-stage PTE rules
  task automatic test_sv39_pte_rules();
    xlate_ctx_t s = sv39(PRIV_S);
    $display("Sv39 PTE rules");
    build_sv39();
    expect_pa("sv39 load 4 KiB", request(64'h4020_3abc, ACC_LOAD, s), 56'h1234_5abc);
    expect_pa("sv39 store 4 KiB", request(64'h4020_3abc, ACC_STORE, s), 56'h1234_5abc);
    expect_fault("sv39 fetch without X", request(64'h4020_3abc, ACC_FETCH, s), CAUSE_FETCH_PAGE);
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR | FlagA | FlagD));
    expect_fault("sv39 AMO on read-only leaf", request(64'h4020_3abc, ACC_AMO, s),
                 CAUSE_STORE_PAGE);
    mem.write64(56'h8000_2018, pte(44'h12345, FlagR | FlagW | FlagA | FlagD));
    expect_fault("sv39 leaf V = 0", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_PAGE);
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagW | FlagA | FlagD));
    expect_fault("sv39 W without R", request(64'h4020_3abc, ACC_STORE, s), CAUSE_STORE_PAGE);
    mem.write64(56'h8000_2018, pte(44'h12345, Leaf | Rsv54));
    expect_fault("sv39 reserved bit 54", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_PAGE);
    mem.write64(56'h8000_2018, pte(44'h12345, Leaf | PbmtNc));
    expect_fault("sv39 PBMT with PBMTE = 0", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_PAGE);
    s.pbmte = 1'b1;
    expect_pa("sv39 PBMT NC with PBMTE = 1", request(64'h4020_3abc, ACC_LOAD, s), 56'h1234_5abc,
              PBMT_NC);
    mem.write64(56'h8000_2018, pte(44'h12345, Leaf | PbmtRsv));
    expect_fault("sv39 PBMT 3 reserved", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_PAGE);
    s.pbmte = 1'b0;
    mem.write64(56'h8000_2018, pte(44'h12348, Leaf | FlagN));
    expect_pa("sv39 Svnapot 64 KiB", request(64'h4020_3abc, ACC_LOAD, s), 56'h1234_3abc);
    mem.write64(56'h8000_2018, pte(44'h12345, Leaf | FlagN));
    expect_fault("sv39 Svnapot bad PPN[3:0]", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_PAGE);
    mem.write64(56'h8000_2018, pte(44'h80003, FlagV));
    expect_fault("sv39 pointer at level 0", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_PAGE);
    mem.write64(56'h8000_2018, pte(44'h12345, Leaf));
    mem.write64(56'h8000_1008, pte(44'h80002, FlagV | FlagA));
    expect_fault("sv39 non-leaf with A", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_PAGE);
    mem.write64(56'h8000_1008, pte(44'h80002, FlagV | FlagU));
    expect_fault("sv39 non-leaf with U", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_PAGE);
    mem.write64(56'h8000_1008, pte(44'h80002, FlagV | FlagD));
    expect_fault("sv39 non-leaf with D", request(64'h4020_3abc, ACC_FETCH, s), CAUSE_FETCH_PAGE);
    mem.write64(56'h8000_1008, pte(44'h80002, FlagV | FlagN));
    expect_fault("sv39 non-leaf with N", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_PAGE);
    s.pbmte = 1'b1;
    mem.write64(56'h8000_1008, pte(44'h80002, FlagV | PbmtNc));
    expect_fault("sv39 non-leaf with PBMT", request(64'h4020_3abc, ACC_STORE, s), CAUSE_STORE_PAGE);
    s.pbmte = 1'b0;
    mem.write64(56'h8000_1008, pte(44'h80002, FlagV));
    expect_fault("sv39 non-canonical VA", request(64'h0000_0080_0000_0000, ACC_LOAD, s),
                 CAUSE_LOAD_PAGE);
    mem.write64(56'h8000_0800, pte(44'hC0000, Leaf | FlagX));
    expect_pa("sv39 1 GiB at the top half", request(64'hFFFF_FFC0_0000_1234, ACC_FETCH, s),
              56'hC000_1234);
    mem.write64(56'h8000_1010, pte(44'h40200, Leaf));
    expect_pa("sv39 2 MiB", request(64'h4045_6789, ACC_LOAD, s), 56'h4025_6789);
    mem.write64(56'h8000_1010, pte(44'h40201, Leaf));
    expect_fault("sv39 misaligned 2 MiB", request(64'h4045_6789, ACC_LOAD, s), CAUSE_LOAD_PAGE);
    mem.write64(56'h8000_0010, pte(44'h80400, Leaf));
    expect_fault("sv39 misaligned 1 GiB", request(64'h8000_0000, ACC_STORE, s), CAUSE_STORE_PAGE);
  endtask

  // Privilege, SUM and MXR
  task automatic test_sv39_permissions();
    xlate_ctx_t s = sv39(PRIV_S);
    xlate_ctx_t u = sv39(PRIV_U);
    $display("Sv39 permissions");
    build_sv39();
    expect_fault("sv39 U-mode on a supervisor page", request(64'h4020_3abc, ACC_LOAD, u),
                 CAUSE_LOAD_PAGE);
    mem.write64(56'h8000_2018, pte(44'h12345, Leaf | FlagU | FlagX));
    expect_pa("sv39 U-mode load of a user page", request(64'h4020_3abc, ACC_LOAD, u),
              56'h1234_5abc);
    expect_fault("sv39 S-mode load of a user page, SUM = 0", request(64'h4020_3abc, ACC_LOAD, s),
                 CAUSE_LOAD_PAGE);
    s.sum = 1'b1;
    expect_pa("sv39 S-mode store to a user page, SUM = 1", request(64'h4020_3abc, ACC_STORE, s),
              56'h1234_5abc);
    expect_fault("sv39 S-mode fetch of a user page, SUM = 1", request(64'h4020_3abc, ACC_FETCH, s),
                 CAUSE_FETCH_PAGE);
    s.sum = 1'b0;
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagX | FlagA | FlagD));
    expect_fault("sv39 load of execute-only, MXR = 0", request(64'h4020_3abc, ACC_LOAD, s),
                 CAUSE_LOAD_PAGE);
    s.mxr = 1'b1;
    expect_pa("sv39 load of execute-only, MXR = 1", request(64'h4020_3abc, ACC_LOAD, s),
              56'h1234_5abc);
    expect_fault("sv39 store to execute-only, MXR = 1", request(64'h4020_3abc, ACC_STORE, s),
                 CAUSE_STORE_PAGE);
    expect_pa("sv39 fetch of execute-only", request(64'h4020_3abc, ACC_FETCH, s), 56'h1234_5abc);
  endtask

  // Svadu and Svade, access faults
  task automatic test_sv39_ad_and_access();
    xlate_ctx_t s = sv39(PRIV_S);
    xlate_ctx_t svade = sv39(PRIV_S);
    svade.adue = 1'b0;
    $display("Sv39 A/D updates and access faults");
    build_sv39();
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR | FlagW));
    expect_fault("svade load with A = 0", request(64'h4020_3abc, ACC_LOAD, svade), CAUSE_LOAD_PAGE);
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR | FlagW | FlagA));
    expect_pa("svade load with D = 0", request(64'h4020_3abc, ACC_LOAD, svade), 56'h1234_5abc);
    expect_fault("svade store with D = 0", request(64'h4020_3abc, ACC_STORE, svade),
                 CAUSE_STORE_PAGE);
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR | FlagW));
    expect_pa("svadu load with A = 0", request(64'h4020_3abc, ACC_LOAD, s), 56'h1234_5abc);
    expect_true("svadu load sets A only",
                model.updates.size() == 1 && model.updates[0].addr == 56'h8000_2018 &&
                model.updates[0].old_pte == 64'h0000_0000_048D_1407 &&
                model.updates[0].new_pte == 64'h0000_0000_048D_1447);
    expect_pa("svadu store with A = D = 0", request(64'h4020_3abc, ACC_STORE, s), 56'h1234_5abc);
    expect_true("svadu store sets A and D",
                model.updates.size() == 1 && model.updates[0].new_pte == 64'h0000_0000_048D_14C7);
    expect_true("model leaves memory alone", mem.read64(56'h8000_2018) == 64'h0000_0000_048D_1407);
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR));
    expect_fault("svadu store to read-only, A = 0", request(64'h4020_3abc, ACC_STORE, s),
                 CAUSE_STORE_PAGE);
    expect_true("faulting store updates nothing", model.updates.size() == 0);
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR | FlagW));
    model.deny(56'h8000_2018, 56'h8000_201f, 1'b0, 1'b1);
    expect_fault("svadu A update refused", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_ACCESS);
    model.clear_denials();
    model.deny(56'h8000_1000, 56'h8000_1fff, 1'b1, 1'b0);
    expect_fault("PTE read denied, load", request(64'h4020_3abc, ACC_LOAD, s), CAUSE_LOAD_ACCESS);
    expect_fault("PTE read denied, fetch", request(64'h4020_3abc, ACC_FETCH, s),
                 CAUSE_FETCH_ACCESS);
    expect_fault("PTE read denied, AMO", request(64'h4020_3abc, ACC_AMO, s), CAUSE_STORE_ACCESS);
    model.clear_denials();
  endtask

  // Bare and Sv48
  task automatic test_bare_and_sv48();
    xlate_ctx_t m = sv39(PRIV_M);
    xlate_ctx_t bare = sv39(PRIV_S);
    xlate_ctx_t s = sv39(PRIV_S);
    $display("Bare and Sv48");
    bare.satp_mode = AtpBare;
    expect_pa("M-mode is Bare", request(64'h0000_1234_5678_9abc, ACC_STORE, m), 56'h1234_5678_9abc);
    expect_pa("satp Bare in S-mode", request(64'h0000_0000_8765_4321, ACC_FETCH, bare),
              56'h8765_4321);
    expect_fault("Bare beyond 56 bits", request(64'h0100_0000_0000_0000, ACC_LOAD, m),
                 CAUSE_LOAD_ACCESS);
    s.satp_mode = AtpSv48;
    s.satp_ppn  = 44'h80010;
    mem.write64(56'h8001_0008, pte(44'h80011, FlagV));
    mem.write64(56'h8001_1000, pte(44'h80012, FlagV));
    mem.write64(56'h8001_2000, pte(44'h80013, FlagV));
    mem.write64(56'h8001_3008, pte(44'h55555, Leaf | FlagG));
    expect_pa("sv48 4 KiB", request(64'h0000_0080_0000_1fed, ACC_LOAD, s), 56'h5555_5fed);
    expect_fault("sv48 non-canonical VA", request(64'h0000_8000_0000_0000, ACC_LOAD, s),
                 CAUSE_LOAD_PAGE);
    mem.write64(56'h8001_0010, pte(44'h800_0000, Leaf));
    expect_pa("sv48 512 GiB leaf, load", request(64'h0000_0100_1234_5678, ACC_LOAD, s),
              56'h80_1234_5678);
    expect_true("sv48 512 GiB entry holds 1 GiB of a 512 GiB leaf",
                model.last_entry.size == SIZE_1G && model.last_entry.leaf_size == SIZE_512G &&
                model.last_entry.ppn == 44'h801_2345);
    expect_fault("sv48 512 GiB leaf, fetch", request(64'h0000_0100_1234_5678, ACC_FETCH, s),
                 CAUSE_FETCH_PAGE);
    mem.write64(56'h8001_0010, pte(44'h800_0000, Leaf | FlagX));
    expect_pa("sv48 512 GiB leaf, fetch from X", request(64'h0000_017f_ffff_fffc, ACC_FETCH, s),
              56'hff_ffff_fffc);
    mem.write64(56'h8001_0010, pte(44'h804_0000, Leaf));
    expect_fault("sv48 misaligned 512 GiB leaf", request(64'h0000_0100_1234_5678, ACC_LOAD, s),
                 CAUSE_LOAD_PAGE);
    s.adue = 1'b0;
    mem.write64(56'h8001_0010, pte(44'h800_0000, FlagV | FlagR | FlagW | FlagA));
    expect_fault("sv48 512 GiB leaf, Svade store with D = 0",
                 request(64'h0000_0100_1234_5678, ACC_STORE, s), CAUSE_STORE_PAGE);
    s.adue = 1'b1;
    model.apply_updates = 1'b1;
    expect_pa("sv48 512 GiB leaf, Svadu store", request(64'h0000_0100_1234_5678, ACC_STORE, s),
              56'h80_1234_5678);
    model.apply_updates = 1'b0;
    expect_true("sv48 512 GiB leaf D set at level 3", model.updates.size() == 1 &&
                model.updates[0].level == 3 &&
                mem.read64(56'h8001_0010) == pte(44'h800_0000, Leaf));
  endtask

  // Sv48x4 G-stage with a 512 GiB leaf at root index 1 (GPA 0x80_0000_0000 up)
  // G root 0x9100_0000 (16 KiB), level 2 at 0x9100_4000, level 1 at
  // 0x9100_5000; GPA 0x1000_0000 is a 2 MiB page at HPA 0xA000_0000, which
  // holds the VS tables of build_two_stage.
  task automatic test_sv48x4_512g();
    xlate_ctx_t gonly = two_stage(PRIV_S);
    xlate_ctx_t vs = two_stage(PRIV_S);
    alp_walk_result result;
    walk_req_t walk_req = '0;
    lookup_rsp_t rsp;
    bit all_page;
    inv_t op = '0;
    ctrl_t ctrl = '0;
    fill_t joined;
    $display("Sv48 and Sv48x4 512 GiB leaves");
    gonly.vsatp_mode = AtpBare;
    gonly.hgatp_mode = AtpSv48;
    gonly.hgatp_ppn  = 44'h91000;
    vs.hgatp_mode = AtpSv48;
    vs.hgatp_ppn = 44'h91000;
    mem.write64(56'h9100_0000, pte(44'h91004, FlagV));
    mem.write64(56'h9100_4000, pte(44'h91005, FlagV));
    mem.write64(56'h9100_5400, pte(44'hA0000, Leaf | FlagU));
    mem.write64(56'hA000_0008, pte(44'h10001, FlagV));
    mem.write64(56'hA000_1008, pte(44'h10002, FlagV));
    mem.write64(56'hA000_2018, pte(44'h10050, Leaf));
    expect_pa("sv48x4 2 MiB G leaf under Sv39", request(64'h4020_3abc, ACC_LOAD, vs),
              56'hA005_0abc);
    mem.write64(56'h9100_0008, pte(44'h1000_0000, Leaf | FlagU | FlagX));
    expect_pa("sv48x4 512 GiB G leaf, G-stage only load",
              request(64'h80_1234_5678, ACC_LOAD, gonly), 56'h100_1234_5678);
    expect_true("sv48x4 512 GiB G leaf entry", model.last_entry.size == SIZE_1G &&
                model.last_entry.leaf_size == SIZE_512G && model.last_g_size == SIZE_512G);
    expect_pa("sv48x4 512 GiB G leaf, G-stage only fetch",
              request(64'h80_1234_5678, ACC_FETCH, gonly), 56'h100_1234_5678);
    mem.write64(56'h9100_0008, pte(44'h1000_0000, Leaf | FlagX));
    expect_fault("sv48x4 512 GiB G leaf without U",
                 request(64'h80_1234_5678, ACC_LOAD, gonly), CAUSE_LOAD_GUEST, 64'h80_1234_5678);
    mem.write64(56'h9100_0008, pte(44'h1000_1000, Leaf | FlagU | FlagX));
    expect_fault("sv48x4 misaligned 512 GiB G leaf",
                 request(64'h80_1234_5678, ACC_LOAD, gonly), CAUSE_LOAD_GUEST, 64'h80_1234_5678);
    mem.write64(56'h9100_0008, pte(44'h1000_0000, FlagV | FlagR | FlagW | FlagU));
    gonly.adue = 1'b0;
    expect_fault("sv48x4 512 GiB G leaf, Svade with A = 0",
                 request(64'h80_1234_5678, ACC_LOAD, gonly), CAUSE_LOAD_GUEST, 64'h80_1234_5678);
    gonly.adue = 1'b1;
    model.apply_updates = 1'b1;
    expect_pa("sv48x4 512 GiB G leaf, Svadu store",
              request(64'h80_1234_5678, ACC_STORE, gonly), 56'h100_1234_5678);
    model.apply_updates = 1'b0;
    expect_true("sv48x4 512 GiB G leaf A and D set", mem.read64(56'h9100_0008) ==
                pte(44'h1000_0000, Leaf | FlagU));
    mem.write64(56'h9100_0008, pte(44'h1000_0000, Leaf | FlagU | FlagX));
    mem.write64(56'hA000_2018, pte(44'h800_0050, Leaf));
    expect_pa("sv48x4 512 GiB G leaf under the final GPA", request(64'h4020_3abc, ACC_STORE, vs),
              56'h100_0005_0abc);
    expect_true("two-stage entry is the 4 KiB VS page", model.last_entry.size == SIZE_4K &&
                model.last_entry.leaf_size == SIZE_4K);
    mem.write64(56'h9100_0008, pte(44'h1000_0000, Leaf | FlagX));
    expect_fault("sv48x4 512 GiB G leaf without U under the final GPA",
                 request(64'h4020_3abc, ACC_STORE, vs), CAUSE_STORE_GUEST, 64'h80_0005_0abc);
    mem.write64(56'h9100_0008, pte(44'h1000_0000, Leaf | FlagU | FlagX));
    mem.write64(56'h100_0000_0008, pte(44'h10002, FlagV));
    mem.write64(56'hA000_0008, pte(44'h800_0000, FlagV));
    expect_pa("sv48x4 512 GiB G leaf under a VS table", request(64'h4020_3abc, ACC_LOAD, vs),
              56'h100_0005_0abc);
    mem.write64(56'h9100_0008, pte(44'h1000_0000, FlagV | FlagX | FlagU | FlagA | FlagD));
    expect_fault("sv48x4 512 GiB G leaf, VS table read without R",
                 request(64'h4020_3abc, ACC_LOAD, vs), CAUSE_LOAD_GUEST, 64'h80_0000_0008, 1'b1);
    mem.write64(56'h9100_0008, pte(44'h1000_0000, Leaf | FlagU | FlagX));

    // VS-stage 512 GiB leaf over Sv48x4
    vs.vsatp_mode = AtpSv48;
    vs.vsatp_ppn = 44'h10000;
    mem.write64(56'hA000_0010, pte(44'h800_0000, Leaf));
    expect_pa("sv48 VS 512 GiB leaf over a 512 GiB G leaf",
              request(64'h0000_0100_4020_3abc, ACC_LOAD, vs), 56'h100_4020_3abc);
    expect_true("two-stage entry of two 512 GiB leaves", model.last_entry.size == SIZE_1G &&
                model.last_entry.leaf_size == SIZE_512G);
    mem.write64(56'hA000_0010, pte(44'h800_0000, FlagV | FlagR | FlagW));
    vs.vs_adue = 1'b0;
    expect_fault("sv48 VS 512 GiB leaf, Svade with A = 0",
                 request(64'h0000_0100_4020_3abc, ACC_LOAD, vs), CAUSE_LOAD_PAGE);
    vs.vs_adue = 1'b1;

    // Single-stage Sv48 512 GiB leaf at walk level
    walk_req.vpn = 52'h10012345;
    walk_req.access = ACC_FETCH;
    walk_req.ctx = sv39(PRIV_S);
    walk_req.ctx.satp_mode = AtpSv48;
    walk_req.ctx.satp_ppn = 44'h91004;
    mem.write64(56'h9100_4010, pte(44'h800_0000, Leaf | FlagX));
    result = model.walk(walk_req);
    expect_true("sv48 512 GiB walk fills the 1 GiB piece",
                result.fill.fault.kind == FAULT_NONE && result.fill.entry.size == SIZE_1G &&
                result.fill.entry.leaf_size == SIZE_512G &&
                result.fill.entry.ppn == 44'h801_2345);
    all_page = 1'b1;
    for (int access = 0; access < 4; access++) begin
      access_e kind = access_e'(access);
      rsp = model.answer(request(64'h100_1234_5008, kind, walk_req.ctx), result.fill);
      all_page &= !rsp.fault && rsp.paddr == 56'h80_1234_5008;
    end
    expect_true("sv48 512 GiB walk answers every waiter", all_page);
    rsp = model.answer(request(64'h100_3fff_f008, ACC_LOAD, walk_req.ctx), result.fill);
    expect_true("answer stays inside the 1 GiB piece", rsp.paddr == 56'h80_3fff_f008);

    // Fences at 512 GiB leaf size
    op.op = INV_SFENCE_VMA;
    op.addr_valid = 1'b1;
    op.vpn = 52'h17ff_ffff;
    expect_true("address fence elsewhere in the 512 GiB leaf covers the piece",
                model.inv_covers(op, result.fill.entry, 1'b0, '0));
    op.vpn = 52'h1800_0000;
    expect_true("address fence past the 512 GiB leaf misses the piece",
                !model.inv_covers(op, result.fill.entry, 1'b0, '0));

    // Tagging keeps 2 MiB pieces
    ctrl.tag_enable = 1'b1;
    ctrl.tag_regions = '0;
    joined = model.tag_join(result.fill, ctrl);
    expect_true("tagging fills a 2 MiB piece of a 512 GiB leaf",
                joined.entry.size == SIZE_2M && joined.entry.leaf_size == SIZE_512G);
  endtask

  // Faults staged after a leaf, each waiter checked first
  task automatic test_fault_stages();
    xlate_ctx_t s = sv39(PRIV_S);
    xlate_ctx_t vs = two_stage(PRIV_S);
    xlate_ctx_t vu = two_stage(PRIV_U);
    xlate_ctx_t gonly = two_stage(PRIV_S);
    xlate_ctx_t vs_svade = two_stage(PRIV_S);
    ctrl_t ctrl = '0;
    alp_walk_result result;
    walk_req_t walk_req = '0;
    fill_t joined;
    fill_t altered;
    lookup_rsp_t rsp;
    string diff;
    $display("Fault stages");
    gonly.vsatp_mode = AtpBare;
    vs_svade.vs_adue = 1'b0;

    // Refused single-stage A update of a read-only leaf
    build_sv39();
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR));
    model.deny(56'h8000_2018, 56'h8000_201f, 1'b0, 1'b1);
    walk_req.vpn = 52'h40203;
    walk_req.access = ACC_LOAD;
    walk_req.ctx = s;
    result = model.walk(walk_req);
    expect_true("refused A update is staged after the leaf",
                result.fill.fault.kind == FAULT_ACCESS &&
                result.fill.fault.stage == FAULT_AFTER_VS && result.fill.entry.vs_perm == 5'b10000);
    rsp = model.answer(request(64'h4020_3010, ACC_LOAD, s), result.fill);
    expect_true("load waiter takes the access fault", rsp.fault && rsp.cause == CAUSE_LOAD_ACCESS);
    rsp = model.answer(request(64'h4020_3010, ACC_STORE, s), result.fill);
    expect_true("store waiter takes its page fault", rsp.fault && rsp.cause == CAUSE_STORE_PAGE);
    rsp = model.answer(request(64'h4020_3010, ACC_FETCH, s), result.fill);
    expect_true("fetch waiter takes its page fault", rsp.fault && rsp.cause == CAUSE_FETCH_PAGE);
    expect_fault("predicted store on a refused A update", request(64'h4020_3010, ACC_STORE, s),
                 CAUSE_STORE_PAGE);
    altered = result.fill;
    altered.fault.stage = FAULT_AT_WALK;
    expect_true("fill compare refuses the early stage", !model.fill_match(result.fill, altered, diff
                ));
    model.clear_denials();

    // Misaligned 2 MiB leaf may be reported at either stage
    mem.write64(56'h8000_1010, pte(44'h40201, Leaf));
    walk_req.vpn = 52'h40456;
    result = model.walk(walk_req);
    altered = result.fill;
    altered.fault.stage = FAULT_AFTER_VS;
    altered.entry.vs_perm = 5'b11001;
    expect_true("misaligned leaf faults every access at either stage",
                result.fill.fault.kind == FAULT_PAGE && model.fill_match(result.fill, altered, diff
                ));

    // Tag-table fault after a read-only leaf
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR | FlagA | FlagD));
    ctrl.tag_enable = 1'b1;
    ctrl.tag_base = 56'h7000_0000;
    ctrl.tag_regions = 200;
    mem.write64(56'h7000_0488, 64'h19);
    walk_req.vpn = 52'h40203;
    result = model.walk(walk_req);
    joined = model.tag_join(result.fill, ctrl);
    expect_true("tag fault is staged after both leaves",
                joined.fault.kind == FAULT_ACCESS && joined.fault.stage == FAULT_AFTER_LEAF);
    rsp = model.answer(request(64'h4020_3010, ACC_STORE, s), joined);
    expect_true("store waiter of a tag fault takes its page fault",
                rsp.fault && rsp.cause == CAUSE_STORE_PAGE);
    rsp = model.answer(request(64'h4020_3010, ACC_LOAD, s), joined);
    expect_true("load waiter takes the tag fault", rsp.fault && rsp.cause == CAUSE_LOAD_ACCESS);
    mem.write64(56'h7000_0488, 64'h0);

    // Final GPA not mapped in the G stage, VS leaf supervisor read-write
    mem = new();
    model = new(mem);
    build_two_stage();
    mem.write64(56'hA000_2038, pte(44'h30001, Leaf));
    walk_req.vpn = 52'h40207;
    walk_req.ctx = vs;
    result = model.walk(walk_req);
    expect_true("G fault on the final GPA is staged after the VS leaf",
                result.fill.fault.kind == FAULT_GUEST &&
                result.fill.fault.stage == FAULT_AFTER_VS && result.fill.entry.vs_perm == 5'b11001);
    rsp = model.answer(request(64'h4020_7abc, ACC_LOAD, vu), result.fill);
    expect_true("VU waiter takes its page fault", rsp.fault && rsp.cause == CAUSE_LOAD_PAGE);
    rsp = model.answer(request(64'h4020_7abc, ACC_LOAD, vs), result.fill);
    expect_true("VS waiter takes the guest-page fault",
                rsp.fault && rsp.cause == CAUSE_LOAD_GUEST && rsp.gpa == 64'h3000_1abc &&
                !rsp.implicit);
    rsp = model.answer(request(64'h4020_7abc, ACC_FETCH, vs), result.fill);
    expect_true("fetch waiter takes its page fault", rsp.fault && rsp.cause == CAUSE_FETCH_PAGE);
    expect_fault("predicted VU load of an unmapped final GPA", request(64'h4020_7abc, ACC_LOAD, vu),
                 CAUSE_LOAD_PAGE);

    // Svade VS D = 0 ahead of the same G fault
    mem.write64(56'hA000_2038, pte(44'h30001, FlagV | FlagR | FlagW | FlagA));
    walk_req.access = ACC_STORE;
    walk_req.ctx = vs_svade;
    result = model.walk(walk_req);
    expect_true("Svade store fault rides on the staged G fault",
                result.fill.fault.kind == FAULT_GUEST &&
                result.fill.fault.stage == FAULT_AFTER_VS &&
                result.fill.store_fault.kind == FAULT_PAGE);
    rsp = model.answer(request(64'h4020_7abc, ACC_STORE, vs_svade), result.fill);
    expect_true("store waiter takes the Svade page fault",
                rsp.fault && rsp.cause == CAUSE_STORE_PAGE);
    rsp = model.answer(request(64'h4020_7abc, ACC_LOAD, vs_svade), result.fill);
    expect_true("load waiter takes the guest-page fault",
                rsp.fault && rsp.cause == CAUSE_LOAD_GUEST && rsp.gpa == 64'h3000_1abc);
    expect_fault("predicted Svade store ahead of the G fault", request(64'h4020_7abc, ACC_STORE,
                 vs_svade), CAUSE_STORE_PAGE);

    // Refused A update of a G 1 GiB leaf, read-only and not executable
    mem.write64(56'hA000_2040, pte(44'h40000, Leaf));
    mem.write64(56'h9000_0008, pte(44'hC0000, FlagV | FlagR | FlagU | FlagD));
    model.deny(56'h9000_0008, 56'h9000_000f, 1'b0, 1'b1);
    walk_req.vpn = 52'h40208;
    walk_req.access = ACC_LOAD;
    walk_req.ctx = vs;
    result = model.walk(walk_req);
    expect_true("refused G A update is staged after both leaves",
                result.fill.fault.kind == FAULT_ACCESS &&
                result.fill.fault.stage == FAULT_AFTER_LEAF &&
                result.fill.entry.vs_perm == 5'b11001 && result.fill.entry.g_perm == 4'b1001 &&
                result.fill.gpa_vpn == 52'h40000);
    rsp = model.answer(request(64'h4020_8abc, ACC_LOAD, vs), result.fill);
    expect_true("load waiter takes the access fault", rsp.fault && rsp.cause == CAUSE_LOAD_ACCESS);
    rsp = model.answer(request(64'h4020_8abc, ACC_STORE, vs), result.fill);
    expect_true("store waiter takes the guest-page fault",
                rsp.fault && rsp.cause == CAUSE_STORE_GUEST && rsp.gpa == 64'h4000_0abc);
    rsp = model.answer(request(64'h4020_8abc, ACC_FETCH, vs), result.fill);
    expect_true("fetch waiter takes the VS page fault", rsp.fault && rsp.cause == CAUSE_FETCH_PAGE);
    expect_fault("predicted store under a refused G A update", request(64'h4020_8abc, ACC_STORE, vs),
                 CAUSE_STORE_GUEST, 64'h4000_0abc);

    // The same G leaf seen from G-stage only
    walk_req.vpn = 52'h40000;
    walk_req.ctx = gonly;
    result = model.walk(walk_req);
    rsp = model.answer(request(64'h4000_0abc, ACC_FETCH, gonly), result.fill);
    expect_true("G-only fetch waiter takes the guest-page fault",
                result.fill.fault.stage == FAULT_AFTER_LEAF && rsp.fault &&
                rsp.cause == CAUSE_FETCH_GUEST && rsp.gpa == 64'h4000_0abc);
    rsp = model.answer(request(64'h4000_0abc, ACC_LOAD, gonly), result.fill);
    expect_true("G-only load waiter takes the access fault",
                rsp.fault && rsp.cause == CAUSE_LOAD_ACCESS);
    model.clear_denials();
  endtask

  // Two-stage translation
  task automatic test_two_stage();
    xlate_ctx_t vs = two_stage(PRIV_S);
    xlate_ctx_t vu = two_stage(PRIV_U);
    xlate_ctx_t gonly = two_stage(PRIV_S);
    $display("Two-stage translation");
    build_two_stage();
    expect_pa("vs load", request(64'h4020_3abc, ACC_LOAD, vs), 56'hA005_0abc);
    expect_fault("vs fetch without VS X", request(64'h4020_3abc, ACC_FETCH, vs), CAUSE_FETCH_PAGE);
    expect_fault("vu on a VS supervisor page", request(64'h4020_3abc, ACC_LOAD, vu),
                 CAUSE_LOAD_PAGE);

    // Final GPA faults
    mem.write64(56'hA000_2020, pte(44'h20000, Leaf));
    mem.write64(56'h9000_4800, pte(44'hB0000, Leaf));
    expect_fault("G-stage leaf without U", request(64'h4020_4123, ACC_LOAD, vs), CAUSE_LOAD_GUEST,
                 64'h2000_0123);
    mem.write64(56'hA000_2028, pte(44'h30000, Leaf));
    expect_fault("G-stage final GPA unmapped", request(64'h4020_5ff8, ACC_STORE, vs),
                 CAUSE_STORE_GUEST, 64'h3000_0ff8);
    mem.write64(56'hA000_2030, pte(44'h2000_0000, Leaf));
    expect_fault("GPA beyond Sv39x4", request(64'h4020_6010, ACC_LOAD, vs), CAUSE_LOAD_GUEST,
                 64'h200_0000_0010);

    // Implicit faults
    mem.write64(56'hA000_1010, pte(44'h40000, FlagV));
    expect_fault("VS table not mapped in G-stage", request(64'h4040_1000, ACC_LOAD, vs),
                 CAUSE_LOAD_GUEST, 64'h4000_0008, 1'b1);
    expect_fault("VS table not mapped, store", request(64'h4040_1000, ACC_STORE, vs),
                 CAUSE_STORE_GUEST, 64'h4000_0008, 1'b1);
    mem.write64(56'hA000_2018, pte(44'h10050, FlagV | FlagR | FlagW));
    mem.write64(56'h9000_4400, pte(44'hA0000, FlagV | FlagR | FlagU | FlagA | FlagD));
    expect_fault("VS A update to a write-protected table", request(64'h4020_3abc, ACC_LOAD, vs),
                 CAUSE_LOAD_GUEST, 64'h1000_2018, 1'b1, 1'b1);
    mem.write64(56'h9000_4400, pte(44'hA0000, Leaf | FlagU));
    expect_pa("VS A update through the G-stage", request(64'h4020_3abc, ACC_LOAD, vs),
              56'hA005_0abc);
    expect_true("VS A update address", one_update(
                56'hA000_2018, pte(44'h10050, FlagV | FlagR | FlagW | FlagA)));
    vs.vs_adue = 1'b0;
    expect_fault("VS Svade with henvcfg.ADUE = 0", request(64'h4020_3abc, ACC_LOAD, vs),
                 CAUSE_LOAD_PAGE);
    vs.vs_adue = 1'b1;
    mem.write64(56'hA000_2018, pte(44'h10050, Leaf));
    mem.write64(56'h9000_4400, pte(44'hA0000, FlagV | FlagR | FlagW | FlagU | FlagD));
    vs.adue = 1'b0;
    expect_fault("G Svade on the table page", request(64'h4020_3abc, ACC_LOAD, vs),
                 CAUSE_LOAD_GUEST, 64'h1000_0008, 1'b1);
    vs.adue = 1'b1;
    mem.write64(56'h9000_4400, pte(44'hA0000, Leaf | FlagU));

    // HLVX and MXR
    expect_fault("HLVX of a non-executable VS page", request(64'h4020_3abc, ACC_LOAD, vs, 1'b1),
                 CAUSE_LOAD_PAGE);
    mem.write64(56'hA000_2018, pte(44'h10050, FlagV | FlagX | FlagA | FlagD));
    expect_fault("HLVX, G-stage not executable", request(64'h4020_3abc, ACC_LOAD, vs, 1'b1),
                 CAUSE_LOAD_GUEST, 64'h1005_0abc);
    expect_fault("vs load of VS execute-only", request(64'h4020_3abc, ACC_LOAD, vs),
                 CAUSE_LOAD_PAGE);
    vs.vs_mxr = 1'b1;
    expect_pa("vsstatus.MXR reads VS execute-only", request(64'h4020_3abc, ACC_LOAD, vs),
              56'hA005_0abc);
    vs.vs_mxr = 1'b0;
    mem.write64(56'hA000_2018, pte(44'h10050, Leaf));
    mem.write64(56'h9000_4400, pte(44'hA0000, FlagV | FlagX | FlagU | FlagA | FlagD));
    vs.vs_mxr = 1'b1;
    expect_fault("vsstatus.MXR leaves G execute-only", request(64'h4020_3abc, ACC_LOAD, vs),
                 CAUSE_LOAD_GUEST, 64'h1000_0008, 1'b1);
    vs.vs_mxr = 1'b0;
    vs.mxr = 1'b1;
    expect_fault("mstatus.MXR leaves VS table reads execute-only",
                 request(64'h4020_3abc, ACC_LOAD, vs), CAUSE_LOAD_GUEST, 64'h1000_0008, 1'b1);
    vs.mxr = 1'b0;
    mem.write64(56'h9000_4400, pte(44'hA0000, Leaf | FlagU | FlagX));
    mem.write64(56'hA000_2018, pte(44'h10050, Leaf | FlagX));
    expect_pa("HLVX of an executable page", request(64'h4020_3abc, ACC_LOAD, two_stage(PRIV_S), 1'b1
              ), 56'hA005_0abc);

    // Memory types
    vs.pbmte = 1'b1;
    vs.vs_pbmte = 1'b1;
    mem.write64(56'h9000_4400, pte(44'hA0000, Leaf | FlagU | PbmtIo));
    expect_pa("G-stage PBMT IO", request(64'h4020_3abc, ACC_LOAD, vs), 56'hA005_0abc, PBMT_IO);
    mem.write64(56'hA000_2018, pte(44'h10050, Leaf | PbmtNc));
    vs.vs_pbmte = 1'b1;
    expect_pa("VS PBMT NC overrides", request(64'h4020_3abc, ACC_LOAD, vs), 56'hA005_0abc, PBMT_NC);
    vs.vs_pbmte = 1'b0;
    expect_fault("VS PBMT with henvcfg.PBMTE = 0", request(64'h4020_3abc, ACC_LOAD, vs),
                 CAUSE_LOAD_PAGE);
    mem.write64(56'hA000_2018, pte(44'h10050, Leaf));
    mem.write64(56'h9000_4400, pte(44'hA0000, Leaf | FlagU));

    // Store through both stages sets VS D before the final G-stage check
    mem.write64(56'hA000_2018, pte(44'h10050, FlagV | FlagR | FlagW | FlagA));
    expect_pa("two-stage store sets VS D", request(64'h4020_3abc, ACC_STORE, vs), 56'hA005_0abc);
    expect_true("VS D update only", one_update(56'hA000_2018, pte(44'h10050, Leaf)));
    mem.write64(56'h9000_4400, pte(44'hA0000, FlagV | FlagR | FlagU | FlagA | FlagD));
    expect_fault("VS D update into a G read-only table page", request(64'h4020_3abc, ACC_STORE, vs),
                 CAUSE_STORE_GUEST, 64'h1000_2018, 1'b1, 1'b1);
    expect_true("no update when the VS D update faults", model.updates.size() == 0);
    mem.write64(56'h9000_4400, pte(44'hA0000, Leaf | FlagU));

    // Data page 0x1020_0000 in a G-stage 2 MiB page of its own
    mem.write64(56'hA000_2020, pte(44'h10200, FlagV | FlagR | FlagW | FlagA));
    mem.write64(56'h9000_4408, pte(44'hA0200, FlagV | FlagR | FlagU | FlagA | FlagD));
    expect_fault("store to a G read-only page", request(64'h4020_4abc, ACC_STORE, vs),
                 CAUSE_STORE_GUEST, 64'h1020_0abc);
    expect_true("VS D set before the G-stage refuses", one_update(
                56'hA000_2020, pte(44'h10200, Leaf)));
    mem.write64(56'h9000_4408, pte(44'hA0200, FlagV | FlagR | FlagW | FlagU | FlagA));
    expect_pa("store sets VS D, then G D", request(64'h4020_4abc, ACC_STORE, vs), 56'hA020_0abc);
    expect_true("VS D update, then G D update",
                model.updates.size() == 2 &&
                model.updates[0].addr == 56'hA000_2020 && !model.updates[0].g_stage &&
                model.updates[1].addr == 56'h9000_4408 && model.updates[1].g_stage &&
                model.updates[1].new_pte == pte(
                44'hA0200, Leaf | FlagU));
    model.deny(56'hA000_2020, 56'hA000_2027, 1'b0, 1'b1);
    expect_fault("refused VS D update", request(64'h4020_4abc, ACC_STORE, vs), CAUSE_STORE_ACCESS);
    expect_true("no G D after a refused VS D update", model.updates.size() == 0);
    model.clear_denials();
    mem.write64(56'hA000_2020, pte(44'h10200, Leaf));
    expect_pa("store with VS D set", request(64'h4020_4abc, ACC_STORE, vs), 56'hA020_0abc);
    expect_true("G D update alone",
                model.updates.size() == 1 && model.updates[0].addr == 56'h9000_4408);
    mem.write64(56'hA000_2020, 64'h0);
    mem.write64(56'h9000_4408, 64'h0);
    mem.write64(56'hA000_2018, pte(44'h10050, Leaf));

    // G-stage only
    gonly.vsatp_mode = AtpBare;
    expect_pa("G-stage only", request(64'h1005_0abc, ACC_STORE, gonly), 56'hA005_0abc);
    mem.write64(56'h9000_0008, pte(44'h90005, FlagV));
    mem.write64(56'h9000_5400, pte(44'h90006, FlagV));
    mem.write64(56'h9000_61B8, pte(44'hC0008, Leaf | FlagU | FlagN));
    expect_pa("G-stage Svnapot 64 KiB", request(64'h5003_7abc, ACC_LOAD, gonly), 56'hC000_7abc);
    mem.write64(56'h9000_61B8, pte(44'hC0008, FlagV | FlagR | FlagW | FlagU | FlagA | FlagN));
    gonly.adue = 1'b0;
    expect_pa("G-stage Svade load with D = 0", request(64'h5003_7abc, ACC_LOAD, gonly),
              56'hC000_7abc);
    expect_fault("G-stage Svade store with D = 0", request(64'h5003_7abc, ACC_STORE, gonly),
                 CAUSE_STORE_GUEST, 64'h5003_7abc);
    gonly.adue = 1'b1;
    expect_fault("G-stage only beyond 41 bits", request(64'h0000_0200_0000_0004, ACC_FETCH, gonly),
                 CAUSE_FETCH_GUEST, 64'h0000_0200_0000_0004);
  endtask

  // Tag attributes and the entry size rule
  task automatic test_tags();
    xlate_ctx_t s = sv39(PRIV_S);
    ctrl_t ctrl = '0;
    alp_walk_result result;
    walk_req_t walk_req = '0;
    fill_t joined;
    $display("Tag attributes");
    build_sv39();
    ctrl.tag_enable = 1'b1;
    ctrl.tag_base = 56'h7000_0000;
    ctrl.tag_regions = 200;

    // Region 0x91 holds HPA 0x1234_5abc, summary at 0x7000_0488
    mem.write64(56'h7000_0488, 64'h2B);
    expect_pa("uniform region", request(64'h4020_3abc, ACC_LOAD, s), 56'h1234_5abc, PBMT_PMA, ctrl,
              alp_tag_attr(TAG_SYNC, GRANULE_32, 1'b1));
    mem.write64(56'h7000_0488, 64'h7100_0000);
    mem.write64(56'h7100_0288, 64'h001A_0000);
    expect_pa("non-uniform region", request(64'h4020_3abc, ACC_LOAD, s), 56'h1234_5abc, PBMT_PMA,
              ctrl, alp_tag_attr(TAG_ASYNC, GRANULE_64, 1'b1));
    mem.write64(56'h7100_0288, 64'h001E_0000);
    expect_fault("reserved granule in a descriptor", request(64'h4020_3abc, ACC_STORE, s),
                 CAUSE_STORE_ACCESS, '0, 1'b0, 1'b0, ctrl);
    ctrl.tag_regions = 100;
    expect_pa("page outside the table", request(64'h4020_3abc, ACC_LOAD, s), 56'h1234_5abc,
              PBMT_PMA, ctrl, alp_tag_attr(TAG_OFF, GRANULE_16, 1'b0));
    ctrl.tag_regions = 200;
    mem.write64(56'h7000_0488, 64'h19);
    expect_fault("fetch page fault ahead of the tag lookup", request(64'h4020_3abc, ACC_FETCH, s),
                 CAUSE_FETCH_PAGE, '0, 1'b0, 1'b0, ctrl);
    expect_fault("reserved granule in a summary", request(64'h4020_3abc, ACC_LOAD, s),
                 CAUSE_LOAD_ACCESS, '0, 1'b0, 1'b0, ctrl);

    // 1 GiB leaf at VA 0xC000_0000 (root index 3) to HPA 0x4000_0000, region 0x200
    ctrl.tag_regions = 1024;
    mem.write64(56'h8000_0018, pte(44'h40000, Leaf));
    mem.write64(56'h7000_0000 + 8 * (56'h4012_3000 >> 21), 64'h3);
    walk_req.vpn = 52'hC0123;
    walk_req.access = ACC_LOAD;
    walk_req.ctx = s;
    result = model.walk(walk_req);
    expect_true("walk 1 GiB leaf untagged",
                result.fill.fault.kind == FAULT_NONE && result.fill.entry.size == SIZE_1G &&
                result.fill.entry.leaf_size == SIZE_1G && result.fill.entry.ppn == 44'h40123 &&
                result.fill.entry.tag_attr == '0);
    joined = model.tag_join(result.fill, ctrl);
    expect_true("tagged 1 GiB fills as 2 MiB",
                joined.entry.size == SIZE_2M &&
                joined.entry.leaf_size == SIZE_1G &&
                joined.entry.tag_attr == alp_tag_attr(
                TAG_SYNC, GRANULE_16, 1'b0));
    mem.write64(56'h7000_0000 + 8 * (56'h4012_3000 >> 21), 64'h7200_0000);
    joined = model.tag_join(result.fill, ctrl);
    expect_true("non-uniform region fills 4 KiB",
                joined.entry.size == SIZE_4K && joined.fault.kind == FAULT_NONE);
    ctrl.tag_enable = 1'b0;
    joined = model.tag_join(result.fill, ctrl);
    expect_true("tagging off fills whole", joined.entry.size == SIZE_1G);
  endtask

  // Walk-level results and per-waiter answers
  task automatic test_walks();
    xlate_ctx_t svade = sv39(PRIV_S);
    alp_walk_result result;
    walk_req_t walk_req = '0;
    lookup_rsp_t rsp;
    $display("Walk-level results");
    build_sv39();
    svade.adue = 1'b0;
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR | FlagW | FlagA | FlagG));
    walk_req.vpn = 52'h40203;
    walk_req.access = ACC_STORE;
    walk_req.ctx = svade;
    walk_req.core = 3'd2;
    result = model.walk(walk_req);
    expect_true("svade store walk returns the leaf with a store fault",
                result.fill.fault.kind == FAULT_NONE &&
                result.fill.store_fault.kind == FAULT_PAGE &&
                result.fill.entry.global_page && result.fill.entry.core == 3'd2 &&
                result.fill.entry.vs_perm == 5'b11000 && result.fill.entry.regime == REGIME_SINGLE);
    rsp = model.answer(request(64'h4020_3010, ACC_LOAD, svade), result.fill);
    expect_true("merged load answered", !rsp.fault && rsp.paddr == 56'h1234_5010);
    rsp = model.answer(request(64'h4020_3010, ACC_STORE, svade), result.fill);
    expect_true("store answered with its page fault",
                rsp.fault && rsp.cause == CAUSE_STORE_PAGE && rsp.tval == 64'h4020_3010);
    rsp = model.answer(request(64'h4020_3010, ACC_FETCH, svade), result.fill);
    expect_true("fetch answered with a page fault", rsp.fault && rsp.cause == CAUSE_FETCH_PAGE);

    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR | FlagW | FlagA));
    model.deny(56'h8000_2018, 56'h8000_201f, 1'b0, 1'b1);
    walk_req.ctx = sv39(PRIV_S);
    result = model.walk(walk_req);
    expect_true("refused D update is a store fault",
                result.fill.fault.kind == FAULT_NONE &&
                result.fill.store_fault.kind == FAULT_ACCESS && !result.fill.entry.vs_perm.d);
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR | FlagW));
    result = model.walk(walk_req);
    expect_true("refused A update faults every access", result.fill.fault.kind == FAULT_ACCESS);
    model.clear_denials();
    walk_req.access = ACC_LOAD;
    result = model.walk(walk_req);
    rsp = model.answer(request(64'h4020_3010, ACC_STORE, sv39(PRIV_S)), result.fill);
    expect_true("load walk sets A only and a store misses again",
                result.fill.entry.vs_perm == 5'b11000 && model.last_replay && !rsp.fault);
  endtask

  // Two-stage walk with a G-stage read-only page
  // The data page 0x1020_0000 sits in a G-stage 2 MiB page of its own, apart from the VS tables.
  task automatic test_two_stage_walk();
    xlate_ctx_t vs = two_stage(PRIV_S);
    xlate_ctx_t vs_sum = two_stage(PRIV_S);
    alp_walk_result result;
    walk_req_t walk_req = '0;
    lookup_rsp_t rsp;
    $display("Two-stage walk-level results");
    build_two_stage();
    mem.write64(56'hA000_2018, pte(44'h10200, FlagV | FlagR | FlagW | FlagA));
    mem.write64(56'h9000_4408, pte(44'hA0200, FlagV | FlagR | FlagU | FlagA | FlagD));
    walk_req.vpn = 52'h40203;
    walk_req.access = ACC_STORE;
    walk_req.ctx = vs;
    result = model.walk(walk_req);
    expect_true("store walk under a G read-only page sets VS D and returns the leaf",
                result.fill.fault.kind == FAULT_NONE && result.fill.store_fault.kind == FAULT_NONE &&
                result.fill.entry.regime == REGIME_TWO && result.fill.entry.vmid == 14'h0005 &&
                result.fill.entry.asid == 16'h0002 && result.fill.entry.size == SIZE_4K &&
                result.fill.entry.vs_perm == 5'b11001 && result.fill.entry.g_perm == 4'b1001 &&
                result.fill.gpa_vpn == 52'h10200 && result.fill.entry.ppn == 44'hA0200 &&
                result.updates.size() == 1 && result.updates[0].addr == 56'hA000_2018);
    rsp = model.answer(request(64'h4020_3008, ACC_STORE, vs), result.fill);
    expect_true(
        "merged store gets a guest-page fault",
        rsp.fault && rsp.cause == CAUSE_STORE_GUEST && rsp.gpa == 64'h1020_0008 && !rsp.implicit);
    rsp = model.answer(request(64'h4020_3008, ACC_LOAD, vs), result.fill);
    expect_true("merged load is answered", !rsp.fault && rsp.paddr == 56'hA020_0008);

    // Refused VS D update: the store faults ahead of the G-stage check
    model.deny(56'hA000_2018, 56'hA000_201f, 1'b0, 1'b1);
    result = model.walk(walk_req);
    expect_true("refused VS D update is the store fault, no G-stage update",
                result.fill.fault.kind == FAULT_NONE &&
                result.fill.store_fault.kind == FAULT_ACCESS && !result.fill.entry.vs_perm.d &&
                result.updates.size() == 0);
    rsp = model.answer(request(64'h4020_3008, ACC_STORE, vs), result.fill);
    expect_true("merged store gets the access fault before the G-stage check",
                rsp.fault && rsp.cause == CAUSE_STORE_ACCESS);
    rsp = model.answer(request(64'h4020_3008, ACC_LOAD, vs), result.fill);
    expect_true("merged load is still answered", !rsp.fault && rsp.paddr == 56'hA020_0008);
    model.clear_denials();

    // Store walk the VS leaf refuses, merged store that it allows
    mem.write64(56'hA000_2018, pte(44'h10200, FlagV | FlagR | FlagW | FlagU | FlagA));
    vs_sum.vs_sum = 1'b1;
    result = model.walk(walk_req);
    expect_true("store walk refused by VS U makes no D update",
                result.fill.fault.kind == FAULT_NONE && !result.fill.entry.vs_perm.d &&
                result.updates.size() == 0);
    rsp = model.answer(request(64'h4020_3008, ACC_STORE, vs), result.fill);
    expect_true("starting store takes its page fault", rsp.fault && rsp.cause == CAUSE_STORE_PAGE);
    rsp = model.answer(request(64'h4020_3008, ACC_STORE, vs_sum), result.fill);
    expect_true("merged store with SUM misses again ahead of the G-stage check",
                model.last_replay && !rsp.fault);

    // VS table page read-only in the G stage: the D update faults as an implicit write
    mem.write64(56'h9000_4400, pte(44'hA0000, FlagV | FlagR | FlagU | FlagA | FlagD));
    mem.write64(56'hA000_2020, pte(44'h10201, FlagV | FlagR | FlagW | FlagA));
    walk_req.vpn = 52'h40204;
    result = model.walk(walk_req);
    expect_true("G fault of the VS D update is the store fault",
                result.fill.fault.kind == FAULT_NONE &&
                result.fill.store_fault.kind == FAULT_GUEST &&
                result.fill.store_fault.implicit && result.fill.store_fault.implicit_write &&
                result.fill.store_fault.gpa == 64'h1000_2020 && result.updates.size() == 0);
    rsp = model.answer(request(64'h4020_4008, ACC_STORE, vs), result.fill);
    expect_true("merged store gets the implicit guest-page fault",
                rsp.fault && rsp.cause == CAUSE_STORE_GUEST && rsp.gpa == 64'h1000_2020 &&
                rsp.implicit && rsp.implicit_write);
    rsp = model.answer(request(64'h4020_4008, ACC_LOAD, vs), result.fill);
    expect_true("merged load of the page is answered", !rsp.fault && rsp.paddr == 56'hA020_1008);
    mem.write64(56'hA000_2020, 64'h0);
    mem.write64(56'h9000_4408, 64'h0);
    mem.write64(56'hA000_2018, pte(44'h10050, Leaf));
    mem.write64(56'h9000_4400, pte(44'hA0000, Leaf | FlagU));
  endtask

  // HFENCE.GVMA settles a G-stage change only where it names the page
  task automatic test_tracker_gvma();
    xlate_ctx_t gonly = two_stage(PRIV_S);
    alp_inv_tracker tracker = new(model);
    lookup_req_t req;
    lookup_rsp_t old_rsp = '0;
    inv_t op = '0;
    string why;
    $display("In-flight HFENCE.GVMA");
    gonly.vsatp_mode = AtpBare;
    build_two_stage();
    req = request(64'h1005_0abc, ACC_LOAD, gonly);
    tracker.attach(mem);
    old_rsp.tag   = req.tag;
    old_rsp.paddr = 56'hA005_0abc;
    tracker.now   = 100;
    mem.write64(56'h9000_4400, pte(44'hA0200, Leaf | FlagU));
    void'(mem.atomic_compare64(
        56'h9000_4400, pte(44'hA0200, Leaf | FlagU), pte(44'hA0200, Leaf | FlagU)
    ));
    expect_true("hardware updates are not changes", tracker.changes.size() == 1);
    op.op = INV_HFENCE_GVMA;
    op.global_op = 1'b1;
    op.addr_valid = 1'b1;
    op.vpn = 52'h30000;
    op.vmid_valid = 1'b1;
    op.vmid = 14'h0005;
    tracker.now = 110;
    tracker.op_start(op);
    tracker.now = 120;
    tracker.op_done();
    expect_true("GVMA of another guest page keeps the old translation", tracker.check(
                3'd0, req, '0, 130, old_rsp, why));
    op.vpn = 52'h10123;
    op.vmid = 14'h0006;
    tracker.now = 140;
    tracker.op_start(op);
    tracker.now = 150;
    tracker.op_done();
    expect_true("GVMA of another VMID keeps the old translation", tracker.check(
                3'd0, req, '0, 160, old_rsp, why));
    op.vmid = 14'h0005;
    tracker.now = 170;
    tracker.op_start(op);
    tracker.now = 180;
    tracker.op_done();
    expect_true("GVMA inside the 2 MiB G leaf retires the old translation", !tracker.check(
                3'd0, req, '0, 190, old_rsp, why));
    old_rsp.paddr = 56'hA025_0abc;
    expect_true("new translation after the GVMA", tracker.check(3'd0, req, '0, 190, old_rsp, why));
    mem.write64(56'h9000_4400, pte(44'hA0000, Leaf | FlagU));
  endtask

  // Old and new translations around an invalidation
  task automatic test_tracker();
    xlate_ctx_t s = sv39(PRIV_S);
    alp_inv_tracker tracker = new(model);
    lookup_req_t req = request(64'h4020_3abc, ACC_LOAD, s);
    lookup_rsp_t old_rsp = '0;
    inv_t op = '0;
    string why;
    $display("In-flight invalidations");
    build_sv39();
    tracker.attach(mem);
    old_rsp.tag   = req.tag;
    old_rsp.paddr = 56'h1234_5abc;
    tracker.now   = 10;
    mem.write64(56'h8000_2018, pte(44'h6789A, Leaf));
    expect_true("old translation before any fence", tracker.check(3'd0, req, '0, 12, old_rsp, why));
    tracker.now = 20;
    op.op = INV_SFENCE_VMA;
    op.global_op = 1'b0;
    op.core = 3'd1;
    op.addr_valid = 1'b1;
    op.vpn = 52'h40203;
    tracker.op_start(op);
    tracker.now = 30;
    tracker.op_done();
    expect_true("old translation after another core's local fence", tracker.check(
                3'd0, req, '0, 40, old_rsp, why));
    tracker.now  = 50;
    op.global_op = 1'b1;
    tracker.op_start(op);
    expect_true("old translation while the fence runs", tracker.check(
                3'd0, req, '0, 55, old_rsp, why));
    tracker.now = 60;
    tracker.op_done();
    expect_true("old translation for a lookup accepted before completion", tracker.check(
                3'd0, req, '0, 58, old_rsp, why));
    expect_true("old translation refused after completion", !tracker.check(
                3'd0, req, '0, 61, old_rsp, why));
    old_rsp.paddr = 56'h6789_Aabc;
    expect_true("new translation accepted after completion", tracker.check(
                3'd0, req, '0, 61, old_rsp, why));
    if (why != "") $display("        %s", why);
  endtask

  // A global page whose old state faults is settled only by a fence without an ASID
  task automatic test_tracker_global();
    xlate_ctx_t s = sv39(PRIV_S);
    alp_inv_tracker tracker = new(model);
    lookup_req_t req = request(64'h4020_3abc, ACC_STORE, s);
    lookup_rsp_t old_rsp = '0;
    lookup_rsp_t new_rsp = '0;
    inv_t op = '0;
    string why;
    $display("In-flight invalidations of a global page");
    build_sv39();
    mem.write64(56'h8000_2018, pte(44'h12345, FlagV | FlagR | FlagG | FlagA | FlagD));
    tracker.attach(mem);
    old_rsp.tag = req.tag;
    old_rsp.fault = 1'b1;
    old_rsp.cause = CAUSE_STORE_PAGE;
    old_rsp.tval = req.vaddr;
    new_rsp.tag = req.tag;
    new_rsp.paddr = 56'h1234_5abc;
    tracker.now = 10;
    mem.write64(56'h8000_2018, pte(44'h12345, Leaf | FlagG));
    tracker.now = 20;
    op.op = INV_SFENCE_VMA;
    op.global_op = 1'b1;
    op.addr_valid = 1'b1;
    op.vpn = 52'h40203;
    op.asid_valid = 1'b1;
    op.asid = s.satp_asid;
    tracker.op_start(op);
    tracker.now = 30;
    tracker.op_done();
    expect_true("ASID fence leaves the old fault of a global page", tracker.check(
                3'd0, req, '0, 40, old_rsp, why));
    tracker.now = 50;
    op.asid_valid = 1'b0;
    tracker.op_start(op);
    tracker.now = 60;
    tracker.op_done();
    expect_true("fence without an ASID settles the global page", !tracker.check(
                3'd0, req, '0, 70, old_rsp, why));
    expect_true("new translation after the fence without an ASID", tracker.check(
                3'd0, req, '0, 70, new_rsp, why));
    mem.write64(56'h8000_2018, pte(44'h12345, Leaf));
  endtask

  // Builders against hand-written tables
  task automatic test_builders();
    alp_mem_image image = new();
    alp_page_pool pool = new(44'h200, 64);
    alp_page_pool guest_pool = new(44'h20000, 64);
    alp_pt_builder g = new(image, pool, AtpSv39, 1'b1);
    alp_pt_builder vs;
    alp_pt_builder big;
    alp_ref_model check_model = new(image);
    xlate_ctx_t ctx = two_stage(PRIV_S);
    lookup_rsp_t expected = '0;
    lookup_rsp_t seen;
    string diff;
    $display("Page-table builders");
    expect_true("G-stage root is 16 KiB aligned", g.root() == 44'h200);
    g.map(64'h1000_0000, 44'hA0000, SIZE_2M, alp_pte_flags("VRWUAD"));
    expect_true("G-stage 2 MiB PTE", image.read64(56'h20_4400) == pte(44'hA0000, Leaf | FlagU
                ) && image.read64(56'h20_0000) == pte(44'h204, FlagV));
    vs = new(image, guest_pool, AtpSv39, 1'b0);
    vs.attach_gstage(g, alp_pte_flags("VRWUAD"));
    vs.map(64'h4020_3000, 44'h10050, SIZE_4K, alp_pte_flags("VRWAD"));
    vs.map(64'h4030_0000, 44'h10060, SIZE_64K, alp_pte_flags("VRWAD"));
    // Pages 0x200-0x203 G root, 0x204 G L1, 0x205 VS root, 0x206 G L0
    expect_true("VS root in guest memory", vs.root() == 44'h20000 && vs.host_addr(56'h2000_0008
                ) == 56'h20_5008);
    expect_true("Svnapot writes 16 PTEs", vs.read_raw(64'h4030_f000, 0) == (FlagN | pte(
                44'h10068, Leaf)));
    ctx.hgatp_ppn = g.root();
    ctx.vsatp_ppn = vs.root();
    expected.paddr = 56'hA005_0abc;
    seen = check_model.predict(request(64'h4020_3abc, ACC_LOAD, ctx), '0);
    expected.tag = seen.tag;
    expect_true("builder tables translate", check_model.rsp_match(expected, seen, diff));
    if (diff != "") $display("        %s", diff);
    expected.paddr = 56'hA006_7abc;
    seen = check_model.predict(request(64'h4030_7abc, ACC_LOAD, ctx), '0);
    expected.tag = seen.tag;
    expect_true("builder 64 KiB page translates", check_model.rsp_match(expected, seen, diff));
    if (diff != "") $display("        %s", diff);

    // Sv48 512 GiB leaf through the builder
    big = new(image, pool, AtpSv48, 1'b0);
    big.map(64'h0000_0100_0000_0000, 44'h800_0000, SIZE_512G, alp_pte_flags("VRWAD"));
    expect_true("builder writes a 512 GiB leaf at level 3",
                image.read64(paddr_t'(big.root()) * 4096 + 16) == pte(44'h800_0000, Leaf));
    ctx = sv39(PRIV_S);
    ctx.satp_mode = AtpSv48;
    ctx.satp_ppn = big.root();
    expected.paddr = 56'h80_7654_3210;
    seen = check_model.predict(request(64'h0000_0100_7654_3210, ACC_LOAD, ctx), '0);
    expected.tag = seen.tag;
    expect_true("builder 512 GiB page translates", check_model.rsp_match(expected, seen, diff));
    if (diff != "") $display("        %s", diff);
  endtask

  // Run every group
  initial begin
    mem = new();
    model = new(mem);
    passed = 0;
    failed = 0;
    step = 0;
    $display("alp_ref_selftest: reference model against hand-computed cases");
    test_sv39_pte_rules();
    test_sv39_permissions();
    test_sv39_ad_and_access();
    test_bare_and_sv48();
    mem   = new();
    model = new(mem);
    test_two_stage();
    mem   = new();
    model = new(mem);
    test_tags();
    test_walks();
    test_tracker();
    mem   = new();
    model = new(mem);
    test_tracker_global();
    mem   = new();
    model = new(mem);
    test_two_stage_walk();
    test_tracker_gvma();
    test_builders();
    mem   = new();
    model = new(mem);
    test_sv48x4_512g();
    mem   = new();
    model = new(mem);
    test_fault_stages();
    $display("alp_ref_selftest: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "FAIL alp_ref_selftest");
    $display("PASS alp_ref_selftest");
    $finish;
  end
endmodule
/* verilator lint_on UNUSEDSIGNAL */
