// L2 slice tests

// Leaves of a pool and size
function automatic tb_leaf leaf_of(int pool, page_size_e size, int nth);
  int seen;
  seen = 0;
  foreach (world.leaves[index]) begin
    if (world.leaves[index].pool == pool && world.leaves[index].leaf_size == size &&
          !world.leaves[index].fault) begin
      if (seen == nth) return world.leaves[index];
      seen++;
    end
  end
  $display("FAIL: no leaf %0d of pool %0d", nth, pool);
  $fatal(1, "leaf");
  return null;
endfunction

task automatic wait_walks(int count, int limit);
  longint start;
  start = cycle;
  while (walk_requests < count && cycle - start < longint'(limit)) clocks(1);
endtask

// Unloaded latency, hits, stores with D clear, faults
task automatic test_smoke();
  tb_leaf leaf;
  tb_leaf bad;
  vpn_t   page;
  longint start;
  pop_rate = 1000;
  walk_ready_rate = 1000;
  leaf = leaf_of(PoolAsid1, SIZE_4K, 0);
  page = leaf.base;
  leaf.vs_d = 1'b0;

  $display("smoke: walk and install page %h", page);
  install(0, CtxSingleA, page);
  if (walk_requests != 1) fail($sformatf("expected one walk, saw %0d", walk_requests));

  $display("smoke: unloaded hit from another core");
  clocks(4);
  latencies.delete();
  install(1 % Cores, CtxSingleA, page);
  if (walk_requests != 1) fail("hit went to the walker");
  if (latencies.size() != 1 || latencies[0] != longint'(UnloadedLatency)) begin
    fail($sformatf("unloaded latency %0d, expected %0d", latencies[0], UnloadedLatency));
  end
  $display("smoke: unloaded latency %0d cycles from the request link to the L1 buffer",
           latencies[0]);

  $display("smoke: store to a page with D clear walks again");
  void'(start_miss(2 % Cores, CtxSingleA, page, ACC_STORE, 1'b0));
  start = cycle;
  while (outstanding() != 0 && cycle - start < 2000) clocks(1);
  if (walk_requests != 2) fail($sformatf("store with D clear: %0d walks", walk_requests));
  install(3 % Cores, CtxSingleA, page);
  void'(start_miss(0, CtxSingleA, page, ACC_STORE, 1'b0));
  start = cycle;
  while (outstanding() != 0 && cycle - start < 2000) clocks(1);
  if (walk_requests != 2) fail("store to the dirty entry was not a hit");

  $display("smoke: faults answer every time and are never cached");
  bad = world.leaves[4];
  if (!bad.fault) fail("leaf 4 should fault");
  install(0, CtxSingleA, bad.base);
  install(1 % Cores, CtxSingleA, bad.base);
  if (walk_requests != 4) fail($sformatf("fault was cached, %0d walks", walk_requests));

  $display("smoke: superpage and 64 KiB pieces");
  leaf = leaf_of(PoolAsid1, SIZE_2M, 0);
  install(0, CtxSingleA, leaf.base + 3);
  install(1 % Cores, CtxSingleA, leaf.base + 7);
  leaf = leaf_of(PoolAsid1, SIZE_1G, 0);
  install(0, CtxSingleA, leaf.base + 5);
  install(1 % Cores, CtxSingleA, leaf.base + 52'h201);
  leaf = leaf_of(PoolAsid1, SIZE_64K, 0);
  install(0, CtxSingleA, leaf.base + 2);
  install(1 % Cores, CtxSingleA, leaf.base + 2);
  install(0, CtxSingleA, leaf.base + 3);
  leaf = leaf_of(PoolBare, SIZE_2M, 0);
  install(0, CtxBare, leaf.base + 9);
  install(1 % Cores, CtxBare, leaf.base + 9);
  drain("smoke");
endtask

// Random traffic against the reference, with invalidations of every kind
task automatic run_phase(string name, int cycles);
  longint start;
  start = cycle;
  generate_misses = 1'b1;
  clocks(cycles);
  drain(name);
  $display("%s: %0d answers, %0d drops, %0d walks, %0d operations after %0d cycles", name,
           answered, dropped, walks_seen, ops_done, cycle - start);
endtask

// Entries of one core match every core once IDs are shared, so flush on a change
task automatic set_shared_ids(bit shared);
  inv_t op;
  ctrl.shared_ids = shared;
  op = '0;
  op.op = INV_TAG_POLICY;
  op.hpa_last = '1;
  queue_op(op);
  drain("shared-ID change");
endtask

task automatic test_random();
  op_rate = 40;
  $display("random: shared IDs, Svadu, light load");
  run_phase("random shared", 6000);

  set_shared_ids(1'b0);
  new_rate = 600;
  $display("random: private IDs, heavy load");
  run_phase("random private", 6000);

  set_shared_ids(1'b1);
  adue = 1'b0;
  store_rate = 40;
  op_rate = 80;
  $display("random: Svade, many stores and operations");
  run_phase("random svade", 6000);

  adue = 1'b1;
  walk_required_rate = 40;
  hot_leaves = 50;
  world.hot = '{0, 7, 9, 11, 17, 30, 41};
  op_rate = 150;
  walk_min = 2;
  walk_max = 12;
  $display("random: walk-required misses, hot leaves, short walks, frequent operations");
  run_phase("random hot", 8000);

  walk_required_rate = 5;
  hot_leaves = 0;
  op_rate = 200;
  walk_min = 200;
  walk_max = 500;
  refresh_mode = 0;
  $display("random: long walks that keep their epoch while operations pass");
  run_phase("random old", 6000);
  refresh_mode = -1;
endtask

// Misses of every core merge into one walk
task automatic test_merge();
  tb_leaf leaf;
  vpn_t   page;
  leaf = leaf_of(PoolVmA, SIZE_4K, 1);
  page = leaf.base;
  leaf.vs_d = 1'b0;
  hold_walks = 1'b1;

  $display("merge: every core loads one page in the same cycle");
  for (int core = 0; core < Cores; core++) void'(start_miss(core, CtxTwoA, page, ACC_LOAD, 0));
  clocks(40);
  if (walk_requests != 1) fail($sformatf("loads merged into %0d walks", walk_requests));

  $display("merge: a store needs a walk of its own, later loads and stores merge");
  void'(start_miss(0, CtxTwoA, page, ACC_STORE, 0));
  clocks(20);
  void'(start_miss(Cores - 1, CtxTwoA, page, ACC_AMO, 0));
  void'(start_miss(Cores / 2, CtxTwoA, page, ACC_FETCH, 0));
  clocks(40);
  if (walk_requests != 2) fail($sformatf("store walks: %0d walks", walk_requests));
  hold_walks = 1'b0;
  drain("merge shared");

  $display("merge: private IDs keep cores apart");
  ctrl.shared_ids = 1'b0;
  leaf = leaf_of(PoolVmA, SIZE_4K, 2);
  hold_walks = 1'b1;
  walk_requests = 0;
  for (int core = 0; core < Cores; core++) begin
    void'(start_miss(core, CtxTwoA, leaf.base, ACC_LOAD, 0));
    void'(start_miss(core, CtxTwoA, leaf.base, ACC_FETCH, 0));
  end
  clocks(60);
  if (walk_requests != Cores) fail($sformatf("private IDs: %0d walks", walk_requests));
  hold_walks = 1'b0;
  drain("merge private");
  set_shared_ids(1'b1);

  $display("merge: two misses for one page two cycles apart, then back to back");
  leaf = leaf_of(PoolAsid2, SIZE_4K, 3);
  walk_requests = 0;
  hold_walks = 1'b1;
  void'(start_miss(0, CtxSingleB, leaf.base, ACC_LOAD, 0));
  clocks(2);
  void'(start_miss(1 % Cores, CtxSingleB, leaf.base, ACC_LOAD, 0));
  leaf = leaf_of(PoolAsid2, SIZE_4K, 2);
  clocks(1);
  for (int core = 0; core < Cores; core++)
    void'(start_miss(core, CtxSingleB, leaf.base, ACC_STORE, 0));
  clocks(40);
  if (walk_requests != 2) fail($sformatf("back to back: %0d walks", walk_requests));
  hold_walks = 1'b0;
  drain("merge timing");
endtask

// Parking when every miss entry is busy, hits meanwhile
task automatic test_park();
  tb_leaf leaf;
  int pages;
  int total;
  longint start;
  longint hits_before;
  $display("park: install resident pages");
  for (int nth = 0; nth < 4; nth++) install(0, CtxSingleA, leaf_of(PoolAsid1, SIZE_4K, nth).base);
  leaf = leaf_of(PoolAsid2, SIZE_2M, 1);
  if (leaf.piece(leaf.version) != SIZE_4K) fail("park needs a leaf cached in 4 KiB pieces");
  walk_requests = 0;
  hold_walks = 1'b1;

  $display("park: fill every miss entry and park more");
  total = Cfg.SliceMissEntries + 6;
  if (total > Cores * (MissIds - 1)) total = Cores * (MissIds - 1);
  for (pages = 0; pages < total; pages++) begin
    access_e access;
    access = (pages / Cores) < DtlbIds ? ACC_LOAD : ACC_FETCH;
    void'(start_miss(pages % Cores, CtxSingleB, leaf.base + vpn_t'(pages), access, 0));
  end
  clocks(60);
  if (walk_requests != (total < Cfg.SliceMissEntries ? total : Cfg.SliceMissEntries)) begin
    fail($sformatf("%0d walks for %0d misses", walk_requests, total));
  end
  $display("park: %0d misses parked", dut.u_miss.park_count_q);

  $display("park: hits are answered while misses are parked");
  hits_before = hits_seen;
  begin
    int started;
    started = 0;
    for (int core = 0; core < Cores; core++) begin
      started +=
          start_miss(core, CtxSingleA, leaf_of(PoolAsid1, SIZE_4K, core % 4).base, ACC_FETCH, 0);
    end
    start = cycle;
    while (hits_seen - hits_before < longint'(started) && cycle - start < 400) clocks(1);
    if (started == 0 || hits_seen - hits_before < longint'(started)) begin
      fail("hits did not flow beside parked misses");
    end
    if (total > Cfg.SliceMissEntries && walk_requests != Cfg.SliceMissEntries) begin
      fail("parked misses walked early");
    end
  end

  $display("park: release the walks one at a time");
  for (int round = 0; round < pages; round++) begin
    hold_walks = 1'b0;
    clocks(1);
    hold_walks = 1'b1;
    clocks(20);
  end
  hold_walks = 1'b0;
  drain("park");
  if (walk_requests != pages) fail($sformatf("%0d pages took %0d walks", pages, walk_requests));
endtask

// Fill links and walk port stalled for long stretches
task automatic test_credit();
  op_rate = 30;
  new_rate = 500;
  generate_misses = 1'b1;
  for (int round = 0; round < 12; round++) begin
    int core;
    core = $urandom_range(Cores - 1);
    $display("credit: round %0d, core %0d stops popping, walk port slow", round, core);
    hold_pop[core] = 1'b1;
    walk_ready_rate = round % 2 == 0 ? 50 : 800;
    pop_rate = round % 3 == 0 ? 200 : 900;
    clocks(500);
    hold_pop[core] = 1'b0;
    clocks(300);
  end
  drain("credit");
endtask

// Reset in mid-traffic, then a lookup in the first cycle
task automatic test_reset();
  tb_leaf leaf;
  op_rate = 60;
  leaf = leaf_of(PoolAsid1, SIZE_4K, 0);
  for (int round = 0; round < 10; round++) begin
    int length;
    generate_misses = 1'b1;
    clocks($urandom_range(50, 900));
    length = $urandom_range(1, 4);
    $display("reset: round %0d at cycle %0d for %0d cycles", round, cycle, length);
    repeat ($urandom_range(1, 4)) #1;
    rst_n = 1'b0;
    drive_idle();
    generate_misses = 1'b0;
    clocks(length);
    models_reset();

    // Put a miss at the head of core 0's link for the first cycle
    void'(start_miss(0, CtxSingleA, leaf.base, ACC_LOAD, 0));
    void'(send_queue[0].pop_front());
    l1[0][0].queued  = 1'b0;
    l1[0][0].link_at = cycle;
    req_buffer[0].push_back(l1[0][0].req);
    req_credit[0]--;
    req_valid[0] = 1'b1;
    req[0] = l1[0][0].req;
    drive_req_valid[0] = 1'b1;
    drive_req[0] = l1[0][0].req;
    for (int core = 0; core < Cores; core++) begin
      fill_ready[core] = 1'b1;
      drive_fill_ready[core] = 1'b1;
    end
    first_cycle_check = 1'b1;
    rst_n = 1'b1;
    clocks(2);
    if (first_cycle_check) fail("first cycle after reset not checked");
  end
  drain("reset");
endtask

// One lookup per cycle, with every core and with one
task automatic measure(string name, int cycles, output real rate, output longint median);
  longint pops_start;
  longint sorted[$];
  generate_misses = 1'b1;
  clocks(200);
  pops_start = pops_seen;
  latencies.delete();
  clocks(cycles);
  rate   = real'(pops_seen - pops_start) / real'(cycles);
  sorted = latencies;
  sorted.sort();
  median = sorted.size() != 0 ? sorted[sorted.size()/2] : 0;
  drain(name);
  $display("%s: %0.3f lookups per cycle, median latency %0d cycles", name, rate, median);
endtask

task automatic test_throughput();
  real rate;
  longint median;
  $display("throughput: install the working set");
  install(0, CtxSingleA, leaf_of(PoolAsid1, SIZE_4K, 0).base);
  install(0, CtxSingleA, leaf_of(PoolAsid1, SIZE_4K, 1).base);
  install(0, CtxSingleA, leaf_of(PoolAsid1, SIZE_2M, 0).base);
  install(0, CtxSingleA, leaf_of(PoolAsid1, SIZE_1G, 0).base);
  world.hot.delete();
  world.hot.push_back(leaf_of(PoolAsid1, SIZE_4K, 0).id);
  world.hot.push_back(leaf_of(PoolAsid1, SIZE_4K, 1).id);
  world.hot.push_back(leaf_of(PoolAsid1, SIZE_2M, 0).id);
  world.hot.push_back(leaf_of(PoolAsid1, SIZE_1G, 0).id);
  hot_leaves = 100;
  ctx_choice = CtxSingleA;
  store_rate = 0;
  walk_required_rate = 0;
  new_rate = 1000;
  pop_rate = 1000;
  any_tlb = 1'b1;
  measure("throughput all cores", 3000, rate, median);
  if (rate < 0.97) fail($sformatf("slice accepted %0.3f lookups per cycle", rate));

  $display("throughput: sweep of a 1 GiB tag-policy range under the same load");
  measure_operation(tag_op(ppn_t'(2) << 40, ppn_t'(1) << 18), rate);
  if (ack_latency > 400 || rate < 0.5) begin
    fail($sformatf("sweep took %0d cycles with %0.3f lookups per cycle", ack_latency, rate));
  end
  begin
    inv_t op;
    op = '0;
    op.op = INV_SFENCE_VMA;
    op.addr_valid = 1'b1;
    op.vpn = leaf_of(PoolAsid2, SIZE_4K, 0).base;
    $display("throughput: single-page SFENCE.VMA under the same load");
    measure_operation(op, rate);
    if (ack_latency > 8) fail($sformatf("single-page operation took %0d cycles", ack_latency));
  end
  drain("throughput operations");

  for (int core = 1; core < Cores; core++) active_core[core] = 1'b0;
  measure("throughput one core", 3000, rate, median);
  if (rate < 0.97) fail($sformatf("one core reached %0.3f lookups per cycle", rate));
endtask

function automatic inv_t tag_op(ppn_t first, ppn_t pages);
  inv_t op;
  op = '0;
  op.op = INV_TAG_POLICY;
  op.hpa_first = first;
  op.hpa_last = first + pages - 1'b1;
  return op;
endfunction

// Acknowledgment time of one operation and the lookup rate meanwhile
task automatic measure_operation(inv_t op, output real rate);
  longint pops_start;
  longint start;
  generate_misses = 1'b1;
  clocks(200);
  while (op_active || op_gap != 0) clocks(1);
  queue_op(op);
  while (!op_active) clocks(1);
  start = cycle;
  pops_start = pops_seen;
  while (op_active) clocks(1);
  rate = real'(pops_seen - pops_start) / real'(cycle - start);
  $display("  acknowledged after %0d cycles, %0.3f lookups per cycle meanwhile", ack_latency, rate);
endtask

// Fill and lookups racing every invalidation kind at every position
typedef struct {
  string name;
  int pool;
  page_size_e size;
  int kind;
  int victim_pool;
  page_size_e victim_size;
  int victim_kind;
  int victim_delta;
  bit spread;
} race_t;

function automatic inv_t race_op(string name, tb_leaf leaf, tb_leaf victim);
  inv_t op;
  ppn_t first;
  ppn_t last;
  op = '0;
  op.global_op = 1'b1;
  op.vpn = leaf.base;
  op.asid = leaf.asid;
  op.vmid = leaf.vmid;
  op.hpa_first = leaf.ppn_of(leaf.base, leaf.version);
  op.hpa_last = op.hpa_first + ppn_t'(leaf.pages()) - 1'b1;
  if (victim != null) begin
    first = victim.ppn_of(victim.base, victim.version);
    last  = first + ppn_t'(victim.pages()) - 1'b1;
    if (first < op.hpa_first) op.hpa_first = first;
    if (last > op.hpa_last) op.hpa_last = last;
  end
  case (name)
    "sfence_addr": begin
      op.op = INV_SFENCE_VMA;
      op.addr_valid = 1'b1;
      op.asid_valid = 1'b1;
    end
    "sfence_asid": begin
      op.op = INV_SFENCE_VMA;
      op.asid_valid = 1'b1;
    end
    "sfence_all": op.op = INV_SFENCE_VMA;
    "vvma_addr": begin
      op.op = INV_HFENCE_VVMA;
      op.vmid_valid = 1'b1;
      op.addr_valid = 1'b1;
    end
    "vvma_asid": begin
      op.op = INV_HFENCE_VVMA;
      op.vmid_valid = 1'b1;
      op.asid_valid = 1'b1;
    end
    "gvma_addr": begin
      op.op = INV_HFENCE_GVMA;
      op.vmid_valid = 1'b1;
      op.addr_valid = 1'b1;
      op.vpn = leaf.gpa_base;
    end
    "gvma_vmid": begin
      op.op = INV_HFENCE_GVMA;
      op.vmid_valid = 1'b1;
    end
    "gvma_all":   op.op = INV_HFENCE_GVMA;
    "tag_range":  op.op = INV_TAG_POLICY;
    default: begin
      op.op = INV_TAG_POLICY;
      op.hpa_first = '0;
      op.hpa_last = '1;
    end
  endcase
  return op;
endfunction

function automatic tb_leaf spread_leaf(int pool, int nth);
  return leaf_of(pool, SIZE_4K, 4 + nth % SpreadLeaves);
endfunction

// Offsets count from the first cycle of the operation: the fill is presented, and the
// racing lookup enters S1, that many cycles later
task automatic race_once(race_t race, int offset, int lookup_offset);
  tb_leaf leaf;
  tb_leaf victim;
  vpn_t page;
  vpn_t victim_page;
  int victim_kind;
  op_item_t item;
  longint start;
  int first;
  int last;
  leaf = race.spread ? spread_leaf(race.pool, offset + 4) : leaf_of(race.pool, race.size, 0);
  page = leaf.base + (race.size == SIZE_4K ? 0 : 3);
  victim = null;
  victim_kind = race.victim_kind;
  if (race.victim_delta != 0) begin
    victim = leaf;
    victim_page = page + vpn_t'(race.victim_delta);
    victim_kind = race.kind;
  end else if (race.victim_pool >= 0) begin
    victim = race.spread ? spread_leaf(race.victim_pool, offset + 12) :
        leaf_of(race.victim_pool, race.victim_size, 1);
    victim_page = victim.base;
  end

  // Old translations resident, and a walk of the page finished but held back
  install(0, race.kind, page);
  if (victim != null) install(0, victim_kind, victim_page);
  hold_walks = 1'b1;
  void'(start_miss(1 % Cores, race.kind, page, ACC_FETCH, 1'b1));
  start = cycle;
  while (walks.size() == 0 && cycle - start < 200) clocks(1);
  if (walks.size() == 0) fail("race walk not sent");
  while (!(walks[0].has_read && walks[0].done_at <= cycle)) clocks(1);
  while (op_active || op_gap != 0) clocks(1);

  // The change, its operation, the fill and the lookup, each at its offset
  item.op = race_op(race.name, leaf, race.victim_delta == 0 ? victim : null);
  item.leaf_id = leaf.id;
  item.version = leaf.version;
  first = offset < lookup_offset ? offset : lookup_offset;
  if (first > 0) first = 0;
  last = offset > lookup_offset ? offset : lookup_offset;
  for (int step = first; step <= last + 6; step++) begin
    if (step == 0) begin
      leaf.version++;
      op_queue.push_back(item);
    end
    if (step == offset) hold_walks = 1'b0;
    if (step == lookup_offset) void'(start_miss(2 % Cores, race.kind, page, ACC_LOAD, 0));
    clocks(1);
  end
  hold_walks = 1'b0;
  drain("race");

  // Only the new translation after the acknowledgment, and nothing covered left
  void'(start_miss(3 % Cores, race.kind, page, ACC_LOAD, 0));
  if (victim != null) void'(start_miss(4 % Cores, victim_kind, victim_page, ACC_LOAD, 0));
  drain("race after");
endtask

task automatic test_inv_race();
  race_t races[$];
  races.push_back('{"sfence_addr", PoolAsid1, SIZE_4K, CtxSingleA, -1, SIZE_4K, 0, 0, 0});
  races.push_back('{"sfence_addr", PoolAsid1, SIZE_2M, CtxSingleA, -1, SIZE_4K, 0, 300, 0});
  races.push_back('{"sfence_all", PoolAsid1, SIZE_64K, CtxSingleA, PoolAsid1, SIZE_4K, CtxSingleA,
                  0, 0});
  races.push_back('{"vvma_addr", PoolVmA, SIZE_4K, CtxTwoA, -1, SIZE_4K, 0, 0, 0});
  races.push_back('{"vvma_addr", PoolVmA, SIZE_1G, CtxTwoA, -1, SIZE_4K, 0, 'h1001, 0});
  races.push_back('{"vvma_addr", PoolVmA, SIZE_64K, CtxTwoA, -1, SIZE_4K, 0, 7, 0});
  races.push_back('{"gvma_addr", PoolVmA, SIZE_4K, CtxTwoA, -1, SIZE_4K, 0, 0, 0});
  races.push_back('{"gvma_addr", PoolGuest, SIZE_2M, CtxGOnly, -1, SIZE_4K, 0, 200, 0});
  races.push_back('{"gvma_vmid", PoolGuest, SIZE_2M, CtxGOnly, PoolGuest, SIZE_4K, CtxGOnly, 0, 0});
  races.push_back('{"gvma_all", PoolVmB, SIZE_64K, CtxTwoB, PoolVmA, SIZE_64K, CtxTwoA, 0, 0});
  races.push_back('{"tag_full", PoolBare, SIZE_4K, CtxBare, PoolAsid1, SIZE_2M, CtxSingleA, 0, 0});
  races.push_back('{"sfence_asid", PoolAsid1, SIZE_4K, CtxSingleA, PoolAsid1, SIZE_4K, CtxSingleA,
                  0, 1});
  races.push_back('{"vvma_asid", PoolVmA, SIZE_4K, CtxTwoA, PoolVmA, SIZE_4K, CtxTwoA, 0, 1});
  races.push_back('{"tag_range", PoolAsid2, SIZE_4K, CtxSingleB, PoolAsid2, SIZE_4K, CtxSingleB, 0,
                  1});
  pop_rate = 1000;
  walk_ready_rate = 1000;
  walk_min = 2;
  walk_max = 4;
  refresh_mode = 0;
  foreach (races[index]) begin
    int last;
    last = races[index].spread ? Cfg.L2Sets + 12 : 14;
    $display("inv_race: %s over a %s leaf, fill offsets -4 to %0d", races[index].name,
             races[index].size.name(), last);
    for (int offset = -4; offset <= last; offset++) begin
      race_once(races[index], offset, (offset + 40) % 11 - 5);
    end
    $display("inv_race: %s done, %0d answers, %0d drops, longest acknowledgment %0d cycles",
             races[index].name, answered, dropped, max_ack_latency);
  end
  for (int later = 3; later <= 6; later++) race_window(later);
endtask

// A fill held while its covering operation and then others complete
task automatic race_window(int later);
  tb_leaf leaf;
  longint start;
  leaf = leaf_of(PoolAsid1, SIZE_4K, 1);
  $display("inv_race: fill after its covering operation and %0d more", later);
  install(0, CtxSingleA, leaf.base);
  hold_walks = 1'b1;
  void'(start_miss(1 % Cores, CtxSingleA, leaf.base, ACC_FETCH, 1'b1));
  start = cycle;
  while (walks.size() == 0 && cycle - start < 200) clocks(1);
  if (walks.size() == 0) fail("window walk not sent");
  while (!(walks[0].has_read && walks[0].done_at <= cycle)) clocks(1);
  queue_change(leaf);
  for (int count = 0; count < later; count++) queue_op(tag_op(ppn_t'(3) << 40, ppn_t'(16)));
  while (op_queue.size() != 0 || op_active) clocks(1);
  hold_walks = 1'b0;
  drain("window");
  void'(start_miss(2 % Cores, CtxSingleA, leaf.base, ACC_LOAD, 0));
  drain("window after");
endtask

// Misses of one core that the slice took and the L1 has not popped an answer for
function automatic int accepted_unanswered(int core);
  int count;
  count = -req_buffer[core].size();
  for (int id = 0; id < MissIds; id++) count += l1[core][id].busy && !l1[core][id].queued;
  return count;
endfunction

// A stalled fill link keeps its whole reservation while the other cores run
task automatic test_link_space();
  real rate;
  longint pops_start;
  $display("link_space: install the working set");
  install(0, CtxSingleA, leaf_of(PoolAsid1, SIZE_4K, 0).base);
  install(0, CtxSingleA, leaf_of(PoolAsid1, SIZE_2M, 0).base);
  world.hot.delete();
  world.hot.push_back(leaf_of(PoolAsid1, SIZE_4K, 0).id);
  world.hot.push_back(leaf_of(PoolAsid1, SIZE_2M, 0).id);
  hot_leaves = 100;
  ctx_choice = CtxSingleA;
  store_rate = 0;
  walk_required_rate = 0;
  new_rate = 1000;
  pop_rate = 1000;
  any_tlb = 1'b1;
  generate_misses = 1'b1;
  clocks(200);

  for (int round = 0; round < 8; round++) begin
    int core;
    int held;
    core = (round * 3) % Cores;
    hold_pop[core] = 1'b1;
    pops_start = pops_seen;
    clocks(100);
    rate = real'(pops_seen - pops_start) / 100.0;
    held = accepted_unanswered(core);
    $display("link_space: core %0d stalled, %0d answers held for it, %0.3f lookups per cycle",
             core, held, rate);
    if (held != LinkDepth + OutputQueueEntries) begin
      fail($sformatf(
           "stalled core %0d has %0d answers in flight, expected %0d",
           core,
           held,
           LinkDepth + OutputQueueEntries
           ));
    end
    if (Cores > 1 && rate < 0.97) begin
      fail($sformatf("lookups fell to %0.3f per cycle beside a stalled link", rate));
    end
    hold_pop[core] = 1'b0;
    clocks(100);
  end
  drain("link_space");
endtask

// Leaves of one pool placed at a stride, kept where their first version fills whole
function automatic void add_run(int pool, vpn_t base, vpn_t stride, page_size_e size, int count,
                                ref tb_leaf run[$]);
  vpn_t next;
  next = base;
  while (run.size() < count) begin
    tb_leaf leaf;
    world.add(pool, next, size, 1'b0);
    leaf = world.leaves[world.leaves.size()-1];
    if (leaf.piece(0) == size) run.push_back(leaf);
    next += stride;
  end
endfunction

// Random loads over more leaves than places, each hit or walk predicted by the reference
task automatic plru_run(string name, tb_leaf run[$], int places, int accesses);
  tb_plru model;
  int hits;
  model = new(places);
  hits  = 0;
  for (int step = 0; step < accesses; step++) begin
    tb_leaf leaf;
    int walks_before;
    bit expect_hit;
    leaf = run[$urandom_range(run.size()-1)];
    expect_hit = model.lookup(leaf.id);
    hits += expect_hit;
    walks_before = walk_requests;
    install(step % Cores, CtxSingleA, world.pick_page(leaf));
    if ((walk_requests == walks_before) != expect_hit) begin
      fail($sformatf(
           "%s: access %0d to leaf %0d %s, the replacement order expects a %s",
           name,
           step,
           leaf.id,
           walk_requests == walks_before ? "hit" : "walked",
           expect_hit ? "hit" : "walk"
           ));
      return;
    end
  end
  $display("plru: %s, %0d accesses, %0d hits and %0d walks as predicted", name, accesses, hits,
           accesses - hits);
endtask

task automatic test_plru();
  tb_leaf supers[$];
  tb_leaf pages [$];
  pop_rate = 1000;
  walk_ready_rate = 1000;
  walk_min = 2;
  walk_max = 6;

  $display("plru: superpage array, %0d entries, %0d leaves of 2 MiB", Cfg.SuperEntries,
           Cfg.SuperEntries + 8);
  add_run(PoolAsid1, 52'h20_0000, 52'h200, SIZE_2M, Cfg.SuperEntries + 8, supers);
  plru_run("superpage array", supers, Cfg.SuperEntries, 12 * Cfg.SuperEntries);

  $display("plru: one set of the way array, %0d ways, %0d pages", Cfg.L2Ways, 2 * Cfg.L2Ways);
  add_run(PoolAsid1, 52'h30_0000, vpn_t'(Cfg.L2Sets), SIZE_4K, 2 * Cfg.L2Ways, pages);
  plru_run("way set", pages, Cfg.L2Ways, 60 * Cfg.L2Ways);
  drain("plru");
endtask

// A freed entry goes to the oldest parked miss, not to a newer miss
task automatic park_order_once(tb_leaf leaf, int round, int offset);
  vpn_t base;
  int walks_before;
  int order_mark;
  longint start;
  base = leaf.base + vpn_t'(round * 12);
  walks_before = walk_requests;
  hold_walks = 1'b1;

  // Hold every miss entry with walks of core 0
  for (int nth = 0; nth < Cfg.SliceMissEntries; nth++) begin
    void'(start_miss(0, CtxSingleB, base + vpn_t'(nth), nth < DtlbIds ? ACC_LOAD : ACC_FETCH, 0));
  end
  start = cycle;
  while (walk_requests - walks_before < Cfg.SliceMissEntries && cycle - start < 200) clocks(1);
  clocks(8);

  // Park two misses behind them
  void'(start_miss(1 % Cores, CtxSingleB, base + 8, ACC_LOAD, 0));
  clocks(4);
  void'(start_miss(2 % Cores, CtxSingleB, base + 9, ACC_LOAD, 0));
  clocks(12);
  if (walk_requests - walks_before != Cfg.SliceMissEntries) begin
    fail($sformatf(
         "%0d walks with %0d miss entries", walk_requests - walks_before, Cfg.SliceMissEntries));
  end

  // Free one entry, then send a new miss offset cycles later
  order_mark = walk_order.size();
  hold_walks = 1'b0;
  clocks(1);
  hold_walks = 1'b1;
  clocks(offset);
  void'(start_miss(3 % Cores, CtxSingleB, base + 10, ACC_LOAD, 0));
  start = cycle;
  while (walk_order.size() == order_mark && cycle - start < 200) clocks(1);
  if (walk_order.size() == order_mark) begin
    fail($sformatf("offset %0d: no walk after an entry freed", offset));
  end else begin
    $display("park_order: new miss %0d cycles after the free, freed entry walked page %h", offset,
             walk_order[order_mark].vpn);
    if (walk_order[order_mark].vpn != base + 8) begin
      fail($sformatf("offset %0d: oldest parked page %h lost its entry", offset, base + 8));
    end
  end
  hold_walks = 1'b0;
  drain("park_order");
endtask

task automatic test_park_order();
  tb_leaf leaf;
  int rounds;
  leaf = leaf_of(PoolAsid2, SIZE_2M, 1);
  if (leaf.piece(leaf.version) != SIZE_4K) fail("park_order needs a leaf cached in 4 KiB pieces");
  if (Cfg.SliceMissEntries > MissIds) fail("park_order fills the miss entries from one core");
  pop_rate = 1000;
  walk_ready_rate = 1000;
  walk_min = 2;
  walk_max = 2;
  rounds = 30;
  $display("park_order: %0d rounds, a new miss 0 to %0d cycles after an entry frees", rounds,
           rounds - 1);
  for (int offset = 0; offset < rounds; offset++) park_order_once(leaf, offset, offset);
  $display("park_order: %0d answers, %0d walks", answered, walks_seen);
endtask

// Pieces of 512 GiB leaves: 1 GiB pieces in the superpage array, 4 KiB pieces in the ways
function automatic tb_leaf add_leaf512(int pool, ref vpn_t slot, input page_size_e piece);
  tb_leaf leaf;
  do begin
    world.add(pool, slot, SIZE_512G, 1'b0);
    leaf = world.leaves[world.leaves.size()-1];
    slot += vpn_t'(1) << 27;
  end while (leaf.piece(
      0
  ) != piece);
  return leaf;
endfunction

// Offsets of the pages used in each leaf, spread over sets and 1 GiB regions
function automatic vpn_t leaf512_page(tb_leaf leaf, int nth);
  case (nth)
    0: return leaf.base + 52'h1;
    1: return leaf.base + (52'd5 << 18) + 52'h83;
    2: return leaf.base + (52'd77 << 18) + 52'h1234;
    default: return leaf.base + (52'((1 << 9) - 1) << 18) + 52'h3ffff;
  endcase
endfunction

// Look up every page of a leaf and count the walks it took. Walks are held until every
// lookup has passed, so that no install can clear a piece that a fence left behind.
task automatic leaf512_access(tb_leaf leaf, int kind, int expect_walks, string what);
  int walks_before;
  walks_before = walk_requests;
  hold_walks   = 1'b1;
  for (int nth = 0; nth < 4; nth++) begin
    if (!start_miss(nth % Cores, kind, leaf512_page(leaf, nth), ACC_LOAD, 1'b0)) begin
      fail({what, ": no free miss entry"});
    end
  end
  clocks(40);
  hold_walks = 1'b0;
  drain(what);
  if (walk_requests - walks_before != expect_walks) begin
    fail($sformatf(
         "%s: leaf %0d took %0d walks, expected %0d",
         what,
         leaf.id,
         walk_requests - walks_before,
         expect_walks
         ));
  end
endtask

// Apply an operation that covers a changed leaf and wait for its acknowledgment
task automatic leaf512_fence(tb_leaf leaf, inv_t op, string what);
  op_item_t item;
  item.op = op;
  item.leaf_id = leaf.id;
  item.version = leaf.version;
  leaf.version++;
  op_queue.push_back(item);
  drain(what);
  $display("leaf512: %s acknowledged after %0d cycles", what, ack_latency);
endtask

task automatic test_leaf512();
  vpn_t   slot;
  tb_leaf whole;
  tb_leaf split;
  tb_leaf kept_whole;
  tb_leaf kept_split;
  tb_leaf guest;
  inv_t   op;
  pop_rate = 1000;
  walk_ready_rate = 1000;
  walk_min = 2;
  walk_max = 6;
  refresh_mode = 0;
  slot = vpn_t'(2) << 27;
  whole = add_leaf512(PoolAsid1, slot, SIZE_1G);
  split = add_leaf512(PoolAsid1, slot, SIZE_4K);
  kept_whole = add_leaf512(PoolAsid1, slot, SIZE_1G);
  kept_split = add_leaf512(PoolAsid1, slot, SIZE_4K);
  guest = add_leaf512(PoolGuest, slot, SIZE_4K);

  $display("leaf512: install four pages of each leaf, then hit them all");
  leaf512_access(whole, CtxSingleA, 4, "install 1 GiB pieces");
  leaf512_access(split, CtxSingleA, 4, "install 4 KiB pieces");
  leaf512_access(kept_whole, CtxSingleA, 4, "install other 1 GiB pieces");
  leaf512_access(kept_split, CtxSingleA, 4, "install other 4 KiB pieces");
  leaf512_access(guest, CtxGOnly, 4, "install G-stage pieces");
  leaf512_access(whole, CtxSingleA, 0, "hit 1 GiB pieces");
  leaf512_access(split, CtxSingleA, 0, "hit 4 KiB pieces");
  leaf512_access(guest, CtxGOnly, 0, "hit G-stage pieces");

  $display("leaf512: SFENCE.VMA at the base of the leaf held as 1 GiB pieces");
  op = '0;
  op.op = INV_SFENCE_VMA;
  op.addr_valid = 1'b1;
  op.vpn = whole.base;
  op.asid_valid = 1'b1;
  op.asid = whole.asid;
  leaf512_fence(whole, op, "fence of 1 GiB pieces");
  leaf512_access(whole, CtxSingleA, 4, "1 GiB pieces after the fence");
  leaf512_access(split, CtxSingleA, 0, "4 KiB pieces of another leaf kept");
  leaf512_access(kept_whole, CtxSingleA, 0, "other 1 GiB pieces kept");

  $display("leaf512: SFENCE.VMA at the base of the leaf held as 4 KiB pieces");
  op.vpn = split.base;
  op.asid_valid = 1'b0;
  leaf512_fence(split, op, "fence of 4 KiB pieces");
  leaf512_access(split, CtxSingleA, 4, "4 KiB pieces after the fence");
  leaf512_access(kept_split, CtxSingleA, 0, "other 4 KiB pieces kept");
  leaf512_access(kept_whole, CtxSingleA, 0, "1 GiB pieces of another leaf kept");

  $display("leaf512: HFENCE.GVMA at the base of a G-stage leaf");
  op = '0;
  op.op = INV_HFENCE_GVMA;
  op.addr_valid = 1'b1;
  op.vpn = guest.gpa_base;
  op.vmid_valid = 1'b1;
  op.vmid = guest.vmid;
  leaf512_fence(guest, op, "G-stage fence");
  leaf512_access(guest, CtxGOnly, 4, "G-stage pieces after the fence");
  leaf512_access(kept_split, CtxSingleA, 0, "single-stage pieces kept");

  $display("leaf512: tag-policy range over the host range of one whole leaf");
  op = tag_op(whole.ppn_of(whole.base, whole.version), ppn_t'(whole.pages()));
  leaf512_fence(whole, op, "tag-policy range");
  leaf512_access(whole, CtxSingleA, 4, "pieces after the tag-policy range");
  leaf512_access(kept_whole, CtxSingleA, 0, "pieces outside the range kept");

  $display("leaf512: a held walk result in another 1 GiB region across a fence at the base");
  begin
    op_item_t item;
    longint   start;
    hold_walks = 1'b1;
    void'(start_miss(0, CtxSingleA, leaf512_page(kept_split, 1), ACC_FETCH, 1'b1));
    start = cycle;
    while (walks.size() == 0 && cycle - start < 200) clocks(1);
    if (walks.size() == 0) fail("held walk not sent");
    else while (!(walks[0].has_read && walks[0].done_at <= cycle)) clocks(1);
    op = '0;
    op.op = INV_SFENCE_VMA;
    op.addr_valid = 1'b1;
    op.vpn = kept_split.base;
    item.op = op;
    item.leaf_id = kept_split.id;
    item.version = kept_split.version;
    kept_split.version++;
    op_queue.push_back(item);
    while (op_queue.size() != 0 || op_active) clocks(1);
    hold_walks = 1'b0;
    drain("held walk result");
  end
  leaf512_access(kept_split, CtxSingleA, 3, "pieces after the held result");

  $display("leaf512: random traffic and operations over the 512 GiB leaves");
  world.hot = '{whole.id, split.id, kept_whole.id, kept_split.id, guest.id};
  hot_leaves = 70;
  op_rate = 120;
  refresh_mode = -1;
  run_phase("leaf512 random", 6000);
endtask

// Two-stage pieces of 512 GiB G-stage leaves against HFENCE.GVMA with an address
task automatic test_leaf512_guest();
  vpn_t   slot;
  tb_leaf whole;
  tb_leaf split;
  tb_leaf other_vm;
  inv_t   op;
  pop_rate = 1000;
  walk_ready_rate = 1000;
  walk_min = 2;
  walk_max = 6;
  refresh_mode = 0;
  slot = vpn_t'(2) << 27;
  whole = add_leaf512(PoolVmA, slot, SIZE_1G);
  split = add_leaf512(PoolVmA, slot, SIZE_4K);
  other_vm = add_leaf512(PoolVmB, slot, SIZE_1G);

  $display("leaf512_guest: install four two-stage pages of each leaf, then hit them");
  leaf512_access(whole, CtxTwoA, 4, "install 1 GiB pieces");
  leaf512_access(split, CtxTwoA, 4, "install 4 KiB pieces");
  leaf512_access(other_vm, CtxTwoB, 4, "install pieces of the other VMID");
  leaf512_access(whole, CtxTwoA, 0, "hit 1 GiB pieces");
  leaf512_access(split, CtxTwoA, 0, "hit 4 KiB pieces");

  $display("leaf512_guest: HFENCE.GVMA at the base of the G-stage leaf held as 1 GiB pieces");
  op = '0;
  op.op = INV_HFENCE_GVMA;
  op.addr_valid = 1'b1;
  op.vpn = whole.gpa_base;
  op.vmid_valid = 1'b1;
  op.vmid = whole.vmid;
  leaf512_fence(whole, op, "GVMA of 1 GiB pieces");
  leaf512_access(whole, CtxTwoA, 4, "1 GiB pieces after the fence");
  leaf512_access(split, CtxTwoA, 0, "pieces of the next G-stage leaf kept");
  leaf512_access(other_vm, CtxTwoB, 0, "pieces of the other VMID kept");

  $display("leaf512_guest: HFENCE.GVMA 300 GiB into the G-stage leaf held as 4 KiB pieces");
  op.vpn = split.gpa_base + (vpn_t'(300) << 18);
  leaf512_fence(split, op, "GVMA of 4 KiB pieces");
  leaf512_access(split, CtxTwoA, 4, "4 KiB pieces after the fence");
  leaf512_access(whole, CtxTwoA, 0, "pieces of the previous G-stage leaf kept");
  leaf512_access(other_vm, CtxTwoB, 0, "pieces of the other VMID still kept");

  $display("leaf512_guest: random traffic and operations over the two-stage leaves");
  world.hot = '{whole.id, split.id, other_vm.id};
  hot_leaves = 70;
  op_rate = 120;
  refresh_mode = -1;
  run_phase("leaf512_guest random", 4000);
endtask

// Fill messages to one L1 miss so far
function automatic int fills_of(int core, int id);
  return fills_taken[core][id];
endfunction

// One answered miss of core 0 sent again while core 1 holds the first entry's answer back
task automatic resend_round(string name, vpn_t first_page, vpn_t second_page, int expect_walks);
  int walks_before;
  int core0_before;
  int core1_before[MissIds];
  longint held_before;
  longint start;
  int stalled_hits;
  walks_before = walk_requests;
  core0_before = fills_of(0, 0);
  for (int id = 0; id < MissIds; id++) core1_before[id] = fills_of(1, id);
  held_before  = double_held;

  // Stall core 1's fill link behind hits to resident pages
  hold_pop[1]  = 1'b1;
  stalled_hits = LinkDepth + 1;
  for (int nth = 0; nth < stalled_hits; nth++) begin
    void'(start_miss(1, CtxSingleA, leaf_of(PoolAsid1, SIZE_4K, nth % 2).base, ACC_LOAD, 1'b0));
  end
  clocks(30);
  if (!(fill_valid[1] && !fill_ready[1])) fail({name, ": core 1 fill link not stalled"});

  // Merge misses of cores 0 and 1 into one walk
  hold_walks = 1'b1;
  void'(start_miss(0, CtxSingleA, first_page, ACC_LOAD, 1'b0));
  void'(start_miss(1, CtxSingleA, first_page, ACC_FETCH, 1'b0));
  clocks(30);
  if (walk_requests - walks_before != 1) begin
    fail($sformatf("%s: %0d walks for two merged misses", name, walk_requests - walks_before));
  end

  // Answer core 0, then send its miss entry again at once
  hold_walks = 1'b0;
  start = cycle;
  while (l1[0][0].busy && cycle - start < 300) clocks(1);
  if (l1[0][0].busy) fail({name, ": core 0 was not answered beside the stalled link"});
  void'(start_miss(0, CtxSingleA, second_page, ACC_LOAD, 1'b0));
  if (!l1[0][0].busy) fail({name, ": core 0 did not reuse its first miss entry"});
  clocks(40);
  $display("%s: %0d cycles with one L1 miss named by two slice entries", name,
           double_held - held_before);
  if (double_held == held_before) fail({name, ": the second entry was not allocated in time"});

  // Release core 1 and check one answer per miss
  hold_pop[1] = 1'b0;
  drain(name);
  if (fills_of(0, 0) - core0_before != 2) begin
    fail($sformatf(
         "%s: core 0 miss 0 took %0d fills for two misses", name, fills_of(0, 0) - core0_before));
  end
  for (int id = 0; id < MissIds; id++) begin
    int expect_fills;
    int taken;
    expect_fills = (id < stalled_hits || id == DtlbIds) ? 1 : 0;
    taken = fills_of(1, id) - core1_before[id];
    if (taken != expect_fills) begin
      fail($sformatf(
           "%s: core 1 miss %0d took %0d fills, expected %0d", name, id, taken, expect_fills));
    end
  end
  if (walk_requests - walks_before != expect_walks) begin
    fail($sformatf("%s: %0d walks, expected %0d", name, walk_requests - walks_before, expect_walks
         ));
  end
  $display("%s: %0d walks, every miss answered once", name, walk_requests - walks_before);
endtask

task automatic test_answered_resend();
  tb_leaf bad;
  pop_rate = 1000;
  walk_ready_rate = 1000;
  walk_min = 2;
  walk_max = 6;
  if (Cores < 2) fail("answered_resend needs two cores");
  if (LinkDepth + 1 >= DtlbIds) fail("answered_resend needs a DTLB miss entry beyond the stall");
  install(0, CtxSingleA, leaf_of(PoolAsid1, SIZE_4K, 0).base);
  install(0, CtxSingleA, leaf_of(PoolAsid1, SIZE_4K, 1).base);

  $display("answered_resend: core 0 misses another page while its old entry waits for core 1");
  resend_round("answered_resend other page", leaf_of(PoolAsid1, SIZE_4K, 2).base, leaf_of(
               PoolAsid1, SIZE_4K, 3).base, 2);

  $display("answered_resend: core 0 misses the same faulting page again");
  bad = null;
  foreach (world.leaves[index]) begin
    if (bad == null && world.leaves[index].pool == PoolAsid1 && world.leaves[index].fault) begin
      bad = world.leaves[index];
    end
  end
  resend_round("answered_resend fault page", bad.base, bad.base, 2);
endtask

// Privilege and SUM of a store, S or U with sstatus.SUM (Sum) or vsstatus.SUM (VsSum) set
typedef enum int {
  StoreS,
  StoreSSum,
  StoreSVsSum,
  StoreU,
  StoreUSum
} store_rights_e;

// Two stores to one page with the rights of each, and the walks they take
typedef struct {
  string name;
  int kind;
  bit user_page;
  store_rights_e first;
  store_rights_e second;
  access_e access;
  bit same_cycle;
  int walks;
} store_round_t;

function automatic void set_rights(store_rights_e rights);
  miss_priv = rights inside {StoreU, StoreUSum} ? PRIV_U : PRIV_S;
  miss_sum = rights inside {StoreSSum, StoreUSum};
  miss_vs_sum = rights == StoreSVsSum;
endfunction

task automatic store_round(store_round_t round, tb_leaf leaf);
  int walks_before;
  longint remisses_before;
  longint start;
  walks_before = walk_requests;
  remisses_before = store_remisses;
  leaf.user = round.user_page;
  leaf.vs_d = 1'b0;
  leaf.g_d = 1'b0;
  hold_walks = 1'b1;

  // Send the first store and wait for its walk unless both go together
  set_rights(round.first);
  void'(start_miss(0, round.kind, leaf.base, round.access, 1'b0));
  if (!round.same_cycle) begin
    start = cycle;
    while (walk_requests == walks_before && cycle - start < 200) clocks(1);
  end
  set_rights(round.second);
  void'(start_miss(1, round.kind, leaf.base, round.access, 1'b0));
  set_rights(StoreS);
  clocks(40);
  hold_walks = 1'b0;
  drain(round.name);

  $display("store_priv: %s, %0d walks (expected %0d), %0d stores answered with D clear", round.name,
           walk_requests - walks_before, round.walks, store_remisses - remisses_before);
  if (walk_requests - walks_before != round.walks) begin
    fail($sformatf(
         "%s: %0d walks, expected %0d", round.name, walk_requests - walks_before, round.walks));
  end
  if (store_remisses != remisses_before) begin
    fail($sformatf("%s: a store missed again after its answer", round.name));
  end
