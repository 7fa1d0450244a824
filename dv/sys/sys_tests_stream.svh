// Merges, walks and parked misses under streams

// Lookup bounds under streams of single-page fences and of fences with tag-policy commands
localparam int CommandOpCycles = 400;

// Quiet time that the parked-miss streams assume against 250 to 400-cycle memory. It is set
// above the longest wait after the last operation seen with sixteen walk contexts (10,843
// cycles, without fences), and the four-context build passes its own figure.
localparam int ParkQuietCycles = 16384;
localparam int FenceStreamBound = StarvedWalkBound;
localparam int OpStreamBound = StarveWaitCycles + CommandOpCycles + 2 * StreamQuietCycles +
    StarveFillMargin;

// Walks and updates of a refused store and an allowed store that meet
localparam int PairLeafReads = 2;
localparam int SharedLeafReads = 1;
localparam int PairUpdates = 1;
localparam int WalksBeforeDirty = 2;

// Completed reads and AtomicCompares of one watched PTE word
paddr_t watched_word;
longint watched_beats[$];
longint watched_updates[$];
paddr_t read_word_of_id[int];

always @(posedge clk) begin
  if (rst_n) begin
    if (harness.axi_ar_valid && harness.axi_ar_ready) begin
      read_word_of_id[int'(harness.axi_ar.id)] = ar_word();
    end
    if (harness.axi_r_valid && harness.axi_r_ready && harness.axi_r.last &&
        read_word_of_id.exists(int'(harness.axi_r.id))) begin
      if (read_word_of_id[int'(harness.axi_r.id)] == watched_word) watched_beats.push_back(cycle);
      read_word_of_id.delete(int'(harness.axi_r.id));
    end
    if (harness.axi_aw_valid && harness.axi_aw_ready &&
        {harness.axi_aw.addr[PaWidth-1:3], 3'b000} == watched_word) begin
      watched_updates.push_back(cycle);
    end
  end
end

// Watch a PTE word from now on
function automatic void watch_word(paddr_t word);
  watched_word = {word[PaWidth-1:3], 3'b000};
  watched_beats.delete();
  watched_updates.delete();
endfunction

// Slice misses per slice, from the events
longint slice_misses[NumSlices];
always @(posedge clk) begin
  if (rst_n) begin
    for (int slice = 0; slice < NumSlices; slice++) slice_misses[slice] += longint'(events.l2_misses[slice]);
  end
end

// Cycles in which an invalidation completed
longint op_done_cycles[$];
always @(posedge clk) begin
  if (rst_n && events.shootdown_done) op_done_cycles.push_back(cycle);
end

// Wait of a fence beyond the operations that completed while it waited
// Fences that completed in that time count their single-page time, every
// other completion the command time, and the fence its own time.
function automatic int fence_wait_excess(sys_fence fence, sys_fence fences[$]);
  int completions = 0;
  int fences_ahead = 0;
  int commands_ahead;
  foreach (op_done_cycles[i]) begin
    if (op_done_cycles[i] >= fence.accept_cycle && op_done_cycles[i] <= fence.ack_cycle) completions++;
  end
  foreach (fences[i]) begin
    if (fences[i] != fence && fences[i].acked && fences[i].ack_cycle >= fence.accept_cycle &&
        fences[i].ack_cycle <= fence.ack_cycle) begin
      fences_ahead++;
    end
  end
  commands_ahead = (completions > fences_ahead) ? completions - fences_ahead : 0;
  return int'(fence.ack_cycle - fence.accept_cycle) - ShootdownTarget * (fences_ahead + 1) -
         CommandOpCycles * commands_ahead;
endfunction

// Operations that completed while a fence waited, its own included
function automatic int completions_during(sys_fence fence);
  int completions = 0;
  foreach (op_done_cycles[i]) begin
    if (op_done_cycles[i] >= fence.accept_cycle && op_done_cycles[i] <= fence.ack_cycle) completions++;
  end
  return completions;
endfunction

// Wait until a queued lookup is accepted
task automatic wait_accepted(sys_lookup lookup, int bound = 4000);
  longint start = cycle;
  while (lookup.accept_cycle == 0 && cycle - start < longint'(bound)) @(posedge clk);
  check(lookup.accept_cycle != 0, $sformatf("%s of core %0d not accepted after %0d cycles",
                                            lookup.label, lookup.core, bound));
endtask

// Host address of a page's VS-stage or single-stage leaf
function automatic paddr_t leaf_word(sys_space space, sys_page page);
  paddr_t leaf = space.vs.pte_addr(page.va, 0);
  if (space.regime == REGIME_TWO) leaf = space.vs.host_addr(leaf);
  return {leaf[PaWidth-1:3], 3'b000};
endfunction

// Queue a store with its own privilege and SUM
function automatic sys_lookup store_as(int core, int port, sys_space space, sys_page page,
                                       priv_e priv, bit sum, string label);
  xlate_ctx_t ctx = space.ctx;
  ctx.priv = priv;
  if (space.regime == REGIME_TWO) ctx.vs_sum = sum;
  else ctx.sum = sum;
  return push(core, port, space.piece_va(page, 0), ACC_STORE, ctx, 1'b1, label);
endfunction

function automatic string priv_name(priv_e priv, bit sum);
  if (priv == PRIV_U) return "U-mode";
  return sum ? "S-mode with SUM" : "S-mode without SUM";
endfunction

// User pages with W and A set and D clear, next to a supervisor page that warms the tables
function automatic void user_pages(sys_space space, vaddr_t base, int count, ref sys_page pages[$],
                                   output sys_page warm);
  warm = space.map(base, SIZE_4K, alp_pte_flags("VRWAD"), host_page(SIZE_4K), SIZE_4K);
  for (int i = 1; i <= count; i++) begin
    pages.push_back(space.map(base + vaddr_t'(i) * 64'h1000, SIZE_4K, alp_pte_flags("VRWUA"),
                              host_page(SIZE_4K), SIZE_4K));
  end
endfunction

// The allowed store's translation has D set, so a second store walks no more
task automatic check_dirty_held(string name, int core, sys_space space, sys_page page,
                                priv_e priv, bit sum);
  paddr_t leaf = leaf_word(space, page);
  int reads_before = reads_of(leaf);
  pte_t pte = pte_t'(mem.read64(leaf));
  sys_lookup again;
  check(pte.d, $sformatf("%s: leaf %h has D clear after the allowed store", name, leaf));
  again = store_as(core, 0, space, page, priv, sum, "second allowed store");
  drain();
  check(again.answered && !again.seen.fault,
        $sformatf("%s: second allowed store answered %s", name, model.rsp_string(again.seen)));
  check(reads_of(leaf) == reads_before,
        $sformatf("%s: second allowed store read the leaf %0d more times", name,
                  reads_of(leaf) - reads_before));
endtask

// A store misses, then a store of other privilege or SUM to the same page while that miss is out
// Only the S-mode store without SUM is refused on these user pages.
task automatic store_pair_round(int round, sys_space space, sys_page page, int delay,
                                priv_e first_priv, bit first_sum, priv_e second_priv,
                                bit second_sum, int leaf_reads);
  string name = $sformatf("round %0d", round);
  int core = round % NumCores;
  paddr_t leaf = leaf_word(space, page);
  int reads_before = reads_of(leaf);
  int updates_before = updates_of(leaf);
  int reads;
  int updates;
  sys_lookup stores[2];
  priv_e privs[2] = '{first_priv, second_priv};
  bit sums[2] = '{first_sum, second_sum};
  int allowed_index = (first_priv == PRIV_S && !first_sum) ? 1 : 0;
  bit first_open;

  // Send the pair
  stores[0] = store_as(core, 0, space, page, first_priv, first_sum, priv_name(first_priv, first_sum));
  wait_accepted(stores[0]);
  wait_cycles(delay);
  stores[1] = store_as(core, 1, space, page, second_priv, second_sum,
                       priv_name(second_priv, second_sum));
  wait_accepted(stores[1]);
  first_open = !stores[0].answered;
  drain();
  reads = reads_of(leaf) - reads_before;
  updates = updates_of(leaf) - updates_before;
  phase($sformatf("%s: %s page %h, %s store then %s store %0d cycles later: %s after %0d cycles, %s after %0d cycles, %0d leaf reads, %0d AtomicCompares",
                  name, space.name, page.va, stores[0].label, stores[1].label, delay,
                  model.rsp_string(stores[0].seen), stores[0].answer_cycle - stores[0].accept_cycle,
                  model.rsp_string(stores[1].seen), stores[1].answer_cycle - stores[1].accept_cycle,
                  reads, updates));

  // Each store follows its own check, and the pair walks as often as the rules say
  check(first_open, $sformatf("%s: the first store was answered before the second was accepted",
                              name));
  foreach (stores[i]) begin
    bit refused = (privs[i] == PRIV_S && !sums[i]);
    check(stores[i].answered && stores[i].seen.fault == refused &&
          (!refused || stores[i].seen.cause == CAUSE_STORE_PAGE),
          $sformatf("%s: %s store answered %s", name, stores[i].label,
                    model.rsp_string(stores[i].seen)));
  end
  check(reads == leaf_reads, $sformatf("%s: %0d leaf reads, expected %0d", name, reads, leaf_reads));
  check(updates == PairUpdates, $sformatf("%s: %0d AtomicCompares of the leaf, expected %0d",
                                          name, updates, PairUpdates));
  check_dirty_held(name, core, space, page, privs[allowed_index], sums[allowed_index]);
endtask

// Refused and allowed stores of one core to one page, in both orders
// The second store joins the first one's walk only where that walk sets D for it:
// a first S-mode store with SUM serves a refused one, a U-mode store does not.
task automatic test_store_priv_l1();
  sys_space sv39;
  sys_space two;
  sys_page single_pages[$];
  sys_page guest_pages[$];
  sys_page warm;
  int delays[$] = '{1, 8, 30, 60};
  int round = 0;
  start_test();
  axi_knobs.set_fixed_latency(ClosureLatency);
  sv39 = new_single(AtpSv39, asid_t'(16'h0F10));
  two = new_guest(AtpSv39, asid_t'(16'h0F11), AtpSv39, vmid_t'(14'h0F1));
  user_pages(sv39, vaddr_t'(64'h5000_0000), 4 * delays.size(), single_pages, warm);
  void'(probe(0, warm, ACC_LOAD, 0, "warm the single-stage tables"));
  user_pages(two, vaddr_t'(64'h5000_0000), 2 * delays.size(), guest_pages, warm);
  void'(probe(0, warm, ACC_LOAD, 0, "warm the two-stage tables"));
  scoreboard.forget_history();
  drain();

  phase("single-stage: refused S-mode store without SUM before and after S-mode with SUM or U-mode");
  foreach (delays[i]) begin
    store_pair_round(round++, sv39, single_pages[4 * i], delays[i], PRIV_S, 1'b0, PRIV_S, 1'b1,
                     PairLeafReads);
    store_pair_round(round++, sv39, single_pages[4 * i + 1], delays[i], PRIV_S, 1'b0, PRIV_U, 1'b0,
                     PairLeafReads);
    store_pair_round(round++, sv39, single_pages[4 * i + 2], delays[i], PRIV_S, 1'b1, PRIV_S, 1'b0,
                     SharedLeafReads);
    store_pair_round(round++, sv39, single_pages[4 * i + 3], delays[i], PRIV_U, 1'b0, PRIV_S, 1'b0,
                     PairLeafReads);
  end
  phase("two-stage: refused VS-mode store without SUM before and after VS-mode with SUM");
  foreach (delays[i]) begin
    store_pair_round(round++, two, guest_pages[2 * i], delays[i], PRIV_S, 1'b0, PRIV_S, 1'b1,
                     PairLeafReads);
    store_pair_round(round++, two, guest_pages[2 * i + 1], delays[i], PRIV_S, 1'b1, PRIV_S, 1'b0,
                     SharedLeafReads);
  end
endtask

// One core keeps sending refused stores to a page while one allowed store waits
task automatic store_stream_round(int round, sys_space space, sys_page page, int delay,
                                  int window, int stream_cycles, output int worst_walks,
                                  output int overlapped);
  string name = $sformatf("round %0d", round);
  int core = round % NumCores;
  paddr_t leaf = leaf_word(space, page);
  int reads_before = reads_of(leaf);
  sys_lookup refused[$];
  sys_lookup allowed;
  longint stream_end = -1;
  longint dirty = -1;
  int walks = 0;
  int refused_faults = 0;
  bit first_open;
  watch_word(leaf);

  // Refused stores on both ports, at most window of them waiting, and the allowed store
  // at the head of port 1 so that it is taken while the first refused miss is out
  fork
    begin
      longint start = cycle;
      while (cycle - start < longint'(stream_cycles)) begin
        for (int port = 0; port < DtlbLookupPorts; port++) begin
          if (port_queue[core][port].size() == 0 && scoreboard.pending(core) < window) begin
            refused.push_back(store_as(core, port, space, page, PRIV_S, 1'b0, "refused store"));
          end
        end
        @(posedge clk);
      end
      stream_end = cycle;
    end
    begin
      while (refused.size() == 0) @(posedge clk);
      wait_accepted(refused[0]);
      wait_cycles(delay);
      allowed = store_as(core, 1, space, page, PRIV_S, 1'b1, "allowed store");
      void'(port_queue[core][1].pop_back());
      port_queue[core][1].push_front(allowed);
      wait_accepted(allowed);
      first_open = !refused[0].answered;
    end
  join
  drain();

  // Count the walks that completed before the D update
  foreach (watched_updates[i]) begin
    if (watched_updates[i] > allowed.accept_cycle) begin
      dirty = watched_updates[i];
      break;
    end
  end
  foreach (watched_beats[i]) begin
    if (watched_beats[i] > allowed.accept_cycle && (dirty < 0 || watched_beats[i] <= dirty)) walks++;
  end
  foreach (refused[i]) if (refused[i].answered && refused[i].seen.fault) refused_faults++;
  worst_walks = walks;
  overlapped = first_open;
  phase($sformatf("%s: %s page %h, allowed store %0d cycles after the first refused one, %0d refused waiting at most: answered %s after %0d cycles, D set in cycle %0d, %0d walks completed before it, %0d refused stores, %0d leaf reads%s",
                  name, space.name, page.va, delay, window, model.rsp_string(allowed.seen),
                  allowed.answer_cycle - allowed.accept_cycle, dirty, walks, refused.size(),
                  reads_of(leaf) - reads_before, first_open ? "" : ", first refused miss already answered"));

  check(allowed.answered && !allowed.seen.fault,
        $sformatf("%s: allowed store answered %s", name, model.rsp_string(allowed.seen)));
  check(refused_faults == refused.size(),
        $sformatf("%s: %0d of %0d refused stores took their fault", name, refused_faults,
                  refused.size()));
  check(dirty >= 0 && dirty < allowed.answer_cycle,
        $sformatf("%s: no D update of leaf %h before the allowed store's answer", name, leaf));
  check(walks <= WalksBeforeDirty,
        $sformatf("%s: %0d walks of the page completed between the allowed store and the D update, at most %0d allowed",
                  name, walks, WalksBeforeDirty));
  check(allowed.answered && allowed.answer_cycle <= stream_end,
        $sformatf("%s: allowed store answered in cycle %0d, after the refused stream ended in cycle %0d",
                  name, allowed.answer_cycle, stream_end));
  check_dirty_held(name, core, space, page, PRIV_S, 1'b1);
  watch_word('1);
endtask

// Rounds of refused stores around one allowed store
task automatic test_store_priv_stream();
  sys_space sv39;
  sys_space two;
  sys_page single_pages[$];
  sys_page guest_pages[$];
  sys_page warm;
  int rounds;
  int guest_rounds;
  int stream_cycles;
  int walks;
  int overlapped;
  int joined = 0;
  int worst = 0;
  if (!$value$plusargs("stream_cycles=%d", stream_cycles)) stream_cycles = 2000;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
  guest_rounds = rounds / 4;
  start_test();
  axi_knobs.set_fixed_latency(ClosureLatency);
  sv39 = new_single(AtpSv39, asid_t'(16'h0F20));
  two = new_guest(AtpSv39, asid_t'(16'h0F21), AtpSv39, vmid_t'(14'h0F2));
  user_pages(sv39, vaddr_t'(64'h5000_0000), rounds - guest_rounds, single_pages, warm);
  void'(probe(0, warm, ACC_LOAD, 0, "warm the single-stage tables"));
  user_pages(two, vaddr_t'(64'h5000_0000), guest_rounds, guest_pages, warm);
  void'(probe(0, warm, ACC_LOAD, 0, "warm the two-stage tables"));
  scoreboard.forget_history();
  drain();

  // Random placement of the allowed store and random numbers of refused stores waiting
  phase($sformatf("%0d rounds of refused stores for %0d cycles, one allowed store in each, at most %0d walks before D",
                  rounds, stream_cycles, WalksBeforeDirty));
  for (int round = 0; round < rounds; round++) begin
    bit guest = round >= rounds - guest_rounds;
    sys_space space = guest ? two : sv39;
    sys_page page = guest ? guest_pages[round - (rounds - guest_rounds)] : single_pages[round];
    store_stream_round(round, space, page, $urandom_range(70, 1), $urandom_range(14, 2),
                       stream_cycles, walks, overlapped);
    joined += overlapped;
    if (walks > worst) worst = walks;
  end
  phase($sformatf("%0d rounds, %0d with the allowed store taken while the first refused miss was out, at most %0d walks completed before a D update",
                  rounds, joined, worst));
  check(2 * joined >= rounds, $sformatf("the allowed store met the first refused miss in only %0d of %0d rounds",
                                        joined, rounds));
endtask

// Push the armed command, tolerating a full queue (command is null when refused)
task automatic try_command(ppn_t first, longint unsigned count, output sys_command command);
  bit slverr;
  command = null;
  reg_write(RegCmdPush, 32'h1, slverr);
  if (slverr) return;
  command = new();
  command.first = first;
  command.last = first + ppn_t'(count - 1);
  command.push_cycle = cycle;
  command.order = commands_pushed++;
  command.op_index = scoreboard.op_start(inv_of_command(command.first, command.last), cycle);
  commands.push_back(command);
endtask

// Remap a churn page and return the single-page fence that covers it
function automatic fence_req_t churn_fence(sys_page page, int kind);
  sys_space space = spaces[page.space];
  stamp();
  if (space.regime == REGIME_SINGLE) begin
    space.set_leaf(page, host_page(SIZE_4K), page.flags);
    return make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, space.piece_va(page), 1'b1, space.ctx.satp_asid);
  end
  if (kind == 1) begin
    space.set_g_leaf(page, host_page(SIZE_4K), page.g_flags);
    return make_fence(FENCE_HFENCE_GVMA, 1'b1, 1'b1, page.gpa, 1'b0, '0, 1'b1, space.ctx.hgatp_vmid);
  end
  begin
    pte_t flags = page.flags;
    flags.w = !flags.w;
    space.set_leaf(page, page.ppn, flags);
  end
  return make_fence(FENCE_HFENCE_VVMA, 1'b1, 1'b1, space.piece_va(page), 1'b1,
                    space.ctx.vsatp_asid, 1'b1, space.ctx.hgatp_vmid);
endfunction

// Single-page fence of a walk page, which changes nothing
function automatic fence_req_t walk_fence(sys_space space, sys_page page, int kind);
  bit global_op = coin();
  case (kind)
    0: return make_fence(FENCE_SFENCE_VMA, global_op, 1'b1, space.piece_va(page), 1'b1,
                         space.ctx.vsatp_asid);
    1: return make_fence(FENCE_HFENCE_GVMA, global_op, 1'b1, page.gpa, 1'b0, '0, 1'b1,
                         space.ctx.hgatp_vmid);
    default: return make_fence(FENCE_HFENCE_VVMA, global_op, 1'b1, space.piece_va(page), 1'b1,
                               space.ctx.vsatp_asid, 1'b1, space.ctx.hgatp_vmid);
  endcase
endfunction

// Walks from every core under single-page fences from every core and tag-policy commands
task automatic test_walk_op_stream();
  sys_space single;
  sys_space churn_guest;
  sys_space walk_space;
  sys_page single_churn[$];
  sys_page guest_churn[$];
  sys_page walk_pages[$];
  sys_lookup walks[$];
  int per_core;
  int stream_cycles;
  int next_walk[NumCores];
  int churn_next = 0;
  int fence_count = 0;
  int churn_fences = 0;
  int pushes = 0;
  int refused_pushes = 0;
  int tag_changes = 0;
  int late_walks = 0;
  int idle_cycles = 0;
  int ran_out = 0;
  int worst = 0;
  int worst_fence = 0;
  int worst_excess = -1000000;
  sys_fence sent_fences[$];
  sys_fence churn_last[2][16];
  bit stream_done = 0;
  longint stream_start;
  logic [ApbDataWidth-1:0] status;
  if (!$value$plusargs("walks_per_core=%d", per_core)) per_core = 160;
  if (!$value$plusargs("stream_cycles=%d", stream_cycles)) stream_cycles = 45000;
  start_test();
  axi_knobs.set_fixed_latency(ClosureLatency);
  set_ctrl_reg(1'b0, 1'b1);
  enable_tags();

  // Uncached two-stage walk pages, one 1 GiB region each, and pages that change
  walk_space = new_guest(AtpSv48, asid_t'(16'h0F30), AtpSv48, vmid_t'(14'h0F3));
  churn_guest = new_guest(AtpSv39, asid_t'(16'h0F31), AtpSv39, vmid_t'(14'h0F4));
  single = new_single(AtpSv39, asid_t'(16'h0F32));
  for (int i = 0; i < per_core * NumCores; i++) begin
    walk_pages.push_back(walk_space.map(vaddr_t'(64'h80_0000_0000) + vaddr_t'(i) * 64'h4000_0000 +
                                        vaddr_t'(i % 512) * 64'h20_1000, SIZE_4K,
                                        alp_pte_flags("VRWXAD"), host_page(SIZE_4K), SIZE_4K));
  end
  for (int i = 0; i < 16; i++) begin
    single_churn.push_back(single.map(vaddr_t'(64'h4000_0000) + vaddr_t'(i) * 64'h1000, SIZE_4K,
                                      alp_pte_flags("VRWXAD"), host_page(SIZE_4K)));
    guest_churn.push_back(churn_guest.map(vaddr_t'(64'h1000_0000) + vaddr_t'(i) * 64'h1000,
                                          SIZE_4K, alp_pte_flags("VRWXAD"), host_page(SIZE_4K),
                                          SIZE_4K));
  end
  scoreboard.forget_history();
  begin
    sys_page churn[$] = {single_churn, guest_churn};
    traffic_all(churn);
  end
  traffic_depth = 1;
  traffic_store_percent = 20;
  for (int core = 0; core < NumCores; core++) next_walk[core] = 0;

  phase($sformatf("%0d cycles of single-page fences from %0d cores and tag-policy commands, walks from every core, lookup bound %0d cycles",
                  stream_cycles, NumCores, OpStreamBound));
  traffic_on = 1;
  stream_start = cycle;
  fork
    // Keep two walks in flight on every core
    begin
      while (!stream_done) begin
        for (int core = 0; core < NumCores; core++) begin
          int open = 0;
          foreach (walks[i]) if (walks[i].core == core && !walks[i].answered) open++;
          while (open < 2 && next_walk[core] < per_core) begin
            sys_page page = walk_pages[core * per_core + next_walk[core]];
            if (open > 0) late_walks++;
            walks.push_back(push(core, next_walk[core] % 2, walk_space.piece_va(page, 0), ACC_LOAD,
                                 walk_space.ctx, 1'b0, "walk"));
            next_walk[core]++;
            open++;
          end
          if (next_walk[core] == per_core && open == 0) ran_out++;
        end
        @(posedge clk);
      end
    end

    // Keep every fence port busy with single-page fences
    begin
      while (cycle - stream_start < longint'(stream_cycles)) begin
        for (int core = 0; core < NumCores; core++) begin
          if (fence_queue[core].size() == 0) begin
            int kind = fence_count % 3;
            fence_req_t req;
            int slot = churn_next % 16;
            sys_fence fence;
            bit change = (fence_count % 2 == 0) &&
                (churn_last[kind > 0][slot] == null || churn_last[kind > 0][slot].acked);
            if (change) begin
              sys_page page = (kind == 0) ? single_churn[slot] : guest_churn[slot];
              req = churn_fence(page, kind);
              churn_next++;
              churn_fences++;
            end else begin
              req = walk_fence(walk_space, walk_pages[$urandom_range(walk_pages.size() - 1, 0)], kind);
            end
            fence = send_fence(core, req);
            sent_fences.push_back(fence);
            if (change) churn_last[kind > 0][slot] = fence;
            fence_count++;
          end
        end
        @(posedge clk);
      end
      stream_done = 1;
    end

    // Push tag-policy commands as fast as the queue takes them
    // A summary changes again only once the command taken after its last change has
    // completed, which keeps the tracker to one unsettled tag change at a time.
    begin
      sys_command settling = null;
      bit unsettled = 0;
      while (!stream_done) begin
        sys_page page = guest_churn[$urandom_range(15, 0)];
        ppn_t first = page.host & ~ppn_t'(PagesPer2M - 1);
        if (!unsettled && (settling == null || settling.done)) begin
          stamp();
          tags.set_region(region_of(page.host), random_attr());
          unsettled = 1;
          tag_changes++;
        end
        arm_command(first, 64'(PagesPer2M));
        repeat (6) begin
          sys_command command;
          try_command(first, 64'(PagesPer2M), command);
          if (command == null) begin
            refused_pushes++;
            continue;
          end
          pushes++;
          if (unsettled) begin
            settling = command;
            unsettled = 0;
          end
        end
        read_status(status);
      end
    end

    // Lookups answered within the bound, walks in flight throughout
    begin
      while (walks.size() == 0) @(posedge clk);
      while (!stream_done) begin
        int open = 0;
        foreach (walks[i]) if (!walks[i].answered) open++;
        if (open == 0) idle_cycles++;
        if (cycle % 256 == 0) void'(scoreboard.overdue(cycle, OpStreamBound));
        if (cycle % 10000 == 0) begin
          phase($sformatf("%0d walks sent, %0d fences and %0d commands taken so far", walks.size(),
                          fences_acked, pushes));
        end
        @(posedge clk);
      end
    end
  join
  traffic_on = 0;
  drain(OpStreamBound);
  drain_fences(OpStreamBound);
  wait_commands();

  // Every walk and every lookup answered within the bound
  foreach (walks[i]) begin
    int latency = int'(walks[i].answer_cycle - walks[i].accept_cycle);
    if (walks[i].answered && latency > worst) worst = latency;
    check(walks[i].answered && latency <= OpStreamBound,
          $sformatf("walk %0d of core %0d (va %h) answered %0d after %0d cycles, bound %0d", i,
                    walks[i].core, walks[i].req.vaddr, walks[i].answered, latency, OpStreamBound));
    check(walks[i].answered && !walks[i].seen.fault,
          $sformatf("walk %0d of core %0d answered %s", i, walks[i].core,
                    model.rsp_string(walks[i].seen)));
  end
  check(scoreboard.max_latency <= OpStreamBound,
        $sformatf("a lookup was answered after %0d cycles, bound %0d", scoreboard.max_latency,
                  OpStreamBound));
  foreach (sent_fences[i]) begin
    int latency = int'(sent_fences[i].ack_cycle - sent_fences[i].accept_cycle);
    int excess;
    int hold_bound;
    if (!sent_fences[i].acked) continue;
    excess = fence_wait_excess(sent_fences[i], sent_fences);
    hold_bound = completions_during(sent_fences[i]) * (StreamQuietCycles + StarveFillMargin);
    if (latency > worst_fence) worst_fence = latency;
    if (excess > worst_excess) worst_excess = excess;
    check(excess <= hold_bound,
          $sformatf("core %0d fence %s waited %0d cycles, %0d beyond the operations that completed meanwhile, bound %0d",
                    sent_fences[i].core, fence_string(sent_fences[i].req), latency, excess,
                    hold_bound));
  end
  check_starving_rules(StreamQuietCycles);
  check(late_walks > 0, "no walk started while an older walk of its core was in flight");
  check(idle_cycles == 0, $sformatf("no walk in flight for %0d cycles of the stream", idle_cycles));
  check(ran_out == 0, "a core ran out of walk pages before the stream ended");
  check(pushes > 0 && refused_pushes > 0,
        $sformatf("%0d commands taken and %0d refused, the queue was never held full", pushes,
                  refused_pushes));
  phase($sformatf("%0d walks, longest %0d cycles, %0d late walks; %0d fences (%0d with a change), %0d acknowledged, longest %0d cycles and at most %0d beyond the operations that completed meanwhile; %0d commands taken, %0d refused, %0d summary changes; longest lookup %0d cycles",
                  walks.size(), worst, late_walks, fence_count, churn_fences, fences_acked,
                  worst_fence, worst_excess, pushes, refused_pushes, tag_changes,
                  scoreboard.max_latency));

  // Changed pages read as they are now from every core
  phase("full flush and strict lookups of the changed pages");
  flush_everything(0);
  for (int core = 0; core < NumCores; core++) begin
    for (int i = 0; i < 16; i++) begin
      void'(probe(core, single_churn[i], ACC_LOAD, 0, "changed page", i % 2));
      void'(probe(core, guest_churn[i], ACC_LOAD, 0, "changed page", (i + 1) % 2));
    end
  end
  drain();
endtask

// Fresh 4 KiB pages of one slice for each core, with a warm table region each
task automatic park_pages(sys_space space, int per_core, ref vaddr_t pages[NumCores][$]);
  int next_region = 256;
  for (int core = 0; core < NumCores; core++) begin
    vaddr_t region = region_in_slice(0, next_region);
    sys_page warm = space.map(region, SIZE_4K, alp_pte_flags("VRWXAD"), host_page(SIZE_4K));
    void'(probe(core, warm, ACC_LOAD, 0, "warm the region", 0));
    for (int i = 1; i <= per_core; i++) begin
      sys_page page = space.map(region + vaddr_t'(i) * 64'h1000, SIZE_4K, alp_pte_flags("VRWXAD"),
                                host_page(SIZE_4K));
      pages[core].push_back(page.va);
    end
  end
endtask

// Misses of every core to one slice against slow memory, with watched target lookups
task automatic test_park_stream();
  sys_space space;
  vaddr_t pages[NumCores][$];
  sys_lookup targets[$];
  longint target_misses[$];
  int per_core;
  int target_count;
  int target_gap;
  int fence_core = NumCores - 1;
  bit with_fences = $test$plusargs("park_fences");
  bit every_core = $test$plusargs("fence_all");
  bit asid_only = $test$plusargs("fence_asid");
  string fence_text = "";
  int bound;
  int quiet;
  bit streaming = 1;
  int worst = 0;
  int fence_count = 0;
  longint misses_before[NumSlices];
  longint other_misses = 0;
  int sent = 0;
  int held_walks = (Cfg.NumWalkers < Cfg.SliceMissEntries) ? Cfg.NumWalkers : Cfg.SliceMissEntries;
  if (!$value$plusargs("pages_per_core=%d", per_core)) per_core = 400;
  if (!$value$plusargs("targets=%d", target_count)) target_count = 12;
  if (!$value$plusargs("target_gap=%d", target_gap)) target_gap = 1500;
  if (!$value$plusargs("quiet=%d", quiet)) quiet = ParkQuietCycles;
  if (!$value$plusargs("bound=%d", bound)) begin
    bound = StarveWaitCycles + (asid_only ? CommandOpCycles : ShootdownTarget) + 2 * quiet +
        StarveFillMargin;
  end
  start_test();
  space = new_single(AtpSv39, asid_t'(16'h0F40));
  park_pages(space, per_core + target_count, pages);
  drain();
  scoreboard.forget_history();
  axi_knobs.read_latency_min = 250;
  axi_knobs.read_latency_max = 400;
  axi_knobs.write_latency_min = 250;
  axi_knobs.write_latency_max = 400;
  busy_peak = 0;
  foreach (slice_misses[slice]) misses_before[slice] = slice_misses[slice];

  if (with_fences) begin
    fence_text = $sformatf(", %s fences from %s", asid_only ? "ASID" : "single-page",
                           every_core ? "every core" : "the last core");
  end
  phase($sformatf("%0d cores send misses to slice 0 against 250 to 400-cycle memory, %0d targets%s, bound %0d cycles",
                  NumCores, target_count, fence_text, bound));
  fork
    // Fresh pages on every port of every core, two queued on each
    begin
      while (streaming) begin
        for (int core = 0; core < NumCores; core++) begin
          for (int port = 0; port < PortsPerCore; port++) begin
            while (port_queue[core][port].size() < 2 && pages[core].size() > target_count) begin
              access_e access = (port == ItlbPort) ? ACC_FETCH : ACC_LOAD;
              void'(push(core, port, pages[core].pop_back() + vaddr_t'(8 * port), access, space.ctx,
                         1'b1, "stream"));
              sent++;
            end
          end
        end
        @(posedge clk);
      end
    end

    // One watched target at a time, from each core in turn
    begin
      wait_cycles(target_gap);
      for (int round = 0; round < target_count; round++) begin
        int core = round % NumCores;
        int port = round % DtlbLookupPorts;
        sys_lookup target = push(core, port, pages[core].pop_front(), ACC_LOAD, space.ctx, 1'b1,
                                 "target");
        longint misses_at;
        longint queued_at = cycle;
        void'(port_queue[core][port].pop_back());
        port_queue[core][port].push_front(target);
        wait_accepted(target, bound);
        misses_at = slice_misses[0];
        while (!target.answered && cycle - target.accept_cycle < longint'(bound)) begin
          @(posedge clk);
        end
        targets.push_back(target);
        target_misses.push_back(slice_misses[0] - misses_at);
        phase($sformatf("target %0d of core %0d: accepted %0d cycles after it was queued, %s after %0d cycles, %0d slice misses meanwhile",
                        round, core, target.accept_cycle - queued_at,
                        target.answered ? "answered" : "unanswered", cycle - target.accept_cycle,
                        slice_misses[0] - misses_at));
        wait_cycles(target_gap / 4);
      end
      streaming = 0;
    end

    // Back-to-back fences from the last core or all, of pages already answered or of the
    // whole ASID, which also covers every lookup and walk in flight
    begin
      while (with_fences && streaming) begin
        for (int core = every_core ? 0 : fence_core; core < NumCores; core++) begin
          if (fence_queue[core].size() == 0) begin
            void'(send_fence(core, make_fence(FENCE_SFENCE_VMA, 1'b1, !asid_only,
                                              pages[core][0] - vaddr_t'(64'h1000), 1'b1,
                                              space.ctx.satp_asid)));
            fence_count++;
          end
        end
        @(posedge clk);
      end
    end

    // Lookups answered within the bound
    begin
      while (streaming) begin
        if (cycle % 256 == 0) void'(scoreboard.overdue(cycle, bound));
        @(posedge clk);
      end
    end
  join
  drain(bound);
  drain_fences();

  // Every target within the bound, the slice full of walks, no miss in another slice
  foreach (targets[i]) begin
    int latency = int'(targets[i].answer_cycle - targets[i].accept_cycle);
    if (targets[i].answered && latency > worst) worst = latency;
    check(targets[i].answered && latency <= bound,
          $sformatf("target %0d of core %0d (va %h) answered %0d after %0d cycles, bound %0d", i,
                    targets[i].core, targets[i].req.vaddr, targets[i].answered, latency,
                    bound));
  end
  for (int slice = 1; slice < NumSlices; slice++) other_misses += slice_misses[slice] - misses_before[slice];
  check(targets.size() == target_count, $sformatf("%0d of %0d targets sent", targets.size(),
                                                  target_count));
  check(busy_peak >= held_walks,
        $sformatf("at most %0d walk contexts busy, the slice's miss entries never held %0d walks",
                  busy_peak, held_walks));
  check(other_misses == 0, $sformatf("%0d misses in slices other than slice 0", other_misses));
  check(scoreboard.max_latency <= bound,
        $sformatf("a lookup was answered after %0d cycles, bound %0d", scoreboard.max_latency,
                  bound));
  check_starving_rules(quiet);
  phase($sformatf("%0d stream lookups, %0d targets, longest target %0d cycles, longest lookup %0d cycles, %0d walk contexts busy at most, %0d fences, %0d slice misses",
                  sent, targets.size(), worst, scoreboard.max_latency, busy_peak, fence_count,
                  slice_misses[0] - misses_before[0]));
endtask

// One core keeps reading a page on one port while every core fences that page back to back
// The waiters of one fill replay one per cycle, so an operation that starts as soon as the
// fill is taken finds the later replays still holding their copies.
task automatic test_fence_spin();
  sys_space space;
  sys_page page;
  sys_page warm;
  sys_lookup spins[$];
  int spin_core = 0;
  int spin_port = 0;
  int stream_cycles;
  int latency;
  int quiet;
  int bound;
  int fence_count = 0;
  int worst = 0;
  int answered = 0;
  longint stream_start;
  bit streaming = 1;
  if (!$value$plusargs("stream_cycles=%d", stream_cycles)) stream_cycles = 60000;
  if (!$value$plusargs("latency=%d", latency)) latency = ClosureLatency;
  if (!$value$plusargs("quiet=%d", quiet)) quiet = StreamQuietCycles;
  bound = StarveWaitCycles + ShootdownTarget + 2 * quiet + StarveFillMargin;
  start_test();
  axi_knobs.set_fixed_latency(latency);
  space = new_single(AtpSv39, asid_t'(16'h0F50));
  warm = space.map(vaddr_t'(64'h6000_0000), SIZE_4K, alp_pte_flags("VRWXAD"), host_page(SIZE_4K));
  page = space.map(vaddr_t'(64'h6000_1000), SIZE_4K, alp_pte_flags("VRWXAD"), host_page(SIZE_4K));
  void'(probe(spin_core, warm, ACC_LOAD, 0, "warm the tables", spin_port));
  drain();
  scoreboard.forget_history();

  phase($sformatf("core %0d reads page %h on port %0d for %0d cycles while %0d cores fence it, %0d-cycle memory, bound %0d",
                  spin_core, page.va, spin_port, stream_cycles, NumCores, latency, bound));
  stream_start = cycle;
  fork
    // Keep the spinning port's queue full
    begin
      while (streaming) begin
        while (port_queue[spin_core][spin_port].size() < 2) begin
          spins.push_back(push(spin_core, spin_port, page.va +
                               vaddr_t'(8 * (spins.size() % 64)), ACC_LOAD, space.ctx, 1'b1, "spin"));
        end
        @(posedge clk);
      end
    end

    // Fence the page from every core as fast as the ports take fences
    begin
      while (cycle - stream_start < longint'(stream_cycles)) begin
        for (int core = 0; core < NumCores; core++) begin
          if (fence_queue[core].size() == 0) begin
            void'(send_fence(core, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, page.va, 1'b1,
                                              space.ctx.satp_asid)));
            fence_count++;
          end
        end
        @(posedge clk);
      end
      streaming = 0;
    end

    // Report progress and flag lookups past the bound
    begin
      while (streaming) begin
        if (cycle % 256 == 0) void'(scoreboard.overdue(cycle, bound));
        if ((cycle - stream_start) % 10000 == 0) begin
          phase($sformatf("%0d spin lookups sent, %0d fences, %0d acknowledged", spins.size(),
                          fence_count, fences_acked));
        end
        @(posedge clk);
      end
    end
  join
  for (int port = 0; port < PortsPerCore; port++) port_queue[spin_core][port].delete();
  drain(bound);
  drain_fences(bound);

  // Every spin lookup answered within the bound
  foreach (spins[i]) begin
    int latency = int'(spins[i].answer_cycle - spins[i].accept_cycle);
    if (spins[i].accept_cycle == 0) continue;
    if (spins[i].answered) answered++;
    if (spins[i].answered && latency > worst) worst = latency;
    check(spins[i].answered && latency <= bound,
          $sformatf("spin lookup %0d (va %h) answered %0d after %0d cycles, bound %0d", i,
                    spins[i].req.vaddr, spins[i].answered, latency, bound));
  end
  check(scoreboard.max_latency <= bound,
        $sformatf("a lookup was answered after %0d cycles, bound %0d", scoreboard.max_latency,
                  bound));
  check_starving_rules(quiet);
  check(answered > 0, "no spin lookup was answered");
  phase($sformatf("%0d spin lookups answered, longest %0d cycles; %0d fences, %0d acknowledged",
                  answered, worst, fence_count, fences_acked));
endtask
