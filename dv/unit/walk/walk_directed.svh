// Directed walk scheduler and walk cache cases

// Wait until the walker has sent the given number of memory requests
task automatic wait_requests(string phase, int unsigned count);
  int unsigned waited = 0;
  while (mem_requests < count) begin
    @(negedge clk);
    waited++;
    if (waited > WalkBound) begin
      fail($sformatf("%s: no memory request after %0d cycles", phase, WalkBound));
      return;
    end
  end
endtask

// A walk that overlapping fences restart four times raises walk_starving until it completes
task automatic starving_cases();
  alp_pt_builder space;
  asid_t asid;
  xlate_ctx_t ctx;
  vaddr_t va = 64'h0000_0000_3456_7000;
  inv_t op;
  int unsigned first;
  int unsigned done_before;
  int unsigned waited;

  space = new_space(AtpSv39, asid);
  ctx   = ctx_single(AtpSv39, space.root(), asid);
  space.map(va, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  op = '0;
  op.op = INV_SFENCE_VMA;
  op.global_op = 1'b1;
  op.addr_valid = 1'b1;
  op.vpn = va[XlenWidth-1:PageOffsetWidth];
  op.asid_valid = 1'b1;
  op.asid = asid;

  // Slow the memory down until every fence completes while a read is outstanding
  axi_knobs.latency_min = 60;
  axi_knobs.latency_max = 60;
  @(negedge clk);
  if (walk_starving) fail("walk_starving high with no walk in flight");

  // Restart the walk four times
  $display("  walk restarted by four overlapping fences");
  done_before = walks_done;
  first = mem_requests;
  send_walk("starving", ctx, va, ACC_LOAD);
  wait_requests("first read", first + 1);
  for (int unsigned restart = 1; restart <= 4; restart++) begin
    if (walk_starving) fail($sformatf("walk_starving high after %0d restarts", restart - 1));
    board.mark_restart(asid);
    run_op(op);
    wait_requests($sformatf("read after restart %0d", restart), first + restart + 1);
    $display("    restart %0d, walk_starving %0b", restart, walk_starving);
  end

  // Require it high while the walk is busy
  repeat (2) @(negedge clk);
  waited = 0;
  while (!result_valid && walks_done == done_before && waited < WalkBound) begin
    if (!walk_starving) begin
      fail($sformatf(
           "walk_starving low %0d cycles after the fourth restart, walk still busy", waited + 2));
      break;
    end
    @(negedge clk);
    waited++;
  end
  $display("    walk_starving held %0d cycles until the result", waited + 2);

  // Require it low once the context is free
  waited = 0;
  while (!result_valid && walks_done == done_before && waited < WalkBound) begin
    @(negedge clk);
    waited++;
  end
  repeat (2) @(negedge clk);
  for (int unsigned cycles = 0; cycles < 64; cycles++) begin
    if (walk_starving) begin
      fail($sformatf("walk_starving still high %0d cycles after the walk completed", cycles + 2));
      break;
    end
    @(negedge clk);
  end
  wait_idle("starving");
  if (walk_starving) fail("walk_starving high after the walks drained");
  default_knobs();
endtask

// Operation stream state
localparam int unsigned StreamOps = 100;
bit stream_stop;
int unsigned stream_ops;
int unsigned stream_starving;

// Run operations back to back, each one cycle after the last acknowledgment, until told to stop.
// Marking restarts the walks of one ASID with each one. The count is capped because the epoch
// checks of the testbench compare within half the 8-bit epoch range.
task automatic op_stream(inv_t op, bit mark, asid_t asid, bit hold_on_starving);
  int unsigned held;
  stream_ops = 0;
  stream_starving = 0;
  while (!stream_stop && stream_ops < StreamOps) begin
    // Hold the next operation while the flag is up, as the shootdown controller does
    held = 0;
    while (hold_on_starving && walk_starving && held < 4096) begin
      @(negedge clk);
      held++;
      stream_starving++;
    end

    @(negedge clk);
    if (mark) board.mark_restart(asid);
    op_next = op;
    op_next.epoch = epoch_t'((inv_valid ? inv.epoch : epoch) + 1);
    op_request = 1'b1;
    while (op_request) begin
      @(negedge clk);
      if (walk_starving) stream_starving++;
    end
    stream_ops++;
  end
  while (inv_valid) begin
    @(negedge clk);
    if (walk_starving) stream_starving++;
  end
endtask

// Wait until at most the given number of walks are open or the stream ends, then stop it
task automatic stream_until(string phase, int unsigned leave_open, bit required);
  while (open_walks() > leave_open && stream_ops < StreamOps) @(negedge clk);
  if (required && open_walks() > leave_open)
    fail($sformatf("%s: %0d walks still open after %0d operations", phase, open_walks(),
                   stream_ops));
  stream_stop = 1'b1;
  while (inv_valid || op_request) @(negedge clk);
  $display("    %0d operations, starving flag high %0d cycles", stream_ops, stream_starving);
  $display("    longest step grant wait %0d cycles, most grants lost in one wait %0d",
           max_grant_wait, max_grant_lost);
endtask

// Step grants under operations at the highest rate, with and without restarts of the oldest walk
task automatic grant_ops_cases();
  alp_pt_builder space;
  alp_pt_builder victim_space;
  asid_t asid;
  asid_t victim_asid;
  asid_t unused_asid;
  xlate_ctx_t ctx;
  xlate_ctx_t victim_ctx;
  vaddr_t base = 64'h0000_0040_0000_0000;
  vaddr_t victim_va = 64'h0000_0000_7654_3000;
  vaddr_t pages[$];
  inv_t op;
  int unsigned waited;
  localparam int unsigned Walks = 48;
  localparam int unsigned Younger = 6;

  space = new_space(AtpSv48, asid);
  victim_space = new_space(AtpSv48, victim_asid);
  void'(new_space(AtpSv48, unused_asid));
  ctx = ctx_single(AtpSv48, space.root(), asid);
  victim_ctx = ctx_single(AtpSv48, victim_space.root(), victim_asid);
  for (int unsigned index = 0; index < Walks; index++) begin
    pages.push_back(base + vaddr_t'(index) * 64'h4000_0000 + vaddr_t'(index) * 64'h20_1000);
    space.map(pages[index], data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  end
  victim_space.map(victim_va, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));

  // Fast memory and ready ports keep the older walks ready in every free cycle
  axi_knobs.latency_min = 2;
  axi_knobs.latency_max = 6;
  axi_knobs.ar_ready_percent = 100;
  axi_knobs.aw_ready_percent = 100;
  axi_knobs.w_ready_percent = 100;
  axi_knobs.rsp_percent = 100;
  chk_knobs.latency_min = 1;
  chk_knobs.latency_max = 1;
  chk_knobs.ready_percent = 100;
  walk_valid_percent = 100;
  result_ready_percent = 100;

  // Operations that mark no walk, so no walk restarts and the starving flag stays low
  $display("  %0d walks under back-to-back fences of an unused ASID", Walks);
  max_grant_wait = 0;
  max_grant_lost = 0;
  op = '0;
  op.op = INV_SFENCE_VMA;
  op.global_op = 1'b1;
  op.asid_valid = 1'b1;
  op.asid = unused_asid;
  stream_stop = 1'b0;
  fork
    op_stream(op, 1'b0, asid, 1'b1);
  join_none
  foreach (pages[index]) send_walk($sformatf("walk %0d", index), ctx, pages[index], ACC_LOAD);
  stream_until("unmarked", 0, 1'b0);
  wait fork;
  if (stream_ops < StreamOps) fail($sformatf("only %0d operations ran beside the walks", stream_ops));
  if (stream_starving != 0) fail("starving flag raised with no walk marked");
  wait_idle("unmarked");

  // Operations that restart the oldest walk every time, with no hold for its starving flag
  $display("  %0d walks behind a walk that every fence restarts", Younger);
  max_grant_wait = 0;
  max_grant_lost = 0;
  op.asid = victim_asid;
  stream_stop = 1'b0;
  fork
    op_stream(op, 1'b1, victim_asid, 1'b0);
  join_none
  send_walk("victim", victim_ctx, victim_va, ACC_LOAD);
  waited = 0;
  while (busy == '0 && waited < 100) begin
    @(negedge clk);
    waited++;
  end
  for (int unsigned index = 0; index < Younger; index++) begin
    send_walk($sformatf("younger %0d", index), ctx, pages[index], ACC_LOAD);
  end
  stream_until("marked", 1, 1'b1);
  wait fork;
  if (stream_starving == 0) fail("starving flag never raised for the restarted walk");
  wait_idle("marked");
  default_knobs();
endtask

// Walks under fences that restart every one of them, with the next fence held while the
// starving flag is up, as the shootdown controller does
task automatic held_ops_cases();
  alp_pt_builder space;
  asid_t asid;
  xlate_ctx_t ctx;
  vaddr_t base = 64'h0000_0052_0000_0000;
  vaddr_t pages[$];
  inv_t op;
  localparam int unsigned Walks = 12;

  space = new_space(AtpSv48, asid);
  ctx = ctx_single(AtpSv48, space.root(), asid);
  for (int unsigned index = 0; index < Walks; index++) begin
    pages.push_back(base + vaddr_t'(index) * 64'h4000_0000 + vaddr_t'(index) * 64'h20_1000);
    space.map(pages[index], data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  end

  // Ready ports and memory within the proof's latency
  axi_knobs.latency_min = 2;
  axi_knobs.latency_max = 12;
  axi_knobs.ar_ready_percent = 100;
  axi_knobs.aw_ready_percent = 100;
  axi_knobs.w_ready_percent = 100;
  axi_knobs.rsp_percent = 100;
  chk_knobs.latency_min = 1;
  chk_knobs.latency_max = 1;
  chk_knobs.ready_percent = 100;
  walk_valid_percent = 100;
  result_ready_percent = 100;

  // Start the fences with the walks, so every walk is restarted until it starves
  $display("  %0d walks under back-to-back fences of their own ASID, held while starving", Walks);
  max_grant_wait = 0;
  max_grant_lost = 0;
  op = '0;
  op.op = INV_SFENCE_VMA;
  op.global_op = 1'b1;
  op.asid_valid = 1'b1;
  op.asid = asid;
  stream_stop = 1'b0;
  fork
    op_stream(op, 1'b1, asid, 1'b1);
  join_none
  foreach (pages[index]) send_walk($sformatf("walk %0d", index), ctx, pages[index], ACC_LOAD);
  stream_until("held", 0, 1'b1);
  wait fork;
  if (stream_starving == 0) fail("starving flag never raised under the fences");
  wait_idle("held");
  default_knobs();
endtask

// An HFENCE.GVMA drops the cached G-stage leaves of guest page-table pages
task automatic gvma_leaf_cases();
  for (int variant = 0; variant < 2; variant++) begin
    alp_page_pool guest_pool = new(44'h40000, 64'h1000);
    alp_pt_builder gstage = new(mem, table_pool, AtpSv39, 1'b1);
    alp_pt_builder vs = new(mem, guest_pool, AtpSv39, 1'b0);
    vmid_t vmid = next_vmid;
    asid_t asid = next_asid;
    xlate_ctx_t ctx;
    vaddr_t va = 64'h0000_0000_1357_9000;
    ppn_t guest_page = 44'h0_1000_0;
    paddr_t table_gpa;
    paddr_t old_table;
    paddr_t new_table;
    ppn_t new_data;
    pte_t pte;
    inv_t op;
    string tag = (variant == 0) ? "GVMA by address" : "GVMA by VMID";
    next_vmid++;
    next_asid++;
    vs.attach_gstage(gstage, flags("VRWUAD"));
    ctx = ctx_two(AtpSv39, vs.root(), asid, AtpSv39, gstage.root(), vmid);
    vs.map(va, guest_page, SIZE_4K, flags("VRWAD"));
    gstage.map(vaddr_t'(guest_page) << PageOffsetWidth, data_page(SIZE_4K), SIZE_4K, flags("VRWUAD"
               ));

    // Cache the G-stage leaves of the three table pages
    $display("  %s after a G-stage change of a table page", tag);
    expect_walk({tag, ", table leaves cached"}, ctx, va, ACC_LOAD, FAULT_NONE);
    table_gpa = vs.pte_addr(va, 0);
    if (variant == 0) begin
      // Unmap the guest page that holds the leaf table
      gstage.write_raw(vaddr_t'(table_gpa) & ~64'hfff, 0, '0);
    end else begin
      // Move the leaf table to a copy whose leaf names another guest page
      old_table = vs.host_addr(table_gpa) & ~paddr_t'(12'hfff);
      new_table = paddr_t'(table_pool.alloc(1, 1)) << PageOffsetWidth;
      for (int unsigned index = 0; index < 512; index++) begin
        mem.write64(new_table + paddr_t'(index * PteBytes), mem.read64(
                    old_table + paddr_t'(index * PteBytes)));
      end
      new_data = data_page(SIZE_4K);
      gstage.map(vaddr_t'(guest_page + 1) << PageOffsetWidth, new_data, SIZE_4K, flags("VRWUAD"));
      pte = mem.read64(new_table + paddr_t'(table_gpa[PageOffsetWidth-1:0]));
      pte.ppn = guest_page + 1;
      mem.write64(new_table + paddr_t'(table_gpa[PageOffsetWidth-1:0]), pte);
      gstage.map(vaddr_t'(table_gpa) & ~64'hfff, new_table[PaWidth-1:PageOffsetWidth], SIZE_4K,
                 flags("VRWUAD"));
    end

    // Fence the VMID, then walk again
    op = '0;
    op.op = INV_HFENCE_GVMA;
    op.global_op = 1'b1;
    op.vmid_valid = 1'b1;
    op.vmid = vmid;
    op.addr_valid = variant == 0;
    op.vpn = vpn_t'(table_gpa >> PageOffsetWidth);
    run_op(op);
    expect_walk({tag, ", after the fence"}, ctx, va, ACC_LOAD,
                (variant == 0) ? FAULT_GUEST : FAULT_NONE);
    if (variant == 1 && board.last_queued.expected.fill.entry.ppn != new_data)
      fail($sformatf(
           "%s: the reference model gives PPN %h, the moved leaf names %h",
           tag,
           board.last_queued.expected.fill.entry.ppn,
           new_data
           ));
  end
endtask

// Thirty pointers, each installed by several walks a cycle or two apart, fit the
// VS non-leaf cache together. Two entries stay free, because with one free entry
// left the victim chosen a cycle ahead alternates between it and a valid entry.
task automatic cache_fill_cases();
  localparam int unsigned Regions = 29;
  localparam int unsigned Burst = 4;
  alp_pt_builder space;
  asid_t asid;
  xlate_ctx_t ctx;
  vaddr_t base = 64'h0000_0000_4000_0000;
  int unsigned reads;
  int unsigned misses = 0;

  space = new_space(AtpSv39, asid);
  ctx   = ctx_single(AtpSv39, space.root(), asid);
  for (int unsigned region = 0; region < Regions; region++) begin
    for (int unsigned page = 0; page <= Burst; page++) begin
      space.map(base + vaddr_t'(region) * 64'h20_0000 + vaddr_t'(page) * 64'h1000, data_page(SIZE_4K
                ), SIZE_4K, flags("VRWAD"));
    end
  end

  // Fix the latency and remove back-pressure to keep the decodes of a burst adjacent
  axi_knobs.latency_min = 16;
  axi_knobs.latency_max = 16;
  axi_knobs.ar_ready_percent = 100;
  axi_knobs.rsp_percent = 100;
  chk_knobs.latency_min = 1;
  chk_knobs.latency_max = 1;
  chk_knobs.ready_percent = 100;
  walk_valid_percent = 100;
  result_ready_percent = 100;
  $display("  %0d bursts of %0d walks, each burst in one 2 MiB region", Regions, Burst);
  for (int unsigned region = 0; region < Regions; region++) begin
    @(negedge clk);
    for (int unsigned page = 0; page < Burst; page++) begin
      if (!queue_walk(
              $sformatf(
                  "burst %0d walk %0d", region, page
              ),
              ctx,
              base + vaddr_t'(region) * 64'h20_0000 + vaddr_t'(page) * 64'h1000,
              ACC_LOAD
          ))
        fail($sformatf("burst %0d walk %0d not queued", region, page));
    end
    wait_idle("burst");
  end
  default_knobs();

  // Walk once more in each region, expecting the leaf read alone
  $display("  one more walk in each region, expecting one read each");
  for (int unsigned region = 0; region < Regions; region++) begin
    reads = memory.u_axi.reads;
    solo_walk($sformatf("region %0d after the bursts", region), ctx,
              base + vaddr_t'(region) * 64'h20_0000 + vaddr_t'(Burst) * 64'h1000, ACC_LOAD);
    if (memory.u_axi.reads - reads != 1) begin
      misses++;
      fail($sformatf(
           "region %0d: %0d PTE reads, expected the leaf alone", region, memory.u_axi.reads - reads));
    end
  end
  $display("    %0d of %0d regions walked from a cached pointer", Regions - misses, Regions);
endtask

// Walk whose fault (or store-only fault) must carry exactly the given guest-physical address
task automatic expect_gpa(string name, xlate_ctx_t ctx, vaddr_t va, access_e access, fault_e kind,
                          bit store_only, vaddr_t gpa);
  alp_walk_item item;
  fault_t expected;
  fault_t seen;
  expect_walk(name, ctx, va, access, kind);
  item = board.last_queued;
  expected = store_only ? item.expected.fill.store_fault : item.expected.fill.fault;
  seen = store_only ? last_result.fill.store_fault : last_result.fill.fault;

  // Cross-check the reference model against the address worked out by hand
  if (expected.kind != FAULT_GUEST || expected.gpa != gpa) begin
    $error("%0t: case %s: reference model gives fault %0d gpa %h, the specification gpa %h", $time,
           name, expected.kind, expected.gpa, gpa);
    board.model_errors++;
  end
  if (last_result.vpn != item.req.vpn) fail($sformatf("%s: no result seen", name));
  else if (seen.kind != FAULT_GUEST || seen.gpa != expected.gpa)
    fail($sformatf(
         "%s: fault %0d gpa %h (htval %h), expected gpa %h (htval %h)",
         name,
         seen.kind,
         seen.gpa,
         seen.gpa >> 2,
         expected.gpa,
         expected.gpa >> 2
         ));
endtask

// Exact guest-physical address of G-stage faults on the final address
task automatic gpa_cases(atp_mode_t vs_mode, atp_mode_t g_mode);
  alp_page_pool guest_pool = new(44'h40000, 64'h1000);
  alp_pt_builder gstage = new(mem, table_pool, g_mode, 1'b1);
  alp_pt_builder vs = new(mem, guest_pool, vs_mode, 1'b0);
  vmid_t vmid = next_vmid;
  asid_t asid = next_asid;
  xlate_ctx_t ctx;
  xlate_ctx_t svade;
  vaddr_t va = 64'h0000_0000_2468_a000;
  vaddr_t big = 64'h0000_0000_7fe0_0000;
  string tag = $sformatf(
      "%s/%s", vs_mode == AtpSv48 ? "sv48" : "sv39", g_mode == AtpSv48 ? "sv48x4" : "sv39x4"
  );
  next_vmid++;
  next_asid++;
  vs.attach_gstage(gstage, flags("VRWUAD"));
  ctx   = ctx_two(vs_mode, vs.root(), asid, g_mode, gstage.root(), vmid);
  svade = ctx_two(vs_mode, vs.root(), asid, g_mode, gstage.root(), vmid, PRIV_S, 1'b0);
  $display("  %s guest-physical address of final-address faults", tag);

  // Final guest page not mapped, VS leaf with A set
  vs.map(va, 44'h0_8000_3, SIZE_4K, flags("VRWAD"));
  expect_gpa({tag, " final page unmapped"}, ctx, va, ACC_LOAD, FAULT_GUEST, 1'b0,
             64'h0000_0000_8000_3000);

  // Final G leaf without U
  vs.map(va + 64'h1000, 44'h0_9000_5, SIZE_4K, flags("VRWAD"));
  gstage.map(64'h0000_0000_9000_5000, data_page(SIZE_4K), SIZE_4K, flags("VRWAD"));
  expect_gpa({tag, " final G leaf without U"}, ctx, va + 64'h1000, ACC_STORE, FAULT_GUEST, 1'b0,
             64'h0000_0000_9000_5000);

  // Page inside a 2 MiB VS leaf
  vs.map(big, 44'h0_a020_0, SIZE_2M, flags("VRXAD"));
  expect_gpa({tag, " inside a 2 MiB leaf"}, ctx, big + 64'h7_5000, ACC_FETCH, FAULT_GUEST, 1'b0,
             64'h0000_0000_a027_5000);

  // VS leaf with A clear, set before the final translation
  vs.map(va + 64'h2000, 44'h0_b000_7, SIZE_4K, flags("VRW"));
  expect_gpa({tag, " after the VS A update"}, ctx, va + 64'h2000, ACC_LOAD, FAULT_GUEST, 1'b0,
             64'h0000_0000_b000_7000);

  // Store to a G leaf with D clear under Svade: a store-only fault
  vs.map(va + 64'h3000, 44'h0_c000_9, SIZE_4K, flags("VRWAD"));
  gstage.map(64'h0000_0000_c000_9000, data_page(SIZE_4K), SIZE_4K, flags("VRWUA"));
  expect_gpa({tag, " store, G leaf D clear under Svade"}, svade, va + 64'h3000, ACC_STORE,
             FAULT_NONE, 1'b1, 64'h0000_0000_c000_9000);
endtask

// Answer of one waiter from the last result, against the cause and gpa worked out by hand
task automatic expect_answer(string name, xlate_ctx_t ctx, vaddr_t va, access_e access, int cause,
                             vaddr_t gpa = '0);
  alp_walk_item item = board.last_queued;
  lookup_req_t req = '0;
  lookup_rsp_t want;
  lookup_rsp_t seen;
  bit guest = cause inside {20, 21, 23};
  string what = $sformatf("%s, %s waiter mxr %0b", name, access.name(), ctx.mxr);
  req.vaddr = va;
  req.access = access;
  req.ctx = ctx;

  // Cross-check the reference model, then answer from the walk's own result
  want = model.answer(req, item.expected.fill);
  if (!want.fault || int'(want.cause) != cause ||
      (guest && (want.gpa != gpa || want.implicit))) begin
    $error("%0t: case %s: reference model gives cause %0d gpa %h, the specification %0d gpa %h",
           $time, what, want.cause, want.gpa, cause, gpa);
    board.model_errors++;
  end
  seen = model.answer(req, last_result.fill);
  if (last_result.vpn != item.req.vpn) fail($sformatf("%s: no result seen", what));
  else if (!seen.fault || int'(seen.cause) != cause ||
           (guest && (seen.gpa != gpa || seen.implicit)))
    fail($sformatf(
         "%s: fault %0b cause %0d gpa %h implicit %0b, expected cause %0d gpa %h implicit 0",
         what,
         seen.fault,
         seen.cause,
         seen.gpa,
         seen.implicit,
         cause,
         gpa
         ));
endtask

// Refused A update of the final G-stage leaf: every access meets its own check of the leaf first
task automatic gstage_a_refused_cases(atp_mode_t vs_mode, atp_mode_t g_mode);
  alp_page_pool guest_pool = new(44'h40000, 64'h1000);
  alp_pt_builder gstage = new(mem, table_pool, g_mode, 1'b1);
  alp_pt_builder vs = new(mem, guest_pool, vs_mode, 1'b0);
  vmid_t vmid = next_vmid;
  asid_t asid = next_asid;
  xlate_ctx_t two;
  xlate_ctx_t gonly;
  xlate_ctx_t ctx;
  xlate_ctx_t mxr;
  ppn_t guest_page = 44'h0_4964_e1f;
  vaddr_t va_page = 64'h0000_0000_3579_0000;
  vaddr_t va;
  vaddr_t gpa;
  paddr_t addr;
  pte_t after;
  int unsigned atomics;
  string tag = $sformatf(
      "%s/%s", vs_mode == AtpSv48 ? "sv48" : "sv39", g_mode == AtpSv48 ? "sv48x4" : "sv39x4"
  );
  string name;
  refuse_e refusal;
  next_vmid++;
  next_asid++;
  vs.attach_gstage(gstage, flags("VRWUAD"));
  two   = ctx_two(vs_mode, vs.root(), asid, g_mode, gstage.root(), vmid);
  gonly = ctx_two(AtpBare, '0, asid, g_mode, gstage.root(), vmid);

  // Map a fresh guest page with the given final G leaf, refuse the leaf's update
  `define A_FRESH(STAGES, LEAF, HOW) \
      guest_page++; \
      va_page += 64'h1000; \
      gpa = {guest_page, 12'h548}; \
      gstage.map(vaddr_t'(guest_page) << 12, data_page(SIZE_4K), SIZE_4K, flags(LEAF)); \
      addr = gstage.pte_addr(vaddr_t'(guest_page) << 12, 0); \
      if (STAGES == 2) begin \
        vs.map(va_page, guest_page, SIZE_4K, flags("VRWXAD")); \
        ctx = two; \
        va = va_page | 64'h548; \
      end else begin \
        ctx = gonly; \
        va = gpa; \
      end \
      mxr = ctx; \
      mxr.mxr = 1'b1; \
      refusal = refuse_e'(HOW); \
      refuse(addr, addr + 7, 1'b0, 1'b1, refusal); \
      atomics = memory.u_axi.atomics; \
      name = $sformatf("%s %0d-stage %s leaf, refusal %s", tag, STAGES, LEAF, refusal.name());

  // Check that the leaf keeps A clear, counting only updates that reached AXI
  `define A_KEPT \
      after = mem.read64(addr); \
      if (after.a || after.d) fail($sformatf("%s: G leaf %h after the walk", name, after)); \
      if (memory.u_axi.atomics - atomics != ((how inside {REFUSE_CHECK, REFUSE_DENY}) ? 0 : 1)) \
        fail($sformatf("%s: %0d AtomicCompares", name, memory.u_axi.atomics - atomics)); \
      clear_refusals();

  $display("  %s refused A update of the final G leaf", tag);
  for (int how = REFUSE_CHECK; how <= REFUSE_DECERR_R; how++) begin
    for (int stages = 1; stages <= 2; stages++) begin
      // Store to a leaf without W
      `A_FRESH(stages, "VRXU", how)
      expect_walk({name, " store"}, ctx, va, ACC_STORE, FAULT_ACCESS);
      `A_KEPT
      expect_answer(name, ctx, va, ACC_STORE, 23, gpa);
      expect_answer(name, ctx, va, ACC_AMO, 23, gpa);
      expect_answer(name, ctx, va, ACC_LOAD, 5);
      expect_answer(name, ctx, va, ACC_FETCH, 1);

      // Fetch from a leaf without X
      `A_FRESH(stages, "VRWU", how)
      expect_walk({name, " fetch"}, ctx, va, ACC_FETCH, FAULT_ACCESS);
      `A_KEPT
      expect_answer(name, ctx, va, ACC_FETCH, 20, gpa);
      expect_answer(name, ctx, va, ACC_LOAD, 5);

      // Load from an execute-only leaf, MXR clear and set
      `A_FRESH(stages, "VXU", how)
      expect_walk({name, " load"}, ctx, va, ACC_LOAD, FAULT_ACCESS);
      `A_KEPT
      expect_answer(name, ctx, va, ACC_LOAD, 21, gpa);
      expect_answer(name, mxr, va, ACC_LOAD, 5);
      expect_answer(name, ctx, va, ACC_FETCH, 1);
      expect_answer(name, ctx, va, ACC_STORE, 23, gpa);

      // Store that the leaf allows, A and D in one update
      `A_FRESH(stages, "VRWXU", how)
      expect_walk({name, " store"}, ctx, va, ACC_STORE, FAULT_ACCESS);
      `A_KEPT
      expect_answer(name, ctx, va, ACC_STORE, 7);
      expect_answer(name, ctx, va, ACC_LOAD, 5);
      expect_answer(name, ctx, va, ACC_FETCH, 1);
    end
  end
  `undef A_FRESH
  `undef A_KEPT
endtask

// VS-stage D update in the step that resolves the final address at once: a Bare G stage, or a
// G leaf cache hit on a leaf that also maps the guest's tables
task automatic vs_dirty_chain_cases(atp_mode_t vs_mode);
  localparam ppn_t FlatBase = 44'h1c0000;
  alp_page_pool flat_pool = new(FlatBase + ((vs_mode == AtpSv48) ? 44'h100 : 44'h0), 64'h100);
  alp_pt_builder space;
  alp_pt_builder identity_g;
  asid_t asid;
  vmid_t vmid;
  xlate_ctx_t ctx;
  vaddr_t va;
  paddr_t addr;
  pte_t after;
  int unsigned atomics;
  int unsigned reads;
  string tag = (vs_mode == AtpSv48) ? "sv48" : "sv39";
  string name;

  // Check D set in memory by one AtomicCompare
  `define D_SET \
      after = mem.read64(addr); \
      if (!after.a || !after.d || memory.u_axi.atomics - atomics != 1) \
        fail($sformatf("%s: VS PTE %h after %0d AtomicCompares, expected A and D by one", name, \
                       after, memory.u_axi.atomics - atomics));

  // Bare G stage: a 2 MiB and a 4 KiB leaf, S-mode and U-mode stores
  space = new_space(vs_mode, asid);
  vmid  = next_vmid;
  next_vmid++;
  ctx = ctx_two(vs_mode, space.root(), asid, AtpBare, '0, vmid);
  va  = 64'h0000_0000_3520_0000;
  space.map(va, data_page(SIZE_2M), SIZE_2M, flags("VRWXA"));
  addr = space.pte_addr(va, 1);
  atomics = memory.u_axi.atomics;
  name = {tag, " Bare G stage, 2 MiB VS leaf D=0 store"};
  expect_walk(name, ctx, va + 64'h1_2548, ACC_STORE, FAULT_NONE);
  `D_SET
  va = 64'h0000_0000_3540_0000;
  space.map(va, data_page(SIZE_4K), SIZE_4K, flags("VRWUA"));
  addr = space.pte_addr(va, 0);
  atomics = memory.u_axi.atomics;
  name = {tag, " Bare G stage, 4 KiB user VS leaf D=0 user store"};
  expect_walk(name, ctx_two(vs_mode, space.root(), asid, AtpBare, '0, vmid, PRIV_U), va, ACC_STORE,
              FAULT_NONE);
  `D_SET

  // G leaf cache: a 1 GiB identity G leaf over the guest's tables and its data page
  identity_g = new(mem, table_pool, AtpSv39, 1'b1);
  space = new(mem, flat_pool, vs_mode, 1'b0);
  asid = next_asid;
  vmid = next_vmid;
  next_asid++;
  next_vmid++;
  identity_g.map_level(vaddr_t'(FlatBase) << 12, FlatBase, 2, flags("VRWXUAD"));
  ctx = ctx_two(vs_mode, space.root(), asid, AtpSv39, identity_g.root(), vmid);
  va  = 64'h0000_0000_6100_0000;
  space.map(va, flat_pool.alloc(), SIZE_4K, flags("VRWAD"));
  space.map(va + 64'h1000, flat_pool.alloc(), SIZE_4K, flags("VRWA"));
  expect_walk({tag, " G leaf cache, load to fill it"}, ctx, va, ACC_LOAD, FAULT_NONE);
  addr = space.pte_addr(va + 64'h1000, 0);
  atomics = memory.u_axi.atomics;
  reads = memory.u_axi.reads;
  name = {tag, " G leaf cache hit, VS leaf D=0 store"};
  expect_walk(name, ctx, va + 64'h1000, ACC_STORE, FAULT_NONE);
  `D_SET
  if (memory.u_axi.reads - reads != 1)
    fail($sformatf("%s: %0d PTE reads, expected the VS leaf alone", name,
                   memory.u_axi.reads - reads));
  `undef D_SET
endtask

// First-stage A and D of a two-stage store, set before the final G-stage translation. Each walk
// is compared with the reference model, and checked as well against values worked out by hand
// from the privileged architecture's translation process and against the order of its memory
// and check-port traffic.
alp_pt_builder order_g;
alp_pt_builder order_vs;
xlate_ctx_t order_ctx;
vaddr_t order_va;
vaddr_t order_vs_gpa;
ppn_t order_guest;
ppn_t order_host;
paddr_t order_vs_pte;
paddr_t order_g_leaf;
pte_t order_vs_before;
pte_t order_g_before;
string order_name;

// Build a fresh two-stage space with one page, its VS leaf and final G leaf as given
task automatic order_space(string name, atp_mode_t vs_mode, atp_mode_t g_mode, string vs_leaf,
                           string g_leaf, priv_e priv = PRIV_S, bit adue = 1'b1);
  alp_page_pool guest_pool = new(44'h40000, 64'h1000);
  vmid_t vmid = next_vmid;
  asid_t asid = next_asid;
  next_vmid++;
  next_asid++;
  order_name = $sformatf("%s/%s %s", vs_mode == AtpSv48 ? "sv48" : "sv39",
                         g_mode == AtpSv48 ? "sv48x4" : "sv39x4", name);
  order_g = new(mem, table_pool, g_mode, 1'b1);
  order_vs = new(mem, guest_pool, vs_mode, 1'b0);
  order_vs.attach_gstage(order_g, flags("VRWUAD"));
  order_ctx = ctx_two(vs_mode, order_vs.root(), asid, g_mode, order_g.root(), vmid, priv, adue);
  order_va = 64'h0000_0000_4a6c_3000;
  order_guest = 44'h0_1357_9;
  order_host = data_page(SIZE_4K);
  order_vs.map(order_va, order_guest, SIZE_4K, flags(vs_leaf));
  order_g.map(vaddr_t'(order_guest) << 12, order_host, SIZE_4K, flags(g_leaf));
  order_vs_gpa = vaddr_t'(order_vs.pte_addr(order_va, 0));
  order_vs_pte = order_vs.host_addr(order_vs.pte_addr(order_va, 0));
  order_g_leaf = order_g.pte_addr(vaddr_t'(order_guest) << 12, 0);
  order_vs_before = mem.read64(order_vs_pte);
  order_g_before = mem.read64(order_g_leaf);
endtask

// Clear W, or D, of the G-stage leaf that maps the page holding the VS leaf
task automatic order_table_page(bit clear_w, bit clear_d);
  vaddr_t table_page = order_vs_gpa & ~64'hfff;
  pte_t pte = order_g.read_raw(table_page, 0);
  if (clear_w) pte.w = 1'b0;
  if (clear_d) pte.d = 1'b0;
  order_g.write_raw(table_page, 0, pte);
endtask

// Run one walk alone with its traffic traced
// With race set, the VS leaf is rewritten as raced_vs just before its AtomicCompare, and the
// walk must give the model's translation of the rewritten leaf.
task automatic order_walk(access_e access, vaddr_t offset = 64'h548, bit race = 1'b0,
                          pte_t raced_vs = '0);
  trace_mem.delete();
  trace_chk.delete();
  trace_on = 1'b1;
  last_result = '0;
  if (race) store.race(order_vs_pte, raced_vs);
  send_walk(order_name, order_ctx, order_va + offset, access);
  if (race) begin
    alp_walk_item item = board.last_queued;
    model.overlay[order_vs_pte] = raced_vs;
    item.changed = model.walk(item.req);
    model.overlay.delete();
    item.has_changed   = 1'b1;
    item.force_changed = 1'b1;
  end
  wait_idle(order_name);
  trace_on = 1'b0;
  if (last_result.vpn != board.last_queued.req.vpn) fail($sformatf("%s: no result", order_name));
endtask

// Position of the nth memory request of a kind to a word, -1 if there is none
function automatic int order_find(mem_kind_e kind, paddr_t addr, int unsigned nth = 0);
  foreach (trace_mem[index]) begin
    if (trace_mem[index].kind == kind && trace_mem[index].paddr == addr) begin
      if (nth == 0) return index;
      nth--;
    end
  end
  return -1;
endfunction

function automatic int unsigned order_count(mem_kind_e kind, paddr_t addr);
  int unsigned count = 0;
  foreach (trace_mem[index]) begin
    count += 32'(trace_mem[index].kind == kind && trace_mem[index].paddr == addr);
  end
  return count;
endfunction

function automatic int unsigned order_atomics();
  int unsigned count = 0;
  foreach (trace_mem[index]) count += 32'(trace_mem[index].kind == MEM_PTE_AMO);
  return count;
endfunction

function automatic int unsigned order_update_checks(paddr_t addr);
  int unsigned count = 0;
  foreach (trace_chk[index]) begin
    count += 32'(trace_chk[index].kind == CHK_PTE_UPDATE && trace_chk[index].paddr == addr);
  end
  return count;
endfunction

// Require one AtomicCompare of a word with the given compare and swap values, return its position
function automatic int order_update(string what, paddr_t addr, pte_t compare, pte_t swap);
  int first = order_find(MEM_PTE_AMO, addr);
  if (order_count(MEM_PTE_AMO, addr) != 1) begin
    fail($sformatf("%s: %0d AtomicCompares of the %s at %h, expected 1", order_name,
                   order_count(MEM_PTE_AMO, addr), what, addr));
    return first;
  end
  if (trace_mem[first].compare != compare || trace_mem[first].swap != swap)
    fail($sformatf("%s: %s AtomicCompare %h to %h, expected %h to %h", order_name, what,
                   trace_mem[first].compare, trace_mem[first].swap, compare, swap));
  return first;
endfunction

// Require the update to come before the final G leaf is read
function automatic void order_before_final(string what, int update);
  int leaf_read = order_find(MEM_PTE_READ, order_g_leaf);
  if (leaf_read < 0) fail($sformatf("%s: the final G leaf at %h was never read", order_name,
                                    order_g_leaf));
  else if (update < 0 || update > leaf_read)
    fail($sformatf("%s: %s at request %0d, the final G leaf read at request %0d", order_name, what,
                   update, leaf_read));
endfunction

// Require the final G leaf untouched: no update check, no AtomicCompare, D still clear
function automatic void order_g_untouched();
  pte_t after = mem.read64(order_g_leaf);
  if (order_update_checks(order_g_leaf) != 0 || order_count(MEM_PTE_AMO, order_g_leaf) != 0)
    fail($sformatf("%s: %0d update checks and %0d AtomicCompares of the final G leaf, %s",
                   order_name, order_update_checks(order_g_leaf),
                   order_count(MEM_PTE_AMO, order_g_leaf), "expected none"));
  if (after != order_g_before)
    fail($sformatf("%s: final G leaf %h after the walk, expected %h", order_name, after,
                   order_g_before));
endfunction

// Require the fill of the final translation, with the D bits of both leaves as given
function automatic void order_fill(bit vs_d, bit g_w, bit g_d);
  fill_t fill = last_result.fill;
  if (fill.fault.kind != FAULT_NONE || fill.entry.ppn != order_host ||
      fill.gpa_vpn != vpn_t'(order_guest) || fill.entry.vs_perm.d != vs_d ||
      fill.entry.g_perm.w != g_w || fill.entry.g_perm.d != g_d || !fill.entry.g_perm.r)
    fail($sformatf(
         {"%s: fill fault %0d ppn %h gpa page %h vs D %0b g W %0b D %0b, ",
          "expected no fault, ppn %h gpa page %h vs D %0b g W %0b D %0b"},
         order_name, fill.fault.kind, fill.entry.ppn, fill.gpa_vpn, fill.entry.vs_perm.d,
         fill.entry.g_perm.w, fill.entry.g_perm.d, order_host, order_guest, vs_d, g_w, g_d));
endfunction

// Require the store-only fault of the fill
function automatic void order_store_fault(fault_e kind, fault_stage_e stage, bit implicit = 1'b0,
                                          vaddr_t gpa = '0);
  fault_t seen = last_result.fill.store_fault;
  bit gpa_ok = kind != FAULT_GUEST || (seen.gpa == gpa && seen.implicit == implicit &&
                                       seen.implicit_write == implicit);
  if (seen.kind != kind || (kind != FAULT_NONE && seen.stage != stage) || !gpa_ok)
    fail($sformatf(
         {"%s: store fault %0d stage %0d gpa %h implicit %0b/%0b, ",
          "expected %0d stage %0d gpa %h implicit %0b/%0b"},
         order_name, seen.kind, seen.stage, seen.gpa, seen.implicit, seen.implicit_write, kind,
         stage, gpa, implicit, implicit));
endfunction

// A and D of the VS leaf by one AtomicCompare, then the final G leaf with its own A and D
task automatic vs_ad_order_cases(atp_mode_t vs_mode, atp_mode_t g_mode);
  pte_t vs_want;
  pte_t g_want;
  int vs_update;
  int g_update;
  for (int variant = 0; variant < 2; variant++) begin
    if (variant == 0) begin
      order_space("store, VS leaf A=0 D=0", vs_mode, g_mode, "VRW", "VRWU");
      order_walk(ACC_STORE);
    end else begin
      order_space("user AMO, VS leaf A=0 D=0", vs_mode, g_mode, "VRWXU", "VRWXU", PRIV_U);
      order_walk(ACC_AMO);
    end
    $display("  %s", order_name);
    vs_want = order_vs_before;
    vs_want.a = 1'b1;
    vs_want.d = 1'b1;
    g_want = order_g_before;
    g_want.a = 1'b1;
    g_want.d = 1'b1;
    vs_update = order_update("VS leaf", order_vs_pte, order_vs_before, vs_want);
    order_before_final("VS A and D update", vs_update);
    g_update = order_update("final G leaf", order_g_leaf, order_g_before, g_want);
    if (g_update < vs_update)
      fail($sformatf("%s: final G leaf updated at request %0d, ahead of the VS leaf (%0d)",
                     order_name, g_update, vs_update));
    if (order_atomics() != 2)
      fail($sformatf("%s: %0d AtomicCompares, expected 2", order_name, order_atomics()));
    if (mem.read64(order_vs_pte) != vs_want || mem.read64(order_g_leaf) != g_want)
      fail($sformatf("%s: VS leaf %h, final G leaf %h after the walk, expected %h and %h",
                     order_name, mem.read64(order_vs_pte), mem.read64(order_g_leaf), vs_want,
                     g_want));
    order_fill(1'b1, 1'b1, 1'b1);
    order_store_fault(FAULT_NONE, FAULT_AT_WALK);
  end
endtask

// Refused D update of the VS leaf: a store access fault ahead of the G stage, and the final
// translation still made for the loads, with no D update of its G leaf
task automatic vs_dirty_refused_cases(atp_mode_t vs_mode, atp_mode_t g_mode);
  pte_t vs_want;
  int vs_update;
  refuse_e refusal;
  for (int how = REFUSE_CHECK; how <= REFUSE_DECERR_R; how++) begin
    for (int g_writable = 1; g_writable >= 0; g_writable--) begin
      refusal = refuse_e'(how);
      order_space($sformatf("store, VS D update refused by %s, final G leaf %s", refusal.name(),
                            g_writable ? "writable" : "without W"), vs_mode, g_mode, "VRWA",
                  g_writable ? "VRWUA" : "VRXUA");
      $display("  %s", order_name);
      refuse(order_vs_pte, order_vs_pte + 7, 1'b0, 1'b1, refusal);
      order_walk(ACC_STORE);
      clear_refusals();
      vs_want = order_vs_before;
      vs_want.d = 1'b1;
      vs_update = order_update("VS leaf", order_vs_pte, order_vs_before, vs_want);
      order_before_final("VS D update", vs_update);
      if (order_update_checks(order_vs_pte) != 1)
        fail($sformatf("%s: %0d update checks of the VS leaf, expected 1", order_name,
                       order_update_checks(order_vs_pte)));
      if (mem.read64(order_vs_pte) != order_vs_before)
        fail($sformatf("%s: VS leaf %h after the refused update, expected %h", order_name,
                       mem.read64(order_vs_pte), order_vs_before));
      order_g_untouched();
      order_fill(1'b0, g_writable[0], 1'b0);
      order_store_fault(FAULT_ACCESS, FAULT_AFTER_VS);
    end
  end
endtask

// The store to the VS leaf for its D bit faults in the G stage: a store guest-page fault with
// the guest-physical address of the VS leaf, and the final translation still made
task automatic vs_dirty_gfault_cases(atp_mode_t vs_mode, atp_mode_t g_mode);
  for (int variant = 0; variant < 3; variant++) begin
    case (variant)
      0: begin
        order_space("store, VS leaf table page without G-stage W", vs_mode, g_mode, "VRWA",
                    "VRWUA");
        order_table_page(1'b1, 1'b0);
      end
      1: begin
        order_space("store, VS leaf table page without G-stage W, final G leaf without W",
                    vs_mode, g_mode, "VRWA", "VRXUA");
        order_table_page(1'b1, 1'b0);
      end
      default: begin
        order_space("store, VS leaf table page G-stage D=0 under G-stage Svade", vs_mode, g_mode,
                    "VRWA", "VRWUA", PRIV_S, 1'b0);
        order_table_page(1'b0, 1'b1);
      end
    endcase
    $display("  %s", order_name);
    order_walk(ACC_STORE);
    if (order_atomics() != 0 || order_update_checks(order_vs_pte) != 0)
      fail($sformatf("%s: %0d AtomicCompares, %0d update checks of the VS leaf, expected none",
                     order_name, order_atomics(), order_update_checks(order_vs_pte)));
    if (mem.read64(order_vs_pte) != order_vs_before)
      fail($sformatf("%s: VS leaf %h after the walk, expected %h", order_name,
                     mem.read64(order_vs_pte), order_vs_before));
    order_g_untouched();
    order_fill(1'b0, variant != 1, 1'b0);
    order_store_fault(FAULT_GUEST, FAULT_AFTER_VS, 1'b1, order_vs_gpa);
  end
endtask

// A successful VS D update, then the final G leaf gets its own D
task automatic vs_dirty_then_g_cases(atp_mode_t vs_mode, atp_mode_t g_mode);
  pte_t vs_want;
  pte_t g_want;
  pte_t raced;
  pte_t raced_g_before;
  ppn_t raced_host;
  paddr_t raced_leaf;
  int vs_update;
  int g_update;
  for (int variant = 0; variant < 5; variant++) begin
    case (variant)
      0: order_space("store, VS D=0, final G D=0", vs_mode, g_mode, "VRWA", "VRWUA");
      1: order_space("store, VS D=0, final G A=0 D=0", vs_mode, g_mode, "VRWA", "VRWU");
      2: order_space("store, VS D=0 behind a cached G leaf of its table", vs_mode, g_mode, "VRWA",
                     "VRWUA");
      3: order_space("store, VS D=0, final G leaf without W", vs_mode, g_mode, "VRWA", "VRXUA");
      default: order_space("store, VS D=0, VS leaf changed under its AtomicCompare", vs_mode,
                           g_mode, "VRWA", "VRWUA");
    endcase
    $display("  %s", order_name);
    vs_want = order_vs_before;
    vs_want.d = 1'b1;
    g_want = order_g_before;
    g_want.a = 1'b1;
    g_want.d = 1'b1;

    // Cache the G leaf of the VS leaf table with a load to the next page
    if (variant == 2) begin
      order_vs.map(order_va + 64'h1000, order_guest, SIZE_4K, flags("VRWAD"));
      order_walk(ACC_LOAD, 64'h1000);
      order_vs_before = mem.read64(order_vs_pte);
    end

    // Move the VS leaf to another guest page just before its AtomicCompare
    if (variant == 4) begin
      raced = order_vs_before;
      raced.ppn = order_guest + 1;
      raced_host = data_page(SIZE_4K);
      order_g.map(vaddr_t'(order_guest + 1) << 12, raced_host, SIZE_4K, flags("VRWUA"));
      raced_leaf = order_g.pte_addr(vaddr_t'(order_guest + 1) << 12, 0);
      raced_g_before = mem.read64(raced_leaf);
    end

    order_walk(ACC_STORE, 64'h548, variant == 4, raced);
    if (variant == 4) begin
      // The lost AtomicCompare, a second read of the VS leaf, and one that sets D on the new PTE
      vs_want = raced;
      vs_want.d = 1'b1;
      vs_update = order_find(MEM_PTE_AMO, order_vs_pte, 1);
      if (order_count(MEM_PTE_AMO, order_vs_pte) != 2 ||
          order_count(MEM_PTE_READ, order_vs_pte) != 2 || vs_update < 0 ||
          trace_mem[vs_update].compare != raced || trace_mem[vs_update].swap != vs_want)
        fail($sformatf({"%s: %0d reads and %0d AtomicCompares of the VS leaf, ",
                        "expected 2 and 2, the second %h to %h"},
                       order_name, order_count(MEM_PTE_READ, order_vs_pte),
                       order_count(MEM_PTE_AMO, order_vs_pte), raced, vs_want));
      if (order_count(MEM_PTE_READ, order_g_leaf) != 0 ||
          order_count(MEM_PTE_AMO, order_g_leaf) != 0)
        fail($sformatf("%s: the G leaf of the old guest page at %h was read or updated",
                       order_name, order_g_leaf));
      order_g_leaf = raced_leaf;
      order_g_before = raced_g_before;
      order_host = raced_host;
      order_guest = order_guest + 1;
      g_want = raced_g_before;
      g_want.d = 1'b1;
      g_update = order_update("final G leaf", order_g_leaf, order_g_before, g_want);
    end else begin
      vs_update = order_update("VS leaf", order_vs_pte, order_vs_before, vs_want);
      if (variant == 3) begin
        g_update = -1;
        order_g_untouched();
      end else begin
        g_update = order_update("final G leaf", order_g_leaf, order_g_before, g_want);
      end
    end
    order_before_final("VS D update", vs_update);
    if (variant != 3 && g_update < vs_update)
      fail($sformatf("%s: final G leaf updated at request %0d, ahead of the VS leaf (%0d)",
                     order_name, g_update, vs_update));
    if (mem.read64(order_vs_pte) != vs_want)
      fail($sformatf("%s: VS leaf %h after the walk, expected %h", order_name,
                     mem.read64(order_vs_pte), vs_want));
    if (variant != 3 && mem.read64(order_g_leaf) != g_want)
      fail($sformatf("%s: final G leaf %h after the walk, expected %h", order_name,
                     mem.read64(order_g_leaf), g_want));
    order_fill(1'b1, variant != 3, variant != 3);
    order_store_fault(FAULT_NONE, FAULT_AT_WALK);
  end
endtask