endtask

task automatic test_store_priv();
  store_round_t rounds[$];
  pop_rate = 1000;
  walk_ready_rate = 1000;
  walk_min = 4;
  walk_max = 8;
  if (Cores < 2) fail("store_priv needs two cores");

  // Walks expected from the merge rule of store misses
  rounds.push_back('{"U page, S then U", CtxSingleA, 1, StoreS, StoreU, ACC_STORE, 0, 2});
  rounds.push_back('{"U page, S then S+SUM", CtxSingleA, 1, StoreS, StoreSSum, ACC_STORE, 0, 2});
  rounds.push_back('{"U page, S+SUM then U", CtxSingleA, 1, StoreSSum, StoreU, ACC_STORE, 0, 1});
  rounds.push_back('{"U page, U then S+SUM", CtxSingleA, 1, StoreU, StoreSSum, ACC_STORE, 0, 2});
  rounds.push_back('{"S page, U then S", CtxSingleA, 0, StoreU, StoreS, ACC_STORE, 0, 2});
  rounds.push_back('{"S page, S then S", CtxSingleA, 0, StoreS, StoreS, ACC_STORE, 0, 1});
  rounds.push_back('{"U page, U then U+SUM", CtxSingleA, 1, StoreU, StoreUSum, ACC_STORE, 0, 1});
  rounds.push_back('{"U page, AMO of S then of U", CtxSingleA, 1, StoreS, StoreU, ACC_AMO, 0, 2});
  rounds.push_back('{"U page, S and U together", CtxSingleA, 1, StoreS, StoreU, ACC_STORE, 1, 2});
  rounds.push_back('{"U page, U and U with SUM together", CtxSingleA, 1, StoreU, StoreUSum,
                   ACC_STORE, 1, 1});
  rounds.push_back('{"two-stage U page, VS with sstatus.SUM then VU", CtxTwoA, 1, StoreSSum, StoreU,
                   ACC_STORE, 0, 2});
  rounds.push_back('{"two-stage U page, VS with vsstatus.SUM then VU", CtxTwoA, 1, StoreSVsSum,
                   StoreU, ACC_STORE, 0, 1});
  rounds.push_back('{"G-stage only, VU then VS", CtxGOnly, 1, StoreU, StoreS, ACC_STORE, 0, 1});

  foreach (rounds[index]) begin
    int pool;
    case (rounds[index].kind)
      CtxTwoA:  pool = PoolVmA;
      CtxGOnly: pool = PoolGuest;
      default:  pool = PoolAsid1;
    endcase
    store_round(rounds[index], leaf_of(pool, SIZE_4K, pool == PoolGuest ? index % 4 : 4 + index));
  end
endtask

`include "slice_park_starve.svh"
`include "slice_pending_fair.svh"
`include "slice_link_starve.svh"

// Test selection and result
initial begin
  string name;
  world = new();
  world.build();
  errors = 0;
  cycle = 0;
  next_serial = 1;
  walk_requests = 0;
  answered = 0;
  dropped = 0;
  walks_seen = 0;
  hits_seen = 0;
  ops_done = 0;
  pops_seen = 0;
  max_ack_latency = 0;
  refresh_mode = -1;
  any_tlb = 1'b0;
  first_cycle_check = 1'b0;
  set_defaults();

  // Pulse the reset before the first clock edge, because a random start state sees no falling edge at time zero
  rst_n = 1'b0;
  #1 rst_n = 1'b1;
  #1 rst_n = 1'b0;
  drive_idle();
  models_reset();
  clocks(3);
  models_reset();
  rst_n = 1'b1;
  if (!$value$plusargs("TEST=%s", name)) name = "random";
  $display("slice test %s with %0d cores and %0d sets", name, Cores, Cfg.L2Sets);
  case (name)
    "smoke": test_smoke();
    "random": test_random();
    "merge": test_merge();
    "park": test_park();
    "credit": test_credit();
    "reset": test_reset();
    "throughput": test_throughput();
    "inv_race": test_inv_race();
    "link_space": test_link_space();
    "plru": test_plru();
    "park_order": test_park_order();
    "park_starve": test_park_starve();
    "pending_fair": test_pending_fair();
    "link_starve": test_link_starve();
    "leaf512": test_leaf512();
    "leaf512_guest": test_leaf512_guest();
    "answered_resend": test_answered_resend();
    "store_priv": test_store_priv();
    default: begin
      $display("FAIL: unknown test %s", name);
      $fatal(1, "test");
    end
  endcase
  clocks(10);
  report_coverage();
  if (errors == 0) begin
    $display("PASS: slice %s, %0d answers checked, %0d operations", name, answered, ops_done);
    $finish;
  end else begin
    $display("FAIL: slice %s, %0d errors", name, errors);
    $fatal(1, "errors");
  end
end
