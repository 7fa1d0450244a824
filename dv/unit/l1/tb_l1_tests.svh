// L1 front-end unit tests

  task automatic tick();
    @(posedge clk);
    @(negedge clk);
  endtask

  function automatic longint unsigned small_page(int index);
    return GigaBytes + longint'(index) * PageBytes;
  endfunction

  function automatic int small_leaf(int index);
    for (int leaf = 0; leaf < world().vs[CtxSv39].size(); leaf++) begin
      if (world().vs[CtxSv39][leaf].va_base == small_page(index)) return leaf;
    end
    return -1;
  endfunction

  function automatic longint unsigned key_of(int ctx, longint unsigned va);
    return page_key(ctx, vpn_t'(va >> 12));
  endfunction

  function automatic int misses_of(int ctx, longint unsigned va);
    longint unsigned key;
    key = key_of(ctx, va);
    return misses_of_page.exists(key) ? misses_of_page[key] : 0;
  endfunction

  function automatic int store_misses_of(int ctx, longint unsigned va);
    longint unsigned key;
    key = key_of(ctx, va);
    return store_misses_of_page.exists(key) ? store_misses_of_page[key] : 0;
  endfunction

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      $error("[%0d] %s", cycle, what);
      error_count++;
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) tick();
  endtask

  task automatic wait_walk(vpn_t vpn);
    longint start;
    bit found;
    start = cycle;
    found = 0;
    while (!found) begin
      foreach (walks[index]) if (walks[index].vpn == vpn) found = 1;
      if (!found) tick();
      if (cycle - start > 2000) begin
        $error("[%0d] no walk for page %h", cycle, vpn);
        error_count++;
        return;
      end
    end
  endtask

  // A lookup presented in reset waits, and is taken in the first cycle after it
  task automatic test_reset_first_cycle();
    int errors;
    longint release_cycle;
    errors = error_count;
    $display("tb_l1: reset_first_cycle");
    assert_reset();
    issue(0, plain_job(CtxSv39, small_page(0), ACC_LOAD, PRIV_S));
    issue(ItlbPort, plain_job(CtxSv39, small_page(1), ACC_FETCH, PRIV_S));
    for (int count = 0; count < 4; count++) begin
      tick();
      expect_true(!dtlb_req_ready[0] && !dtlb_req_ready[1] && !itlb_req_ready[0],
                  "ready while in reset");
      expect_true(outstanding.size() == 0, "lookup taken in reset");
    end
    release_reset();
    release_cycle = cycle;
    tick();
    expect_true(last_accept[0] == release_cycle, "data lookup not taken in the first cycle");
    expect_true(last_accept[ItlbPort] == release_cycle,
                "instruction lookup not taken in the first cycle");
    drain("reset_first_cycle");
    report("reset_first_cycle", errors);
  endtask

  // A hit is answered two cycles after acceptance on every port
  task automatic test_hit_latency();
    int errors;
    errors = error_count;
    $display("tb_l1: hit_latency");
    issue(0, plain_job(CtxSv39, small_page(2), ACC_LOAD, PRIV_S));
    issue(ItlbPort, plain_job(CtxSv39, small_page(2), ACC_FETCH, PRIV_S));
    drain("hit_latency miss");
    for (int port = 0; port < Ports; port++) begin
      issue(port, plain_job(CtxSv39, small_page(2) + 8 * port,
                            port == ItlbPort ? ACC_FETCH : ACC_LOAD, PRIV_S));
      drain("hit_latency hit");
      expect_true(last_latency[port] == 2, $sformatf("port %0d hit took %0d cycles", port,
                                                    last_latency[port]));
    end
    report("hit_latency", errors);
  endtask

  // Change one mapping of the world and run the operation that covers it
  task automatic remap_and_fence();
    l1_world next;
    inv_t op;
    int kind;
    int ctx;
    int index;
    kind = $urandom_range(0, 4);
    next = remap();
    case (kind)
      0: begin
        ctx = coin() ? CtxSv39 : CtxSv48;
        index = $urandom_range(0, next.vs[ctx].size() - 1);
        next.vs[ctx][index].out_base = host_alloc(next.vs[ctx][index].size);
        next.vs[ctx][index].w = !next.vs[ctx][index].w && next.vs[ctx][index].r;
        op = make_op(INV_SFENCE_VMA, coin());
        op.addr_valid = coin();
        op.vpn = vpn_t'(next.vs[ctx][index].va_base >> 12);
        if (next.vs[ctx][index].size != SIZE_4K) op.vpn += vpn_t'($urandom_range(0, 3));
        op.asid_valid = !next.vs[ctx][index].g && coin();
        op.asid = next.base_ctx[ctx].satp_asid;
      end
      1: begin
        ctx = coin() ? CtxTwo : CtxTwoSv48;
        index = $urandom_range(0, next.vs[ctx].size() - 1);
        next.vs[ctx][index].u = !next.vs[ctx][index].u;
        next.vs[ctx][index].x = !next.vs[ctx][index].x;
        op = make_op(INV_HFENCE_VVMA, 1);
        op.addr_valid = 1;
        op.vpn = vpn_t'(next.vs[ctx][index].va_base >> 12);
        op.asid_valid = !next.vs[ctx][index].g;
        op.asid = next.base_ctx[ctx].vsatp_asid;
        op.vmid_valid = 1;
        op.vmid = next.base_ctx[ctx].hgatp_vmid;
      end
      2: begin
        ctx = $urandom_range(0, 2) == 0 ? CtxGuestOnly : CtxTwo;
        index = $urandom_range(0, next.g[ctx].size() - 1);
        next.g[ctx][index].host_base = host_alloc(SIZE_1G);
        next.g[ctx][index].r = !next.g[ctx][index].r;
        op = make_op(INV_HFENCE_GVMA, 1);
        op.vmid_valid = coin();
        op.vmid = next.base_ctx[ctx].hgatp_vmid;
        op.addr_valid = next.g[ctx][index].span == size_bytes(next.g[ctx][index].size) &&
            coin();
        op.vpn = vpn_t'(next.g[ctx][index].gpa_base >> 12);
      end
      default: begin
        index = $urandom_range(0, next.tags.size() - 1);
        next.tags[index].attr.mode = tag_mode_e'(next.tags[index].attr.mode + 2'd1);
        op = make_op(INV_TAG_POLICY, 1);
        op.hpa_first = ppn_t'(next.tags[index].first >> 12) - ppn_t'($urandom_range(0, 600));
        op.hpa_last = ppn_t'(next.tags[index].last >> 12) + ppn_t'($urandom_range(0, 600));
      end
    endcase
    run_op(op, $urandom_range(0, 4));
  endtask

  // An operation that changes nothing, of any kind and reach
  task automatic random_op();
    inv_t op;
    op = make_op(inv_op_e'($urandom_range(0, 3)), coin());
    op.core = coin() ? CoreId : core_id_t'($urandom_range(0, 7));
    op.addr_valid = coin();
    op.vpn = vpn_t'({$urandom(), $urandom()});
    if (coin()) op.vpn = vpn_t'(GigaBytes >> 12) + vpn_t'($urandom_range(0, 95));
    op.asid_valid = coin();
    op.asid = coin() ? asid_t'(5) : asid_t'($urandom_range(0, 15));
    op.vmid_valid = coin();
    op.vmid = vmid_t'($urandom_range(0, 9));
    op.hpa_first = ppn_t'(64'h80_0000_0000 >> 12) + ppn_t'($urandom_range(0, 1 << 20));
    op.hpa_last = op.hpa_first + ppn_t'($urandom_range(0, 1 << 12));
    run_op(op, $urandom_range(0, 4));
  endtask

  // Random lookups on all ports, with operations and mapping changes between them
  task automatic random_traffic(int jobs, int working_set, int op_every, int remap_every);
    for (int job = 0; job < jobs; job++) begin
      int port;
      int ctx;
      port = $urandom_range(0, Ports - 1);
      ctx = $urandom_range(0, NumCtx - 1);
      issue(port, random_job(port, ctx, working_set));
      if (port_queue[port].size() > 4 || in_flight() > 24) begin
        while (in_flight() > 12) tick();
      end
      if (op_every > 0 && job % op_every == op_every - 1) random_op();
      if (remap_every > 0 && job % remap_every == remap_every - 1) remap_and_fence();
      if (job % 500 == 499) $display("tb_l1:   %0d lookups issued, %0d answered", job + 1,
                                     answered_count);
    end
  endtask

  task automatic test_random(string name, int jobs, int working_set);
    int errors;
    errors = error_count;
    $display("tb_l1: %s", name);
    random_traffic(jobs, working_set, 97, 211);
    drain(name);
    report(name, errors);
  endtask

  // Same-page lookups share one miss per TLB
  task automatic test_merge();
    int errors;
    longint unsigned va;
    errors = error_count;
    $display("tb_l1: merge");
    va = small_page(5);
    slice_min_delay = 30;
    slice_max_delay = 30;
    issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
    issue(1, plain_job(CtxSv39, va + 8, ACC_LOAD, PRIV_S));
    issue(ItlbPort, plain_job(CtxSv39, va + 16, ACC_FETCH, PRIV_S));
    tick();
    issue(0, plain_job(CtxSv39, va + 24, ACC_LOAD, PRIV_S));
    tick();
    issue(1, plain_job(CtxSv39, va + 32, ACC_LOAD, PRIV_U));
    drain("merge");
    expect_true(misses_of(CtxSv39, va) == 2,
                $sformatf("%0d misses for one page, expected one per TLB", misses_of(CtxSv39, va)));
    slice_normal();
    report("merge", errors);
  endtask

  // At most four misses per TLB are in flight, and all are answered
  task automatic test_miss_exhaust();
    int errors;
    errors = error_count;
    $display("tb_l1: miss_exhaust");
    max_dtlb_out = 0;
    max_itlb_out = 0;
    slice_min_delay = 40;
    slice_max_delay = 60;
    for (int page = 0; page < 10; page++) begin
      issue(page % 2, plain_job(CtxSv39, small_page(20 + page), ACC_LOAD, PRIV_S));
    end
    for (int page = 0; page < 6; page++) begin
      issue(ItlbPort, plain_job(CtxSv39, small_page(40 + page), ACC_FETCH, PRIV_S));
    end
    drain("miss_exhaust");
    expect_true(max_dtlb_out <= L1MissPerTlb && max_itlb_out <= L1MissPerTlb,
                "more misses in flight than miss entries");
    if (Cfg.RespWaitEntries >= 2 * (L1MissPerTlb + Ports)) begin
      expect_true(max_dtlb_out == L1MissPerTlb, $sformatf("%0d data misses at once", max_dtlb_out));
      expect_true(max_itlb_out == L1MissPerTlb, $sformatf("%0d instruction misses at once",
                                                         max_itlb_out));
    end
    slice_normal();
    report("miss_exhaust", errors);
  endtask

  // Every entry is used before any is replaced, and the newest survive
  task automatic test_plru();
    int errors;
    int misses_before;
    errors = error_count;
    $display("tb_l1: plru");
    do_reset(2);
    tick();
    for (int page = 0; page < Cfg.DtlbEntries; page++) begin
      issue(0, plain_job(CtxSv39, small_page(page), ACC_LOAD, PRIV_S));
      drain("plru fill");
    end
    misses_before = miss_events;
    for (int page = 0; page < Cfg.DtlbEntries; page++) begin
      issue(page % 2, plain_job(CtxSv39, small_page(page) + 64, ACC_LOAD, PRIV_S));
    end
    drain("plru hits");
    expect_true(miss_events == misses_before,
                $sformatf("%0d misses with every page resident", miss_events - misses_before));
    issue(0, plain_job(CtxSv39, small_page(0), ACC_LOAD, PRIV_S));
    drain("plru touch");
    issue(0, plain_job(CtxSv39, small_page(Cfg.DtlbEntries), ACC_LOAD, PRIV_S));
    drain("plru replace");
    misses_before = miss_events;
    issue(0, plain_job(CtxSv39, small_page(0), ACC_LOAD, PRIV_S));
    drain("plru recent");
    issue(1, plain_job(CtxSv39, small_page(Cfg.DtlbEntries), ACC_LOAD, PRIV_S));
    drain("plru newest");
    expect_true(miss_events == misses_before, "a recently used entry was replaced");
    misses_before = miss_events;
    for (int page = 1; page < Cfg.DtlbEntries; page++) begin
      issue(0, plain_job(CtxSv39, small_page(page) + 128, ACC_LOAD, PRIV_S));
      drain("plru probe");
      if (miss_events != misses_before) break;
    end
    expect_true(miss_events == misses_before + 1, "no entry or more than one was replaced");
    report("plru", errors);
  endtask

  // Design review R2: a fill that fails the epoch check answers nobody and is sent again
  task automatic test_r2_stale_fill();
    int errors;
    int misses_before;
    longint unsigned va;
    inv_t op;
    l1_world next;
    int leaf;
    errors = error_count;
    $display("tb_l1: r2_stale_fill");

    // Fill older than a completed overlapping fence
    $display("tb_l1:   after a completed fence");
    va = small_page(66);
    slice_min_delay = 40;
    slice_max_delay = 40;
    poison_sent = 0;
    poison_armed = 1;
    poison_vpn = vpn_t'(va >> 12);
    poison_epoch = epoch_count;
    poison_delay = 0;
    issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
    wait_walk(vpn_t'(va >> 12));
    next = remap();
    leaf = small_leaf(66);
    next.vs[CtxSv39][leaf].out_base = host_alloc(SIZE_4K);
    op = make_op(INV_SFENCE_VMA, 1);
    op.addr_valid = 1;
    op.vpn = vpn_t'(va >> 12);
    op.asid_valid = 1;
    op.asid = world().base_ctx[CtxSv39].satp_asid;
    run_op(op, 1);
    slice_min_delay = 2;
    slice_max_delay = 6;
    drain("r2 completed");
    expect_true(poison_sent == 1, "stale fill not delivered");
    expect_true(misses_of(CtxSv39, va) == 2, $sformatf("%0d misses, expected a resend",
                                                       misses_of(CtxSv39, va)));
    issue(1, plain_job(CtxSv39, va + 8, ACC_LOAD, PRIV_S));
    drain("r2 later lookup");

    // Fill more than the history behind
    $display("tb_l1:   more than the history behind");
    va = small_page(67);
    slice_min_delay = 200;
    slice_max_delay = 200;
    poison_sent = 0;
    poison_armed = 1;
    poison_vpn = vpn_t'(va >> 12);
    poison_epoch = epoch_count;
    issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
    wait_walk(vpn_t'(va >> 12));
    for (int count = 0; count < Cfg.InvHistory + 1; count++) begin
      op = make_op(INV_HFENCE_VVMA, 1);
      op.vmid_valid = 1;
      op.vmid = 14'd99;
      run_op(op, 0);
    end
    foreach (walks[index]) walks[index].ready_at = cycle;
    slice_min_delay = 2;
    slice_max_delay = 6;
    drain("r2 too old");
    expect_true(poison_sent == 1, "old fill not delivered");
    expect_true(misses_of(CtxSv39, va) == 2, "old fill not sent again");

    // Fill behind the count by more than half the epoch range
    $display("tb_l1:   far behind the count");
    va = small_page(65);
    misses_before = misses_of(CtxSv39, va);
    slice_min_delay = 40;
    slice_max_delay = 40;
    poison_sent = 0;
    poison_armed = 1;
    poison_vpn = vpn_t'(va >> 12);
    poison_epoch = epoch_count - epoch_t'(150);
    poison_delay = 0;
    issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
    wait_walk(vpn_t'(va >> 12));
    slice_min_delay = 2;
    slice_max_delay = 6;
    drain("r2 far behind");
    expect_true(poison_sent == 1, "far behind fill not delivered");
    expect_true(misses_of(CtxSv39, va) == misses_before + 2, "far behind fill not sent again");

    // Fill arriving while an overlapping operation is in progress
    $display("tb_l1:   during the operation");
    va = small_page(68);
    slice_min_delay = 400;
    slice_max_delay = 400;
    poison_sent = 0;
    issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
    wait_walk(vpn_t'(va >> 12));
    next = remap();
    leaf = small_leaf(68);
    next.vs[CtxSv39][leaf].out_base = host_alloc(SIZE_4K);
    op = make_op(INV_SFENCE_VMA, 1);
    fork
      run_op(op, 12);
      begin
        int acks;
        acks = ack_count;
        while (ack_count == acks) tick();
        poison_armed = 1;
        poison_vpn = vpn_t'(va >> 12);
        poison_epoch = epoch_count;
        poison_delay = 0;
        foreach (walks[index]) walks[index].ready_at = cycle;
      end
    join
    slice_min_delay = 2;
    slice_max_delay = 6;
    drain("r2 in progress");
    expect_true(poison_sent == 1, "fill during the operation not delivered");
    expect_true(misses_of(CtxSv39, va) == 2, "fill during the operation not sent again");
    issue(1, plain_job(CtxSv39, va + 16, ACC_LOAD, PRIV_S));
    drain("r2 in progress later lookup");

    // Fill at the head of its buffer in the first cycle of the operation
    $display("tb_l1:   in the first cycle of the operation");
    va = small_page(69);
    slice_min_delay = 400;
    slice_max_delay = 400;
    poison_sent = 0;
    issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
    wait_walk(vpn_t'(va >> 12));
    next = remap();
    leaf = small_leaf(69);
    next.vs[CtxSv39][leaf].out_base = host_alloc(SIZE_4K);
    poison_armed = 1;
    poison_vpn = vpn_t'(va >> 12);
    poison_epoch = epoch_count;
    poison_delay = 0;
    for (int index = 0; index < walks.size(); index++) walks[index].ready_at = cycle;
    tick();
    op = make_op(INV_SFENCE_VMA, 1);
    run_op(op, 2);
    slice_min_delay = 2;
    slice_max_delay = 6;
    drain("r2 first cycle");
    expect_true(poison_sent == 1, "fill in the first cycle not delivered");
    expect_true(misses_of(CtxSv39, va) == 2, "fill in the first cycle not sent again");
    issue(1, plain_job(CtxSv39, va + 16, ACC_LOAD, PRIV_S));
    drain("r2 first cycle later lookup");
    slice_normal();
    report("r2_stale_fill", errors);
  endtask

  // Design review R5: a load then a store to one page two cycles apart
  task automatic r5_case(int ctx, string name);
    longint unsigned va;
    l1_world next;
    inv_t op;
    int leaf;
    vs_leaf_t fresh;
    next = remap();
    va = (ctx == CtxSv39) ? small_page(90) : next.vs[ctx][0].va_base;
    leaf = -1;
    for (int index = 0; index < next.vs[ctx].size(); index++) if (next.vs[ctx][index].va_base == va) leaf = index;
    next.vs[ctx][leaf].r = 1;
    next.vs[ctx][leaf].w = 1;
    next.vs[ctx][leaf].d = 0;
    next.vs[ctx][leaf].u = 0;
    next.vs[ctx][leaf].walk_fault = FAULT_NONE;
    next.vs[ctx][leaf].leaf_fault = FAULT_NONE;
    op = make_op(INV_SFENCE_VMA, 1);
    run_op(op, 0);
    first_store_miss.delete(key_of(ctx, va));
    first_fill_pop.delete(key_of(ctx, va));
    issue(0, plain_job(ctx, va, ACC_LOAD, PRIV_S));
    tick();
    tick();
    issue(1, plain_job(ctx, va + 8, ACC_STORE, PRIV_S));
    drain(name);
    expect_true(store_misses_of(ctx, va) >= 1, "no store miss sent");
    expect_true(first_store_miss[key_of(ctx, va)] < first_fill_pop[key_of(ctx, va)],
                "the store waited on the load's miss entry");
    fresh = world().vs[ctx][leaf];
    if (world().base_ctx[ctx].adue) expect_true(fresh.d, "store walk did not set D");
    else expect_true(!fresh.d, "D set with Svadu off");
  endtask

  task automatic test_r5_load_store();
    int errors;
    longint unsigned va;
    l1_world next;
    inv_t op;
    errors = error_count;
    $display("tb_l1: r5_load_store");
    slice_min_delay = 12;
    slice_max_delay = 12;
    r5_case(CtxSv39, "r5 svadu");
    r5_case(CtxSv48, "r5 svade");

    // Load and store in one cycle: their fills install back to back
    $display("tb_l1:   load and store in one cycle");
    va = small_page(91);
    next = remap();
    next.vs[CtxSv39][small_leaf(91)].w = 1;
    next.vs[CtxSv39][small_leaf(91)].d = 0;
    op = make_op(INV_SFENCE_VMA, 1);
    run_op(op, 0);
    take_percent = 100;
    issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
    issue(1, plain_job(CtxSv39, va + 8, ACC_STORE, PRIV_S));
    drain("r5 one cycle");
    for (int count = 0; count < 4; count++) begin
      issue(count % 2, plain_job(CtxSv39, va + 64'(16 * count), ACC_LOAD, PRIV_S));
    end
    drain("r5 one cycle lookups");
    slice_normal();
    report("r5_load_store", errors);
  endtask

  // Prime, change, fence, look up again: nothing the fence covers may survive
  task automatic prime(int ctx, longint unsigned va, access_e access);
    issue(access == ACC_FETCH ? ItlbPort : 0, plain_job(ctx, va, access, PRIV_S));
    drain("prime");
  endtask

  task automatic probe(int ctx, longint unsigned va, access_e access);
    issue(access == ACC_FETCH ? ItlbPort : 1, plain_job(ctx, va, access, PRIV_S));
    drain("probe");
  endtask

  task automatic test_inv_kinds();
    int errors;
    l1_world next;
    inv_t op;
    int leaf;
    longint unsigned va;
    longint unsigned host;
    errors = error_count;
    $display("tb_l1: inv_kinds");

    // SFENCE.VMA of one page and ASID
    $display("tb_l1:   sfence address and asid");
    prime(CtxSv39, small_page(70), ACC_LOAD);
    prime(CtxSv39, small_page(70), ACC_FETCH);
    next = remap();
    next.vs[CtxSv39][small_leaf(70)].out_base = host_alloc(SIZE_4K);
    op = make_op(INV_SFENCE_VMA, 0);
    op.addr_valid = 1;
    op.vpn = vpn_t'(small_page(70) >> 12);
    op.asid_valid = 1;
    op.asid = 16'h0005;
    run_op(op, 2);
    probe(CtxSv39, small_page(70), ACC_LOAD);
    probe(CtxSv39, small_page(70), ACC_FETCH);

    // SFENCE.VMA of an ASID
    $display("tb_l1:   sfence asid");
    prime(CtxSv39, small_page(71), ACC_LOAD);
    prime(CtxSv39, small_page(72), ACC_LOAD);
    next = remap();
    next.vs[CtxSv39][small_leaf(71)].out_base = host_alloc(SIZE_4K);
    next.vs[CtxSv39][small_leaf(72)].w = 0;
    op = make_op(INV_SFENCE_VMA, 1);
    op.asid_valid = 1;
    op.asid = 16'h0005;
    run_op(op, 0);
    probe(CtxSv39, small_page(71), ACC_LOAD);
    probe(CtxSv39, small_page(72), ACC_STORE);

    // SFENCE.VMA at the base of a 2 MiB leaf cached as 4 KiB pieces
    $display("tb_l1:   sfence of a fractured superpage");
    next = remap();
    va = 64'd77 * GigaBytes + 64'h20_0000;
    host = host_alloc(SIZE_2M);
    next.vs[CtxSv39].push_back('{va_base: va, size: SIZE_2M, out_base: host, r: 1, w: 1, x: 0,
                                 u: 0, g: 0, d: 1, pbmt: PBMT_PMA, walk_fault: FAULT_NONE,
                                 implicit: 0, implicit_write: 0, fault_gpa: 0,
                                 leaf_fault: FAULT_NONE});
    next.tags.push_back('{first: host, last: host + 64'hfff, attr: '{TAG_SYNC, GRANULE_16, 1'b1}, fault: 0});
    op = make_op(INV_SFENCE_VMA, 1);
    run_op(op, 0);
    prime(CtxSv39, va + 64'h5000, ACC_LOAD);
    prime(CtxSv39, va + 64'h7000, ACC_LOAD);
    next = remap();
    next.vs[CtxSv39][next.vs[CtxSv39].size()-1].out_base = host_alloc(SIZE_2M);
    op = make_op(INV_SFENCE_VMA, 1);
    op.addr_valid = 1;
    op.vpn = vpn_t'(va >> 12);
    op.asid_valid = 1;
    op.asid = 16'h0005;
    run_op(op, 0);
    probe(CtxSv39, va + 64'h5008, ACC_LOAD);
    probe(CtxSv39, va + 64'h7008, ACC_LOAD);

    // HFENCE.VVMA of a guest page
    $display("tb_l1:   hfence.vvma");
    va = world().vs[CtxTwo][1].va_base;
    prime(CtxTwo, va, ACC_LOAD);
    next = remap();
    next.vs[CtxTwo][1].r = !next.vs[CtxTwo][1].r;
    next.vs[CtxTwo][1].x = 1;
    op = make_op(INV_HFENCE_VVMA, 1);
    op.addr_valid = 1;
    op.vpn = vpn_t'(va >> 12);
    op.asid_valid = !next.vs[CtxTwo][1].g;
    op.asid = 16'h0003;
    op.vmid_valid = 1;
    op.vmid = 14'd7;
    run_op(op, 0);
    probe(CtxTwo, va, ACC_LOAD);

    // HFENCE.GVMA of a VMID, with a guest-physical address
    $display("tb_l1:   hfence.gvma vmid");
    va = world().vs[CtxTwo][2].va_base;
    prime(CtxTwo, va, ACC_LOAD);
    prime(CtxTwoSv48, world().vs[CtxTwoSv48][2].va_base, ACC_LOAD);
    next = remap();
    next.g[CtxTwo][2].host_base = host_alloc(SIZE_1G);
    op = make_op(INV_HFENCE_GVMA, 1);
    op.addr_valid = next.g[CtxTwo][2].span == size_bytes(next.g[CtxTwo][2].size);
    op.vpn = vpn_t'(world().vs[CtxTwo][2].out_base >> 12);
    op.vmid_valid = 1;
    op.vmid = 14'd7;
    run_op(op, 0);
    probe(CtxTwo, va, ACC_LOAD);
    probe(CtxTwoSv48, world().vs[CtxTwoSv48][2].va_base, ACC_LOAD);

    // HFENCE.GVMA of every VMID
    $display("tb_l1:   hfence.gvma all");
    va = world().g[CtxGuestOnly][0].gpa_base;
    prime(CtxGuestOnly, va, ACC_LOAD);
    prime(CtxGuestOnly, va, ACC_FETCH);
    next = remap();
    next.g[CtxGuestOnly][0].host_base = host_alloc(SIZE_1G);
    op = make_op(INV_HFENCE_GVMA, 1);
    run_op(op, 3);
    probe(CtxGuestOnly, va, ACC_LOAD);
    probe(CtxGuestOnly, va, ACC_FETCH);

    // Tag-policy change over a host-physical range
    $display("tb_l1:   tag policy");
    va = world().tags[0].first;
    prime(CtxBare, va, ACC_LOAD);
    prime(CtxBare, va + 64'h40_0000, ACC_LOAD);
    next = remap();
    next.tags[0].attr.mode = tag_mode_e'(next.tags[0].attr.mode ^ 2'b11);
    op = make_op(INV_TAG_POLICY, 1);
    op.hpa_first = ppn_t'(world().tags[0].first >> 12);
    op.hpa_last = ppn_t'(world().tags[0].last >> 12);
    run_op(op, 1);
    probe(CtxBare, va, ACC_LOAD);
    probe(CtxBare, va + 64'h40_0000, ACC_LOAD);

    // A local operation of another core needs nothing but its acknowledgment
    $display("tb_l1:   local operation of another core");
    op = make_op(INV_SFENCE_VMA, 0);
    op.core = CoreId + 1'b1;
    run_op(op, 0);
    probe(CtxSv39, small_page(70), ACC_LOAD);
    report("inv_kinds", errors);
  endtask

  // A fill copy that a fence covers is not used for the waiters still queued
  task automatic test_copy_stale();
    int errors;
    longint unsigned va;
    l1_world next;
    inv_t op;
    longint start;
    errors = error_count;
    $display("tb_l1: copy_stale");
    va = small_page(80);
    slice_min_delay = 20;
    slice_max_delay = 20;
    first_fill_pop.delete(key_of(CtxSv39, va));
    for (int count = 0; count < 8; count++) begin
      issue(0, plain_job(CtxSv39, va + 8 * count, ACC_LOAD, PRIV_S));
    end
    start = cycle;
    while (!first_fill_pop.exists(key_of(CtxSv39, va)) && cycle - start < 500) tick();
    next = remap();
    next.vs[CtxSv39][small_leaf(80)].out_base = host_alloc(SIZE_4K);
    op = make_op(INV_SFENCE_VMA, 1);
    op.addr_valid = 1;
    op.vpn = vpn_t'(va >> 12);
    run_op(op, 0);
    issue(1, plain_job(CtxSv39, va + 64'h100, ACC_LOAD, PRIV_S));
    slice_min_delay = 2;
    slice_max_delay = 4;
    drain("copy_stale");
    expect_true(misses_of(CtxSv39, va) >= 2, "no miss sent again for the stale copy");
    slice_normal();
    report("copy_stale", errors);
  endtask

  // A fill copy marked stale stays stale when another fill is copied before its waiters replay
  task automatic test_copy_stale_refill();
    int errors;
    int waiters;
    longint unsigned va;
    longint unsigned other;
    longint unsigned key;
    longint unsigned other_key;
    longint fill_cycle;
    longint other_cycle;
    longint start;
    l1_world next;
    inv_t op;
    errors = error_count;
    $display("tb_l1: copy_stale_refill");
    do_reset(2);
    tick();
    waiters = (Cfg.RespWaitEntries >= 12) ? 6 : 4;
    va = small_page(84);
    other = 64'h40_0123_4000;
    key = key_of(CtxSv39, va);
    other_key = key_of(CtxBare, other);
    first_fill_pop.delete(key);
    first_fill_pop.delete(other_key);

    // Queue several loads of one page on one port, then a Bare load on the other
    slice_min_delay = 1000;
    slice_max_delay = 1000;
    take_percent = 100;
    for (int count = 0; count < waiters; count++) begin
      issue(0, plain_job(CtxSv39, va + 64'(8 * count), ACC_LOAD, PRIV_S));
    end
    wait_walk(vpn_t'(va >> 12));
    issue(1, plain_job(CtxBare, other, ACC_LOAD, PRIV_M));
    wait_walk(vpn_t'(other >> 12));
    while (port_queue[0].size() != 0 || port_queue[1].size() != 0) tick();
    wait_cycles(8);

    // Release both walks; the Bare fill follows one cycle behind
    $display("tb_l1:   %0d waiters on one fill, a second fill behind it", waiters);
    foreach (walks[index]) begin
      if (walks[index].vpn == vpn_t'(va >> 12) || walks[index].vpn == vpn_t'(other >> 12)) begin
        walks[index].ready_at = cycle;
      end
    end
    start = cycle;
    while (!first_fill_pop.exists(key) && cycle - start < 100) tick();
    expect_true(first_fill_pop.exists(key), "first fill never taken");

    // Fence the page in the cycle after its fill, while its waiters queue for replay
    next = remap();
    next.vs[CtxSv39][small_leaf(84)].out_base = host_alloc(SIZE_4K);
    op = make_op(INV_SFENCE_VMA, 1);
    op.addr_valid = 1;
    op.vpn = vpn_t'(va >> 12);
    op.asid_valid = 1;
    op.asid = world().base_ctx[CtxSv39].satp_asid;
    run_op(op, 0);
    slice_min_delay = 2;
    slice_max_delay = 4;
    drain("copy_stale_refill");

    // Check that the second copy was written while stale waiters were still queued
    fill_cycle  = first_fill_pop.exists(key) ? first_fill_pop[key] : -1;
    other_cycle = first_fill_pop.exists(other_key) ? first_fill_pop[other_key] : -1;
    $display("tb_l1:   fill at %0d, second fill at %0d, %0d misses for the page", fill_cycle,
             other_cycle, misses_of(CtxSv39, va));
    expect_true(other_cycle >= fill_cycle + 2 && other_cycle < fill_cycle + longint'(waiters),
                "second fill not taken while the stale copy still had waiters");
    expect_true(misses_of(CtxSv39, va) >= 2, "no miss sent again for the stale copy");
    slice_normal();
    report("copy_stale_refill", errors);
  endtask

  // Misses back to back: a miss entry freed by a fill carries the next miss
  task automatic test_miss_loop();
    int errors;
    int pops_before;
    longint start;
    int immediate;
    int sorted[$];
    errors = error_count;
    $display("tb_l1: miss_loop");
    do_reset(2);
    tick();
    slice_min_delay = 3;
    slice_max_delay = 3;
    take_percent = 100;
    array_hit_percent = 0;
    reuse_gap.delete();
    for (int id = 0; id < L1MissMaskWidth; id++) id_freed[id] = 0;
    pops_before = fill_pops;
    start = cycle;
    for (int job = 0; job < 600; job++) begin
      issue(job % 2, plain_job(CtxSv39, small_page((job * 7) % 96), ACC_LOAD, PRIV_S));
      while (port_queue[job % 2].size() > 8) tick();
    end
    drain("miss_loop");
    sorted = reuse_gap;
    sorted.sort();
    immediate = 0;
    foreach (sorted[index]) if (sorted[index] == 1) immediate++;
    $display("tb_l1:   %0d fills in %0d cycles, %0d entry reuses, %0d in the cycle after the fill, median gap %0d",
             fill_pops - pops_before, cycle - start, sorted.size(), immediate,
             sorted.size() > 0 ? sorted[sorted.size()/2] : -1);
    expect_true(sorted.size() > 0 && sorted[0] == 1,
                "no miss entry carried a new miss in the cycle after its fill");
    slice_normal();
    report("miss_loop", errors);
  endtask

  // Lookups around the arrival of a fill share its one miss, at every offset
  task automatic test_fill_meet();
    int errors;
    longint unsigned va;
    int misses_before;
    errors = error_count;
    $display("tb_l1: fill_meet");
    do_reset(2);
    tick();
    slice_min_delay = 5;
    slice_max_delay = 5;
    take_percent = 100;
    for (int offset = 0; offset < 18; offset++) begin
      va = small_page(offset);
      misses_before = misses_of(CtxSv39, va);
      issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
      wait_cycles(offset);
      for (int count = 0; count < 3; count++) begin
        issue(1, plain_job(CtxSv39, va + 64'(8) * 64'(count + 1), ACC_LOAD, PRIV_S));
      end
      drain("fill_meet");
      expect_true(misses_of(CtxSv39, va) == misses_before + 1,
                  $sformatf("offset %0d: %0d misses for one page", offset,
                            misses_of(CtxSv39, va) - misses_before));
    end
    slice_normal();
    report("fill_meet", errors);
  endtask

  // A G-stage write refusal on a cached guest page is walked for its address
  task automatic test_walk_required();
    int errors;
    l1_world next;
    inv_t op;
    longint unsigned va;
    int required_before;
    errors = error_count;
    $display("tb_l1: walk_required");
    next = remap();
    next.vs[CtxTwo][3].r = 1;
    next.vs[CtxTwo][3].w = 1;
    next.vs[CtxTwo][3].d = 1;
    next.vs[CtxTwo][3].u = 0;
    next.vs[CtxTwo][3].walk_fault = FAULT_NONE;
    next.vs[CtxTwo][3].leaf_fault = FAULT_NONE;
    for (int index = 0; index < next.g[CtxTwo].size(); index++) begin
      next.g[CtxTwo][index].r = 1;
      next.g[CtxTwo][index].w = 0;
      next.g[CtxTwo][index].u = 1;
      next.g[CtxTwo][index].d = 1;
    end
    op = make_op(INV_HFENCE_VVMA, 1);
    op.vmid_valid = 1;
    op.vmid = 14'd7;
    run_op(op, 0);
    op = make_op(INV_HFENCE_GVMA, 1);
    run_op(op, 0);
    va = world().vs[CtxTwo][3].va_base + 64'h18;
    array_hit_percent = 100;
    required_before = walk_required_misses;
    issue(0, plain_job(CtxTwo, va, ACC_STORE, PRIV_S));
    drain("walk_required first store");
    issue(0, plain_job(CtxTwo, va, ACC_LOAD, PRIV_S));
    drain("walk_required load");
    issue(1, plain_job(CtxTwo, va + 8, ACC_STORE, PRIV_S));
    drain("walk_required store after load");
    expect_true(walk_required_misses >= required_before + 2,
                $sformatf("%0d walk-required misses", walk_required_misses - required_before));
    slice_normal();
    report("walk_required", errors);
  endtask

  // Walk faults answer every merged waiter and are never cached
  task automatic test_fault_fill();
    int errors;
    int found;
    errors = error_count;
    $display("tb_l1: fault_fill");
    found = 0;
    for (int ctx = CtxSv39; ctx < NumCtx; ctx++) begin
      for (int index = 0; index < world().vs[ctx].size(); index++) begin
        if (world().vs[ctx][index].walk_fault != FAULT_NONE && found < 6) begin
          longint unsigned va;
          int page_misses;
          va = world().vs[ctx][index].va_base + 64'h40;
          page_misses = misses_of(ctx, va);
          issue(0, plain_job(ctx, va, ACC_LOAD, PRIV_S));
          issue(1, plain_job(ctx, va + 8, ACC_STORE, PRIV_U));
          issue(ItlbPort, plain_job(ctx, va + 16, ACC_FETCH, PRIV_S));
          drain("fault_fill");
          issue(0, plain_job(ctx, va + 24, ACC_LOAD, PRIV_S));
          drain("fault_fill again");
          expect_true(misses_of(ctx, va) >= page_misses + 3, "a walk fault was cached");
          found++;
        end
      end
    end
    expect_true(found > 0, "no faulting leaf in the world");
    report("fault_fill", errors);
  endtask

  // Pieces of a 512 GiB leaf: an address fence at the leaf base removes all of them
  function automatic vs_leaf_t plain_leaf(longint unsigned va, page_size_e size,
                                          longint unsigned host);
    vs_leaf_t leaf;
    leaf = empty_leaf();
    leaf.va_base = va;
    leaf.size = size;
    leaf.out_base = host;
    leaf.r = 1;
    leaf.w = 1;
    leaf.d = 1;
    return leaf;
  endfunction

  function automatic int leaf_index(l1_world w, int ctx, longint unsigned va);
    for (int index = 0; index < w.vs[ctx].size(); index++) begin
      if (w.vs[ctx][index].va_base == va) return index;
    end
    return -1;
  endfunction

  task automatic fence_leaf_base(longint unsigned base);
    l1_world next;
    inv_t op;
    next = remap();
    next.vs[CtxSv48][leaf_index(next, CtxSv48, base)].out_base = host_alloc(SIZE_512G);
    op = make_op(INV_SFENCE_VMA, 1);
    op.addr_valid = 1;
    op.vpn = vpn_t'(base >> 12);
    op.asid_valid = 1;
    op.asid = next.base_ctx[CtxSv48].satp_asid;
    run_op(op, 1);
  endtask

  task automatic test_leaf_512g();
    int errors;
    l1_world next;
    inv_t op;
    longint unsigned base;
    longint unsigned first_piece;
    longint unsigned second_piece;
    longint unsigned third_piece;
    longint unsigned neighbour;
    int first_misses;
    int second_misses;
    int neighbour_misses;
    errors = error_count;
    $display("tb_l1: leaf_512g");

    // Map a 512 GiB leaf and a 1 GiB leaf just above it
    base = 64'h200_0000_0000;
    neighbour = base + 64'd512 * GigaBytes;
    first_piece = base + 64'h123_4000;
    second_piece = base + 64'd5 * GigaBytes + 64'h8_8000;
    third_piece = base + 64'd9 * GigaBytes + 64'h3000;
    next = remap();
    next.vs[CtxSv48].push_back(plain_leaf(base, SIZE_512G, host_alloc(SIZE_512G)));
    next.vs[CtxSv48].push_back(plain_leaf(neighbour, SIZE_1G, host_alloc(SIZE_1G)));
    op = make_op(INV_SFENCE_VMA, 1);
    run_op(op, 0);

    // Cache two pieces and the neighbour, and check that they hit
    $display("tb_l1:   two 1 GiB pieces cached");
    prime(CtxSv48, first_piece, ACC_LOAD);
    prime(CtxSv48, second_piece, ACC_LOAD);
    prime(CtxSv48, neighbour + 64'h10_0000, ACC_LOAD);
    first_misses = misses_of(CtxSv48, first_piece + 64'h1000);
    probe(CtxSv48, first_piece + 64'h1000, ACC_LOAD);
    expect_true(misses_of(CtxSv48, first_piece + 64'h1000) == first_misses,
                "a cached 1 GiB piece missed");

    // Move the leaf and fence its base
    $display("tb_l1:   fence at the leaf base");
    first_misses = misses_of(CtxSv48, first_piece);
    second_misses = misses_of(CtxSv48, second_piece);
    neighbour_misses = misses_of(CtxSv48, neighbour + 64'h10_0000);
    fence_leaf_base(base);
    probe(CtxSv48, first_piece, ACC_LOAD);
    probe(CtxSv48, second_piece, ACC_LOAD);
    probe(CtxSv48, neighbour + 64'h10_0000, ACC_LOAD);
    expect_true(misses_of(CtxSv48, first_piece) == first_misses + 1,
                "the piece at the fenced address survived");
    expect_true(misses_of(CtxSv48, second_piece) == second_misses + 1,
                "the piece in another 1 GiB region survived");
    expect_true(misses_of(CtxSv48, neighbour + 64'h10_0000) == neighbour_misses,
                "the neighbouring leaf was removed");

    // A fill of a third piece that began before the fence is dropped and sent again
    $display("tb_l1:   fill of another piece older than the fence");
    slice_min_delay = 40;
    slice_max_delay = 40;
    poison_sent = 0;
    poison_armed = 1;
    poison_vpn = vpn_t'(third_piece >> 12);
    poison_epoch = epoch_count;
    poison_delay = 0;
    issue(0, plain_job(CtxSv48, third_piece, ACC_LOAD, PRIV_S));
    wait_walk(vpn_t'(third_piece >> 12));
    fence_leaf_base(base);
    slice_min_delay = 2;
    slice_max_delay = 6;
    drain("leaf_512g stale fill");
    expect_true(poison_sent == 1, "old fill not delivered");
    expect_true(misses_of(CtxSv48, third_piece) == 2, "old fill not sent again");
    slice_normal();
    report("leaf_512g", errors);
  endtask

  // Reset with lookups, misses and fills in flight, then a lookup in the first cycle
  task automatic test_reset_mid_traffic();
    int errors;
    longint release_cycle;
    errors = error_count;
    $display("tb_l1: reset_mid_traffic");
    for (int round = 0; round < 3; round++) begin
      random_traffic(150, 60, 0, 0);
      wait_cycles($urandom_range(0, 6));
      assert_reset();
      issue(0, plain_job(CtxSv39, small_page(3), ACC_LOAD, PRIV_S));
      issue(ItlbPort, plain_job(CtxSv39, small_page(3), ACC_FETCH, PRIV_S));
      wait_cycles($urandom_range(1, 3));
      release_reset();
      release_cycle = cycle;
      tick();
      expect_true(last_accept[0] == release_cycle, "lookup not taken in the first cycle");
      drain("reset_mid_traffic");
    end
    random_traffic(300, 60, 50, 100);
    drain("reset_mid_traffic after");
    report("reset_mid_traffic", errors);
  endtask

  // A miss that waits StarveMark cycles raises the starving flag until it is answered
  task automatic test_starving();
    int errors;
    longint unsigned va;
    longint sent;
    longint raised;
    longint answered;
    int parked_tag;
    errors = error_count;
    $display("tb_l1: starving");
    va = small_page(92);
    slice_min_delay = StarveMark + 300;
    slice_max_delay = StarveMark + 300;
    issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
    wait_walk(vpn_t'(va >> 12));
    sent = cycle;
    raised = -1;
    while (in_flight() != 0 && cycle - sent < StarveMark + 2000) begin
      if (starving && raised < 0) raised = cycle;
      tick();
    end
    answered = cycle;
    $display("tb_l1:   miss sent at %0d, starving from %0d, answered at %0d", sent, raised,
             answered);
    expect_true(raised >= sent + StarveMark - 8 && raised <= sent + StarveMark + 8,
                "starving raised one threshold after the miss");
    expect_true(answered > raised, "starving raised before the answer");
    repeat (4) tick();
    expect_true(!starving, "starving dropped once the miss is answered");

    // Check that a miss answered within the threshold never raises the flag
    $display("tb_l1:   a miss answered below the threshold");
    va = small_page(93);
    slice_min_delay = StarveMark - 100;
    slice_max_delay = StarveMark - 100;
    issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
    sent = cycle;
    raised = -1;
    while (in_flight() != 0 && cycle - sent < StarveMark + 2000) begin
      if (starving && raised < 0) raised = cycle;
      tick();
    end
    expect_true(raised < 0, "starving stays low for a miss below the threshold");
    drain("starving below the threshold");

    // Park a fifth miss behind four busy miss entries. Each entry waits below the mark, so
    // only the parked lookup's own wait can raise the flag.
    $display("tb_l1:   a miss parked behind four busy miss entries");
    do_reset(2);
    slice_min_delay = StarveMark - 3000;
    slice_max_delay = StarveMark - 3000;
    for (int page = 0; page < L1MissPerTlb; page++) begin
      issue(0, plain_job(CtxSv39, small_page(80 + page), ACC_LOAD, PRIV_S));
    end
    issue(0, plain_job(CtxSv39, small_page(80 + L1MissPerTlb), ACC_LOAD, PRIV_S));
    parked_tag = int'(port_queue[0][$].req.tag);
    while (!outstanding.exists(parked_tag)) tick();
    sent = outstanding[parked_tag].accepted;
    raised = -1;
    while (in_flight() != 0 && cycle - sent < 2 * StarveMark) begin
      if (starving && raised < 0) raised = cycle;
      tick();
    end
    answered = cycle;
    $display("tb_l1:   parked miss accepted at %0d, starving from %0d, all answered at %0d", sent,
             raised, answered);
    expect_true(in_flight() == 0, "parked miss answered");
    expect_true(raised >= sent + StarveMark - 8 && raised <= sent + StarveMark + 8,
                "starving raised one threshold after the parked miss was accepted");
    expect_true(answered > raised, "starving raised before the parked miss is answered");
    repeat (4) tick();
    expect_true(!starving, "starving dropped once the parked miss is answered");

    // Hold a miss one short of its mark while the controller publishes a hold
    $display("tb_l1:   a miss that reaches its mark during a hold");
    do_reset(2);
    va = small_page(94);
    slice_min_delay = StarveMark + 3000;
    slice_max_delay = StarveMark + 3000;
    issue(0, plain_job(CtxSv39, va, ACC_LOAD, PRIV_S));
    wait_walk(vpn_t'(va >> 12));
    sent = cycle;
    raised = -1;
    while (cycle - sent < StarveMark - 500) tick();
    starve_hold = 1'b1;
    while (cycle - sent < StarveMark + 1000) begin
      if (starving && raised < 0) raised = cycle;
      tick();
    end
    expect_true(raised < 0, "starving stays low while the hold is published");
    starve_hold = 1'b0;
    sent = cycle;
    while (in_flight() != 0 && cycle - sent < 4000) begin
      if (starving && raised < 0) raised = cycle;
      tick();
    end
    answered = cycle;
    $display("tb_l1:   hold released at %0d, starving from %0d, answered at %0d", sent, raised,
             answered);
    expect_true(raised >= sent && raised <= sent + 8, "starving raised as the hold falls");
    expect_true(answered > raised, "starving raised before the held miss is answered");
    repeat (4) tick();
    expect_true(!starving, "starving dropped once the held miss is answered");
    slice_normal();
    drain("starving");
    report("starving", errors);
  endtask

  // Supervisor page that takes stores, D clear, for the store class tests
  task automatic clean_store_page(int index);
    l1_world next;
    int leaf;
    inv_t op;
    next = remap();
    leaf = small_leaf(index);
    next.vs[CtxSv39][leaf].r = 1;
    next.vs[CtxSv39][leaf].w = 1;
    next.vs[CtxSv39][leaf].d = 0;
    next.vs[CtxSv39][leaf].u = 0;
    next.vs[CtxSv39][leaf].walk_fault = FAULT_NONE;
    next.vs[CtxSv39][leaf].leaf_fault = FAULT_NONE;
    op = make_op(INV_SFENCE_VMA, 1);
    run_op(op, 0);
  endtask

  // Walks a page needs for a store that the leaf refuses followed by one that it allows
  function automatic int store_walks_needed(job_t refused, job_t allowed);
    xlate_t t;
    bit refused_ok;
    bit allowed_ok;
    t = world().translate(refused.ctx, refused.req.vaddr);
    refused_ok = world().vs_permits(t, world().regime_of(refused.ctx), ACC_STORE, 0, refused.mode);
    allowed_ok = world().vs_permits(t, world().regime_of(allowed.ctx), ACC_STORE, 0, allowed.mode);
    return (allowed_ok && !refused_ok) ? 2 : 1;
  endfunction

  function automatic int page_misses_since(int first, longint unsigned key);
    int count;
    count = 0;
    for (int index = first; index < sent_log.size(); index++) begin
      if (page_key(ctx_id_of(sent_log[index].miss.ctx), sent_log[index].miss.vpn) == key) count++;
    end
    return count;
  endfunction

  // Release every walk held for a page
  function automatic void release_walks(vpn_t vpn);
    foreach (walks[index]) if (walks[index].vpn == vpn) walks[index].ready_at = cycle;
  endfunction

  // Keep a refused store queued on a port for some cycles
  task automatic stream_store(int port, job_t job, int cycles);
    repeat (cycles) begin
      if (port_queue[port].size() < 2) issue(port, job);
      tick();
    end
  endtask

  // Refused store, then an allowed store on the same page while its miss is out
  task automatic test_store_priv();
    int errors;
    int first;
    int expected;
    int held;
    int tag;
    longint start;
    longint unsigned va;
    longint unsigned key;
    job_t refused;
    job_t allowed;
    popped_fill_t last_fill;
    errors = error_count;
    $display("tb_l1: store_priv");
    do_reset(2);
    tick();
    va = small_page(94);
    key = key_of(CtxSv39, va);
    clean_store_page(94);
    refused = plain_job(CtxSv39, va, ACC_STORE, PRIV_U);
    allowed = plain_job(CtxSv39, va + 8, ACC_STORE, PRIV_S);
    expected = store_walks_needed(refused, allowed);

    // Hold the walks until both misses are out or the wait runs out
    slice_min_delay = 1000;
    slice_max_delay = 1000;
    take_percent = 100;
    first = sent_log.size();
    issue(0, refused);
    wait_walk(vpn_t'(va >> 12));
    issue(1, allowed);
    tag = int'(port_queue[1][0].req.tag);
    answer_cycle.delete(tag);
    start = cycle;
    while (page_misses_since(first, key) < expected && cycle - start < 60) tick();
    held = page_misses_since(first, key);
    $display("tb_l1:   %0d misses before any fill, %0d expected", held, expected);
    expect_true(held == expected, "the allowed store waited on the refused store's walk");

    // Let the walks finish and check the answer of the allowed store
    slice_min_delay = 2;
    slice_max_delay = 4;
    release_walks(vpn_t'(va >> 12));
    drain("store_priv");
    expect_true(page_misses_since(first, key) == expected,
                $sformatf("%0d walks for the page, expected %0d", page_misses_since(first, key),
                          expected));
    expect_true(answer_cycle.exists(tag), "allowed store not answered");
    last_fill.at = -1;
    foreach (fill_log[index]) begin
      if (fill_log[index].page == key && answer_cycle.exists(tag) &&
          fill_log[index].at < answer_cycle[tag]) begin
        last_fill = fill_log[index];
      end
    end
    expect_true(last_fill.at >= 0 && last_fill.dirty, "allowed store answered without D set");
    expect_true(world().vs[CtxSv39][small_leaf(94)].d, "no walk set D for the allowed store");
    slice_normal();
    report("store_priv", errors);
  endtask

  // Refused stores keep coming while the allowed store waits. Each round finishes the refused
  // store's walk, fences the page as that fill lands so that the refused stores miss again
  // while the allowed store replays, and then finishes the other walks of the page.
  localparam int StoreRounds = 6;
  localparam int StoreRoundLoads = 8;

  function automatic bit refused_walk(walk_t walk, job_t refused);
    return walk.store && walk.mode.priv == refused.mode.priv && walk.mode.sum == refused.mode.sum &&
        walk.mode.vs_sum == refused.mode.vs_sum;
  endfunction

  task automatic release_round(vpn_t vpn, job_t refused, bit refused_class, output int released);
    bit held;
    released = 0;
    foreach (walks[index]) begin
      if (walks[index].vpn == vpn && refused_walk(walks[index], refused) == refused_class) begin
        walks[index].ready_at = cycle;
        released++;
      end
    end
    do begin
      held = 0;
      foreach (walks[index]) begin
        if (walks[index].vpn == vpn && refused_walk(walks[index], refused) == refused_class) begin
          held = 1;
        end
      end
      if (held) tick();
    end while (held);
  endtask

  task automatic test_store_priv_rounds();
    int errors;
    int tag;
    int fills;
    int released;
    int clean_fills;
    longint start;
    longint unsigned va;
    longint unsigned key;
    job_t refused;
    job_t allowed;
    inv_t op;
    errors = error_count;
    $display("tb_l1: store_priv_rounds");
    do_reset(2);
    tick();
    va = small_page(95);
    key = key_of(CtxSv39, va);
    clean_store_page(95);
    refused = plain_job(CtxSv39, va, ACC_STORE, PRIV_U);
    allowed = plain_job(CtxSv39, va + 8, ACC_STORE, PRIV_S);
    op = make_op(INV_SFENCE_VMA, 0);
    op.addr_valid = 1;
    op.vpn = vpn_t'(va >> 12);
    op.asid_valid = 1;
    op.asid = world().base_ctx[CtxSv39].satp_asid;
    slice_min_delay = 1000;
    slice_max_delay = 1000;
    take_percent = 100;
    issue(0, refused);
    wait_walk(vpn_t'(va >> 12));
    issue(1, allowed);
    tag = int'(port_queue[1][0].req.tag);
    answer_cycle.delete(tag);
    start = cycle;
    wait_cycles(8);

    for (int round = 1; round <= StoreRounds; round++) begin
      // Queue loads on the allowed store's port, so that its replay comes late
      for (int load = 0; load < StoreRoundLoads; load++) begin
        issue(1, plain_job(CtxSv39, va + 64'(16 * (load + 1)), ACC_LOAD, PRIV_S));
      end
      while (port_queue[1].size() != 0) tick();
      wait_cycles(4);

      // Finish the refused store's walk and fence the page as its fill lands
      fills = fill_log.size();
      release_round(vpn_t'(va >> 12), refused, 1, released);
      while (released != 0 && fill_log.size() == fills) tick();
      fork
        run_op(op, 0);
        stream_store(0, refused, 40);
      join

      // Finish the other walks of the page, then let their waiters replay
      release_round(vpn_t'(va >> 12), refused, 0, released);
      wait_cycles(16);
      $display("tb_l1:   round %0d, allowed store %s", round,
               answer_cycle.exists(tag) ? "answered" : "waiting");
      if (answer_cycle.exists(tag)) break;
    end
    slice_min_delay = 2;
    slice_max_delay = 4;
    release_walks(vpn_t'(va >> 12));
    drain("store_priv_rounds");

    // Count the fills with D clear that reached the page while the allowed store waited
    clean_fills = 0;
    foreach (fill_log[index]) begin
      if (fill_log[index].page == key && !fill_log[index].dirty && fill_log[index].at > start &&
          answer_cycle.exists(tag) && fill_log[index].at < answer_cycle[tag]) begin
        clean_fills++;
      end
    end
    $display("tb_l1:   allowed store waited through %0d fills with D clear", clean_fills);
    expect_true(answer_cycle.exists(tag), "allowed store not answered");
    expect_true(clean_fills <= 1, $sformatf("allowed store answered after %0d extra rounds",
                                            clean_fills));
    expect_true(world().vs[CtxSv39][small_leaf(95)].d, "no walk set D for the allowed store");
    slice_normal();
    report("store_priv_rounds", errors);
  endtask

  initial begin
    string only;
    rst_n = 1'b0;
    ctrl = '0;
    inv_valid = 1'b0;
    inv = '0;
    epoch = '0;
    for (int port = 0; port < DtlbLookupPorts; port++) begin
      dtlb_req_valid[port] = 1'b0;
      dtlb_req[port] = '0;
    end
    itlb_req_valid[0] = 1'b0;
    itlb_req[0] = '0;
    for (int slice = 0; slice < Slices; slice++) begin
      miss_ready[slice] = 1'b0;
      fill_valid[slice] = 1'b0;
      fill[slice] = '0;
    end
    error_count = 0;
    if (!$value$plusargs("TEST=%s", only)) only = "all";
    $display("tb_l1: %0d slices, %0d DTLB entries, %0d waiting requests, test %s", Slices,
             Cfg.DtlbEntries, Cfg.RespWaitEntries, only);
    build_world();
    slice_normal();
    do_reset(3);
    tick();

    if (only == "all" || only == "reset_first_cycle") test_reset_first_cycle();
    if (only == "all" || only == "hit_latency") test_hit_latency();
    if (only == "all" || only == "merge") test_merge();
    if (only == "all" || only == "miss_exhaust") test_miss_exhaust();
    if (only == "all" || only == "plru") test_plru();
    if (only == "all" || only == "r2_stale_fill") test_r2_stale_fill();
    if (only == "all" || only == "r5_load_store") test_r5_load_store();
    if (only == "all" || only == "inv_kinds") test_inv_kinds();
    if (only == "all" || only == "copy_stale") test_copy_stale();
    if (only == "all" || only == "copy_stale_refill") test_copy_stale_refill();
    if (only == "all" || only == "miss_loop") test_miss_loop();
    if (only == "all" || only == "fill_meet") test_fill_meet();
    if (only == "all" || only == "walk_required") test_walk_required();
    if (only == "all" || only == "fault_fill") test_fault_fill();
    if (only == "all" || only == "leaf_512g") test_leaf_512g();
    if (only == "all" || only == "starving") test_starving();
    if (only == "all" || only == "store_priv") test_store_priv();
    if (only == "all" || only == "store_priv_rounds") test_store_priv_rounds();
    if (only == "all" || only == "random_small") test_random("random_small", `L1_TB_JOBS, 12);
    if (only == "all" || only == "random_wide") test_random("random_wide", `L1_TB_JOBS, 200);
    if (only == "all" || only == "reset_mid_traffic") test_reset_mid_traffic();

    $display("tb_l1: %0d lookups answered, %0d misses sent, %0d hit and %0d miss events",
             answered_count, miss_count, hit_events, miss_events);
    if (error_count == 0) begin
      $display("PASS tb_l1");
    end else begin
      $display("FAIL tb_l1 (%0d errors)", error_count);
      $fatal(1, "tb_l1 failed");
    end
    $finish;
  end
