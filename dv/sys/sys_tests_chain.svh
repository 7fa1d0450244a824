// Misses at the end of the lookup chain

// Misses the slice holds parked behind busy miss entries
localparam int SliceParkPlaces = 8;

// A gap this long between operations while one waits to start is a hold
localparam int HoldGapCycles = 64;

// Quiet time of the slow-walk operation stream, set above the longest wait seen after the
// last operation (4,329 cycles against 250 to 350-cycle memory)
localparam int SlowWalkQuietCycles = 8192;

// Longest run of cycles that each lookup port held valid without ready
int ready_wait_run[NumCores][PortsPerCore];
int ready_wait_peak[NumCores][PortsPerCore];

always @(posedge clk) begin
  if (rst_n) begin
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) begin
        bit valid;
        bit ready;
        if (port == ItlbPort) begin
          valid = harness.itlb_req_valid[core];
          ready = harness.itlb_req_ready[core];
        end else begin
          valid = harness.dtlb_req_valid[core][port];
          ready = harness.dtlb_req_ready[core][port];
        end
        if (valid && !ready) begin
          ready_wait_run[core][port]++;
          if (ready_wait_run[core][port] > ready_wait_peak[core][port]) begin
            ready_wait_peak[core][port] = ready_wait_run[core][port];
          end
        end else begin
          ready_wait_run[core][port] = 0;
        end
      end
    end
  end
end

function automatic void clear_ready_waits();
  for (int core = 0; core < NumCores; core++) begin
    for (int port = 0; port < PortsPerCore; port++) ready_wait_peak[core][port] = 0;
  end
endfunction

// Longest request-side wait of one core, or of every core
function automatic int ready_wait_max(int only_core = -1);
  int worst = 0;
  for (int core = 0; core < NumCores; core++) begin
    if (only_core >= 0 && core != only_core) continue;
    for (int port = 0; port < PortsPerCore; port++) begin
      if (ready_wait_peak[core][port] > worst) worst = ready_wait_peak[core][port];
    end
  end
  return worst;
endfunction

// Operations taken at the fence ports and the command queue, and started on the channel
longint ops_taken;
longint ops_started;
bit channel_busy;
bit channel_busy_at[longint];
longint op_starts[$];
int hold_run;
int hold_count;
int walk_hold_count;
int hold_peak;

function automatic bit apb_push_taken();
  return harness.apb_req.psel && harness.apb_req.penable && harness.apb_req.pwrite &&
      harness.apb_req.paddr[ApbAddrWidth-1:2] == RegCmdPush[ApbAddrWidth-1:2] &&
      harness.apb_req.pstrb[0] && harness.apb_req.pwdata[0] && harness.apb_rsp.pready &&
      !harness.apb_rsp.pslverr;
endfunction

// Age of the oldest lookup still waiting for its answer
function automatic longint oldest_wait();
  longint oldest = 0;
  foreach (scoreboard.outstanding[k]) begin
    if (cycle - scoreboard.outstanding[k].accept_cycle > oldest) begin
      oldest = cycle - scoreboard.outstanding[k].accept_cycle;
    end
  end
  return oldest;
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    channel_busy = 0;
    hold_run = 0;
  end else begin
    for (int core = 0; core < NumCores; core++) begin
      if (harness.fence_req_valid[core] && harness.fence_req_ready[core]) begin
        channel_busy_at[cycle] = channel_busy;
        if (harness.fence_req[core].op != FENCE_INVAL_IR) ops_taken++;
      end
    end
    if (apb_push_taken()) ops_taken++;
    if (events.shootdown_done) channel_busy = 0;
    if (events.shootdown_start) begin
      channel_busy = 1;
      ops_started++;
      op_starts.push_back(cycle);
    end

    // Classify a long gap by whether any lookup has reached its mark. Miss entries are never
    // older than their waiting lookups, so a hold without such a lookup is held for a walk.
    if (!channel_busy && ops_taken > ops_started) begin
      hold_run++;
      if (hold_run == HoldGapCycles) begin
        automatic longint oldest = oldest_wait();
        hold_count++;
        if (oldest < longint'(StarveWaitCycles - HoldGapCycles)) begin
          walk_hold_count++;
          if (walk_hold_count <= 4) begin
            phase($sformatf("operation held with no lookup at its mark (oldest waits %0d cycles)",
                            oldest));
          end
        end
      end
      if (hold_run > hold_peak) hold_peak = hold_run;
    end else begin
      hold_run = 0;
    end
  end
end

// Cycles in which a fence port offered nothing while the stream ran
bit fence_stream_on;
int fence_valid_gaps;
always @(posedge clk) begin
  if (rst_n && fence_stream_on) begin
    for (int core = 0; core < NumCores; core++) if (!harness.fence_req_valid[core]) fence_valid_gaps++;
  end
end

function automatic void clear_holds();
  hold_count = 0;
  walk_hold_count = 0;
  hold_peak = 0;
endfunction

// Operations that started while a fence waited, with one that ran at its acceptance
function automatic int ops_through(sys_fence fence);
  int count = 0;
  foreach (op_starts[i]) begin
    if (op_starts[i] >= fence.accept_cycle && op_starts[i] <= fence.ack_cycle) count++;
  end
  if (channel_busy_at.exists(fence.accept_cycle) && channel_busy_at[fence.accept_cycle]) count++;
  return count;
endfunction

// Slice of a lookup's address
function automatic int slice_of_lookup(alp_lookup lookup);
  return int'(alp_slice_of(lookup.req.vaddr[XlenWidth-1:PageOffsetWidth], NumSlices));
endfunction

// Lookups of a core that missed in its L1 and wait, accepted three or more cycles ago
function automatic int waiting_of(int core, output int slices_spanned);
  int count = 0;
  bit seen[NumSlices];
  slices_spanned = 0;
  foreach (scoreboard.outstanding[k]) begin
    alp_lookup lookup = scoreboard.outstanding[k];
    if (lookup.core != core || cycle - lookup.accept_cycle < 3) continue;
    count++;
    if (!seen[slice_of_lookup(lookup)]) begin
      seen[slice_of_lookup(lookup)] = 1;
      slices_spanned++;
    end
  end
  return count;
endfunction

// Misses of one slice that can have left the L1s: distinct pages of waiting lookups per core
// and TLB, at most as many as the TLB has miss entries
function automatic int slice_misses_open(int slice);
  bit pages[longint];
  int per_tlb[NumCores][2];
  int count = 0;
  foreach (scoreboard.outstanding[k]) begin
    alp_lookup lookup = scoreboard.outstanding[k];
    longint key;
    if (cycle - lookup.accept_cycle < 3 || slice_of_lookup(lookup) != slice) continue;
    key = (longint'(lookup.req.vaddr[XlenWidth-1:PageOffsetWidth]) << 4) |
        longint'(lookup.core << 1) | longint'(lookup.port == ItlbPort);
    if (pages.exists(key)) continue;
    pages[key] = 1;
    per_tlb[lookup.core][lookup.port == ItlbPort]++;
  end
  for (int core = 0; core < NumCores; core++) begin
    for (int tlb = 0; tlb < 2; tlb++) begin
      count += (per_tlb[core][tlb] < int'(Cfg.L1MissEntries)) ? per_tlb[core][tlb] : int'(Cfg.L1MissEntries);
    end
  end
  return count;
endfunction

// More misses open than the slice's miss entries, parked places and request links hold
function automatic int park_threshold();
  return int'(Cfg.SliceMissEntries) + SliceParkPlaces + NumCores * int'(Cfg.LinkDepth);
endfunction

// Fresh pages of slice 0 on every port of the listed cores, two queued on each
task automatic stream_slice_misses(sys_space space, ref vaddr_t pages[NumCores][$],
                                   input int first_core, input int keep, ref bit streaming,
                                   ref int sent);
  while (streaming) begin
    for (int core = first_core; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) begin
        while (port_queue[core][port].size() < 2 && pages[core].size() > keep) begin
          access_e access = (port == ItlbPort) ? ACC_FETCH : ACC_LOAD;
          void'(push(core, port, pages[core].pop_back() + vaddr_t'(8 * port), access, space.ctx,
                     1'b1, "stream"));
          sent++;
        end
      end
    end
    @(posedge clk);
  end
endtask

// Wait until a set of lookups is answered, or a bound passes
task automatic wait_answered(sys_lookup lookups[$], int bound);
  longint start = cycle;
  forever begin
    int open = 0;
    foreach (lookups[i]) if (!lookups[i].answered) open++;
    if (open == 0 || cycle - start >= longint'(bound)) break;
    @(posedge clk);
  end
endtask

// Misses parked in one slice under slow memory while one core's fill path is kept busy
// The busy core sends bursts in which many lookups wait on one page, so one fill starts a
// run of replays that holds its lookup ports while other fills arrive.
task automatic test_park_fill_busy();
  sys_space space;
  vaddr_t pages[NumCores][$];
  sys_lookup targets[$];
  int busy_core = 0;
  int per_core;
  int target_count;
  int target_gap;
  int bound;
  int quiet = ParkQuietCycles;
  bit streaming = 1;
  int sent = 0;
  int bursts = 0;
  int busy_lookups = 0;
  int worst_target = 0;
  int busy_waiting_peak = 0;
  int open_peak = 0;
  longint misses_before[NumSlices];
  longint other_misses = 0;
  int held_walks = (Cfg.NumWalkers < Cfg.SliceMissEntries) ? Cfg.NumWalkers : Cfg.SliceMissEntries;
  if (!$value$plusargs("pages_per_core=%d", per_core)) per_core = 400;
  if (!$value$plusargs("targets=%d", target_count)) target_count = 14;
  if (!$value$plusargs("target_gap=%d", target_gap)) target_gap = 1500;
  if (!$value$plusargs("bound=%d", bound)) begin
    bound = StarveWaitCycles + ShootdownTarget + 2 * quiet + StarveFillMargin;
  end
  start_test();
  space = new_single(AtpSv39, asid_t'(16'h0F60));
  park_pages(space, per_core + target_count, pages);
  drain();
  scoreboard.forget_history();
  axi_knobs.read_latency_min = 250;
  axi_knobs.read_latency_max = 400;
  axi_knobs.write_latency_min = 250;
  axi_knobs.write_latency_max = 400;
  busy_peak = 0;
  clear_ready_waits();
  foreach (slice_misses[slice]) misses_before[slice] = slice_misses[slice];

  phase($sformatf("%0d cores miss into slice 0 against 250 to 400-cycle memory, core %0d sends bursts of merged misses, %0d targets, bound %0d cycles",
                  NumCores, busy_core, target_count, bound));
  fork
    stream_slice_misses(space, pages, 1, target_count, streaming, sent);

    // Bursts of the busy core: one data page with ten lookups, three with two each, and two
    // fetches of each of four pages, more than its waiting entries hold
    begin
      while (streaming) begin
        vaddr_t data_pages[4];
        vaddr_t fetch_pages[4];
        sys_lookup burst[$];
        if (pages[busy_core].size() < 8 + target_count) break;
        foreach (data_pages[i]) data_pages[i] = pages[busy_core].pop_back();
        foreach (fetch_pages[i]) fetch_pages[i] = pages[busy_core].pop_back();
        for (int i = 0; i < 10; i++) begin
          burst.push_back(push(busy_core, i % 2, data_pages[0] + vaddr_t'(8 * i), ACC_LOAD,
                               space.ctx, 1'b1, "burst"));
        end
        for (int page = 1; page < 4; page++) begin
          for (int i = 0; i < 2; i++) begin
            burst.push_back(push(busy_core, i, data_pages[page] + vaddr_t'(8 * i), ACC_LOAD,
                                 space.ctx, 1'b1, "burst"));
          end
        end
        foreach (fetch_pages[page]) begin
          for (int i = 0; i < 2; i++) begin
            burst.push_back(push(busy_core, ItlbPort, fetch_pages[page] + vaddr_t'(4 * i),
                                 ACC_FETCH, space.ctx, 1'b1, "burst"));
          end
        end
        busy_lookups += burst.size();
        bursts++;
        wait_answered(burst, bound);
      end
    end

    // One watched target at a time, at the head of a port of the other cores
    begin
      wait_cycles(target_gap);
      for (int round = 0; round < target_count; round++) begin
        int core = 1 + round % (NumCores - 1);
        int port = round % DtlbLookupPorts;
        sys_lookup target = push(core, port, pages[core].pop_front(), ACC_LOAD, space.ctx, 1'b1,
                                 "target");
        longint queued_at = cycle;
        void'(port_queue[core][port].pop_back());
        port_queue[core][port].push_front(target);
        wait_accepted(target, bound);
        while (!target.answered && cycle - target.accept_cycle < longint'(bound)) begin
          @(posedge clk);
        end
        targets.push_back(target);
        phase($sformatf("target %0d of core %0d: accepted %0d cycles after it was queued, %s after %0d cycles",
                        round, core, target.accept_cycle - queued_at,
                        target.answered ? "answered" : "unanswered", cycle - target.accept_cycle));
        wait_cycles(target_gap / 4);
      end
      streaming = 0;
    end

    // Sample the misses open in slice 0 and the busy core's waiting lookups
    begin
      while (streaming) begin
        int spanned;
        int open = slice_misses_open(0);
        int waiting = waiting_of(busy_core, spanned);
        if (open > open_peak) open_peak = open;
        if (waiting > busy_waiting_peak) busy_waiting_peak = waiting;
        if (cycle % 256 == 0) void'(scoreboard.overdue(cycle, bound));
        wait_cycles(4);
      end
    end
  join
  drain(bound);

  // Every target and lookup within the bound, the slice full of parked misses
  foreach (targets[i]) begin
    int latency = int'(targets[i].answer_cycle - targets[i].accept_cycle);
    if (targets[i].answered && latency > worst_target) worst_target = latency;
    check(targets[i].answered && latency <= bound,
          $sformatf("target %0d of core %0d (va %h) answered %0d after %0d cycles, bound %0d", i,
                    targets[i].core, targets[i].req.vaddr, targets[i].answered, latency, bound));
  end
  for (int slice = 1; slice < NumSlices; slice++) other_misses += slice_misses[slice] - misses_before[slice];
  check(targets.size() == target_count, $sformatf("%0d of %0d targets sent", targets.size(),
                                                  target_count));
  check(scoreboard.answered == scoreboard.accepted,
        $sformatf("%0d lookups accepted, %0d answered", scoreboard.accepted, scoreboard.answered));
  check(scoreboard.max_latency <= bound,
        $sformatf("a lookup was answered after %0d cycles, bound %0d", scoreboard.max_latency,
                  bound));
  check(busy_peak >= held_walks,
        $sformatf("at most %0d walk contexts busy, the slice's miss entries never held %0d walks",
                  busy_peak, held_walks));
  check(open_peak > park_threshold(),
        $sformatf("at most %0d misses open in slice 0, not more than the %0d its entries, parked places and links hold",
                  open_peak, park_threshold()));
  check(busy_waiting_peak >= int'(Cfg.RespWaitEntries),
        $sformatf("core %0d had at most %0d lookups waiting, its %0d waiting entries were never full",
                  busy_core, busy_waiting_peak, Cfg.RespWaitEntries));
  check(bursts >= 4, $sformatf("only %0d bursts from core %0d", bursts, busy_core));
  check(other_misses == 0, $sformatf("%0d misses in slices other than slice 0", other_misses));
  check_starving_rules(quiet);
  phase($sformatf("%0d stream lookups, %0d bursts of core %0d (%0d lookups), %0d targets, longest target %0d cycles, longest lookup %0d cycles",
                  sent, bursts, busy_core, busy_lookups, targets.size(), worst_target,
                  scoreboard.max_latency));
  phase($sformatf("request side: longest valid without ready %0d cycles on core %0d, %0d on any core; %0d misses open in slice 0 at most, %0d walk contexts busy, %0d lookups of core %0d waiting at most",
                  ready_wait_max(busy_core), busy_core, ready_wait_max(), open_peak, busy_peak,
                  busy_waiting_peak, busy_core));
endtask

// Fence the page of an open walk, or remap a churn page and fence it
function automatic fence_req_t slow_walk_fence(sys_space walk_space, sys_lookup walks[$],
                                               sys_page walk_pages[$], int kind);
  sys_lookup open[$];
  sys_lookup chosen;
  sys_page page;
  int pick;
  foreach (walks[i]) if (!walks[i].answered && walks[i].accept_cycle != 0) open.push_back(walks[i]);
  if (open.size() == 0) return walk_fence(walk_space, walk_pages[0], kind);

  // Pick in steps, because Verilator stops on the index expression written as one
  pick = int'($urandom_range(open.size() - 1, 0));
  chosen = open[pick];
  page = walk_pages[chosen.label.atoi()];
  return walk_fence(walk_space, page, kind);
endfunction

// Slow two-stage walks under operations at the highest rate the ports take them
// Every core keeps its fence port full with single-page fences of open walks and of
// remapped pages, and the command queue is kept full, so a walk is restarted until it
// starves and the next operation is held for it.
task automatic test_slow_walk_ops();
  sys_space walk_space;
  sys_space churn_guest;
  sys_space single;
  sys_page walk_pages[$];
  sys_page single_churn[$];
  sys_page guest_churn[$];
  sys_lookup walks[$];
  sys_fence sent_fences[$];
  sys_fence churn_last[2][16];
  int per_core;
  int stream_cycles;
  int quiet = SlowWalkQuietCycles;
  int bound = StarveWaitCycles + CommandOpCycles + 2 * SlowWalkQuietCycles + StarveFillMargin;
  int next_walk[NumCores];
  int churn_next = 0;
  int fence_count = 0;
  int churn_fences = 0;
  int pushes = 0;
  int refused_pushes = 0;
  int worst = 0;
  int worst_fence = 0;
  int worst_fence_ops = 0;
  longint taken_before;
  longint started_before;
  int ran_out = 0;
  bit stream_done = 0;
  longint stream_start;
  logic [ApbDataWidth-1:0] status;
  if (!$value$plusargs("walks_per_core=%d", per_core)) per_core = 120;
  if (!$value$plusargs("stream_cycles=%d", stream_cycles)) stream_cycles = 60000;
  start_test();
  set_ctrl_reg(1'b0, 1'b1);

  // Uncached two-stage walk pages, one 1 GiB region each, and pages that change
  walk_space = new_guest(AtpSv48, asid_t'(16'h0F70), AtpSv48, vmid_t'(14'h0F7));
  churn_guest = new_guest(AtpSv39, asid_t'(16'h0F71), AtpSv39, vmid_t'(14'h0F8));
  single = new_single(AtpSv39, asid_t'(16'h0F72));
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
  axi_knobs.read_latency_min = 250;
  axi_knobs.read_latency_max = 350;
  axi_knobs.write_latency_min = 250;
  axi_knobs.write_latency_max = 350;
  clear_holds();

  phase($sformatf("%0d cycles of fences on every port and a full command queue over Sv48x4 walks against 250 to 350-cycle memory, lookup bound %0d cycles",
                  stream_cycles, bound));
  taken_before = ops_taken;
  started_before = ops_started;
  fence_valid_gaps = 0;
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
            int index = core * per_core + next_walk[core];
            sys_lookup walk = push(core, next_walk[core] % 2, walk_space.piece_va(walk_pages[index], 0),
                                   ACC_LOAD, walk_space.ctx, 1'b1, $sformatf("%0d", index));
            walks.push_back(walk);
            next_walk[core]++;
            open++;
          end
          if (next_walk[core] == per_core && open == 0) ran_out++;
        end
        @(posedge clk);
      end
    end

    // Keep two fences queued behind every fence port, so the port is valid in every cycle
    begin
      while (cycle - stream_start < longint'(stream_cycles)) begin
        for (int core = 0; core < NumCores; core++) begin
          while (fence_queue[core].size() < 2) begin
            int kind = fence_count % 3;
            int slot = churn_next % 16;
            fence_req_t req;
            sys_fence fence;
            bit change = (fence_count % 4 == 0) &&
                (churn_last[kind > 0][slot] == null || churn_last[kind > 0][slot].acked);
            if (change) begin
              req = churn_fence((kind == 0) ? single_churn[slot] : guest_churn[slot], kind);
              churn_next++;
              churn_fences++;
            end else begin
              req = slow_walk_fence(walk_space, walks, walk_pages, (kind == 0) ? 2 : kind);
            end
            fence = send_fence(core, req);
            sent_fences.push_back(fence);
            if (change) churn_last[kind > 0][slot] = fence;
            fence_count++;
          end
        end
        @(posedge clk);
        fence_stream_on = cycle - stream_start > 2;
      end
      fence_stream_on = 0;
      stream_done = 1;
    end

    // Push tag-policy commands over the host region of a walk page as fast as the queue
    // takes them
    begin
      while (!stream_done) begin
        sys_page page = walk_pages[$urandom_range(walk_pages.size() - 1, 0)];
        ppn_t first = page.host & ~ppn_t'(PagesPer2M - 1);
        arm_command(first, 64'(PagesPer2M));
        repeat (6) begin
          sys_command command;
          try_command(first, 64'(PagesPer2M), command);
          if (command == null) refused_pushes++;
          else pushes++;
        end
        read_status(status);
      end
    end

    // Report progress and flag lookups past the bound
    begin
      while (!stream_done) begin
        if (cycle % 256 == 0) void'(scoreboard.overdue(cycle, bound));
        if ((cycle - stream_start) % 10000 == 0) begin
          int done = 0;
          foreach (walks[i]) if (walks[i].answered) done++;
          phase($sformatf("%0d walks answered, %0d fences acknowledged, %0d commands taken, %0d holds (%0d for a walk)",
                          done, fences_acked, pushes, hold_count, walk_hold_count));
        end
        @(posedge clk);
      end
    end
  join
  traffic_on = 0;
  for (int core = 0; core < NumCores; core++) fence_queue[core].delete();
  drain(bound);
  drain_fences(bound);
  wait_commands(bound);

  // Every walk and lookup within the lookup bound, every fence within the fence bound
  foreach (walks[i]) begin
    int latency = int'(walks[i].answer_cycle - walks[i].accept_cycle);
    if (walks[i].accept_cycle == 0) continue;
    if (walks[i].answered && latency > worst) worst = latency;
    check(walks[i].answered && latency <= bound,
          $sformatf("walk of core %0d (va %h) answered %0d after %0d cycles, bound %0d",
                    walks[i].core, walks[i].req.vaddr, walks[i].answered, latency, bound));
  end
  check(scoreboard.max_latency <= bound,
        $sformatf("a lookup was answered after %0d cycles, bound %0d", scoreboard.max_latency,
                  bound));
  foreach (sent_fences[i]) begin
    int latency;
    int through;
    int fence_bound;
    if (!sent_fences[i].accepted) continue;
    latency = int'(sent_fences[i].ack_cycle - sent_fences[i].accept_cycle);
    through = ops_through(sent_fences[i]);
    fence_bound = through * (quiet + CommandOpCycles + StarveFillMargin);
    if (sent_fences[i].acked && latency > worst_fence) begin
      worst_fence = latency;
      worst_fence_ops = through;
    end
    check(sent_fences[i].acked && latency <= fence_bound,
          $sformatf("core %0d fence %s acknowledged %0d after %0d cycles with %0d operations started, bound %0d",
                    sent_fences[i].core, fence_string(sent_fences[i].req), sent_fences[i].acked,
                    latency, through, fence_bound));
  end
  check_starving_rules(quiet);
  check(walk_hold_count > 0, "no operation was held while no lookup had reached its mark, so no walk starved");
  check(fence_valid_gaps == 0,
        $sformatf("a fence port offered nothing in %0d core-cycles of the stream", fence_valid_gaps));
  check(ops_taken - taken_before == ops_started - started_before,
        $sformatf("%0d operations taken at the ports and %0d started", ops_taken - taken_before,
                  ops_started - started_before));
  check(refused_pushes > 0, "the command queue was never full");
  phase($sformatf("%0d walks, longest %0d cycles; %0d fences (%0d with a change), longest %0d cycles with %0d operations started, %0d commands taken, %0d refused; %0d holds, %0d with no lookup at its mark, longest gap %0d cycles; longest lookup %0d cycles, %0d cores ran out of walk pages",
                  walks.size(), worst, fence_count, churn_fences, worst_fence, worst_fence_ops,
                  pushes, refused_pushes, hold_count, walk_hold_count, hold_peak,
                  scoreboard.max_latency, ran_out));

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

// Fresh 4 KiB pages, one in each slice, in regions of their own
function automatic void slice_spread(sys_space space, pte_t flags, ref int next_region,
                                     ref sys_page pages[$]);
  for (int slice = 0; slice < NumSlices; slice++) begin
    vaddr_t va = region_in_slice(slice, next_region) + vaddr_t'($urandom_range(511, 0)) * 64'h1000;
    pages.push_back(space.map(va, SIZE_4K, flags, host_page(SIZE_4K)));
  end
endfunction

// Fills from every slice to one core whose waiting entries are full
// With three ports offering misses the waiting lookups stop at fifteen. Random waiter counts
// per page and random memory latency let fills free a few entries at a time, which fills the
// sixteenth in some of the walk rounds.
// Odd rounds answer from the slices, after another core has brought the pages in with
// shared IDs, and even rounds from walks that start together against 40 to 120-cycle memory.
task automatic test_slice_fan_in();
  sys_space space;
  sys_space background;
  sys_page busy_pages[$];
  int core = 0;
  int rounds;
  int next_region = 1024;
  int quiet = StreamQuietCycles;
  int bound = StarvedWalkBound;
  int full_rounds = 0;
  int waiting_peak = 0;
  int spread_peak = 0;
  int lookups = 0;
  int worst = 0;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 48;
  start_test();
  set_ctrl_reg(1'b0, 1'b1);
  space = new_single(AtpSv39, asid_t'(16'h0F80));
  background = new_single(AtpSv39, asid_t'(16'h0F81));

  // Slice hits from the other cores, over more pages than an L1 holds
  for (int i = 0; i < 64; i++) slice_spread(background, alp_pte_flags("VRWXAD"), next_region, busy_pages);
  for (int i = 0; i < busy_pages.size(); i++) begin
    void'(probe(1 + i % (NumCores - 1), busy_pages[i], ACC_LOAD, 0, "warm", i % 2));
  end
  drain();
  scoreboard.forget_history();
  for (int other = 2; other < NumCores; other++) traffic_pages[other] = busy_pages;
  traffic_depth = 2;
  traffic_store_percent = 0;
  axi_knobs.read_latency_min = 40;
  axi_knobs.read_latency_max = 120;
  clear_ready_waits();

  phase($sformatf("%0d rounds of lookups from core %0d to two data pages and one fetch page of each of %0d slices, more than its %0d waiting entries, with slice hits from %0d other cores, bound %0d cycles",
                  rounds, core, NumSlices, Cfg.RespWaitEntries, NumCores - 2, bound));
  traffic_on = 1;
  for (int round = 0; round < rounds; round++) begin
    sys_page data_pages[$];
    sys_page fetch_pages[$];
    sys_lookup burst[$];
    bit from_slices = (round % 2 == 1);
    bit full = 0;
    longint start;
    slice_spread(space, alp_pte_flags("VRWXAD"), next_region, data_pages);
    slice_spread(space, alp_pte_flags("VRWXAD"), next_region, data_pages);
    slice_spread(space, alp_pte_flags("VRWXAD"), next_region, fetch_pages);

    // Bring the pages into their slices through core 1
    if (from_slices) begin
      sys_lookup warm[$];
      foreach (data_pages[i]) warm.push_back(probe(1, data_pages[i], ACC_LOAD, 0, "warm", 0));
      foreach (fetch_pages[i]) warm.push_back(probe(1, fetch_pages[i], ACC_FETCH, 0, "warm"));
      wait_answered(warm, bound);
    end

    // Data pages with one to four lookups each and fetch pages with two to six, in random
    // order on each port, so that fills free a few waiting entries at a time
    foreach (data_pages[page]) begin
      int count = $urandom_range(6, 1);
      for (int i = 0; i < count; i++) begin
        burst.push_back(push(core, $urandom_range(1, 0), data_pages[page].va + vaddr_t'(8 * i),
                             ACC_LOAD, space.ctx, 1'b1, "fan-in"));
      end
    end
    foreach (fetch_pages[page]) begin
      int count = $urandom_range(8, 2);
      for (int i = 0; i < count; i++) begin
        burst.push_back(push(core, ItlbPort, fetch_pages[page].va + vaddr_t'(4 * i), ACC_FETCH,
                             space.ctx, 1'b1, "fan-in"));
      end
    end
    for (int port = 0; port < PortsPerCore; port++) port_queue[core][port].shuffle();
    lookups += burst.size();

    // Watch the waiting lookups until the burst is answered
    start = cycle;
    forever begin
      int open = 0;
      int spanned;
      int waiting = waiting_of(core, spanned);
      if (waiting > waiting_peak) waiting_peak = waiting;
      if (waiting >= int'(Cfg.RespWaitEntries) && spanned > spread_peak) spread_peak = spanned;
      if (waiting >= int'(Cfg.RespWaitEntries) && spanned == NumSlices) full = 1;
      foreach (burst[i]) if (!burst[i].answered) open++;
      if (open == 0 || cycle - start >= longint'(bound)) break;
      @(posedge clk);
    end
    foreach (burst[i]) begin
      int latency = int'(burst[i].answer_cycle - burst[i].accept_cycle);
      if (burst[i].answered && latency > worst) worst = latency;
      check(burst[i].answered && latency <= bound,
            $sformatf("round %0d: lookup of va %h answered %0d after %0d cycles, bound %0d", round,
                      burst[i].req.vaddr, burst[i].answered, latency, bound));
    end
    full_rounds += full;
    if (round % 8 == 0) begin
      phase($sformatf("round %0d (%s): %0d lookups answered within %0d cycles, waiting entries %sfull across every slice",
                      round, from_slices ? "slice hits" : "walks", burst.size(), cycle - start,
                      full ? "" : "not "));
    end
  end
  traffic_on = 0;
  drain(bound);

  check(8 * full_rounds >= rounds,
        $sformatf("the waiting entries of core %0d were full with misses of every slice in only %0d of %0d rounds",
                  core, full_rounds, rounds));
  check(scoreboard.max_latency <= bound,
        $sformatf("a lookup was answered after %0d cycles, bound %0d", scoreboard.max_latency,
                  bound));
  check_starving_rules(quiet);
  phase($sformatf("%0d lookups of core %0d, longest %0d cycles; %0d of %0d rounds with every waiting entry full across %0d slices, %0d waiting at most; longest valid without ready %0d cycles on core %0d; longest lookup %0d cycles",
                  lookups, core, worst, full_rounds, rounds, NumSlices, waiting_peak,
                  ready_wait_max(core), core, scoreboard.max_latency));
endtask

// Stores of one core with mixed privilege and SUM to one page while misses park in its slice
// Whether the page ends with D set comes from the model: it is set when any of the stores
// would set it walking the page on its own.
task automatic store_park_round(int round, sys_space space, sys_page page, int core,
                                int store_count, output bit overlapped, output bit parked);
  string name = $sformatf("round %0d", round);
  paddr_t leaf = leaf_word(space, page);
  int updates_before = updates_of(leaf);
  int updates;
  bit expect_dirty = 0;
  sys_lookup stores[$];
  string kinds = "";
  pte_t pte = pte_t'(mem.read64(leaf));
  check(!pte.d, $sformatf("%s: leaf %h has D set before the round", name, leaf));
  overlapped = 1;
  parked = 0;

  // Send the stores a random 1 to 60 cycles apart, each with its own privilege and SUM
  for (int i = 0; i < store_count; i++) begin
    priv_e priv = ($urandom_range(2, 0) == 0) ? PRIV_U : PRIV_S;
    bit sum = (priv == PRIV_S) && coin();
    access_e access = ($urandom_range(3, 0) == 0) ? ACC_AMO : ACC_STORE;
    sys_lookup store = store_as(core, i % 2, space, page, priv, sum, priv_name(priv, sum));
    lookup_rsp_t expected;
    store.req.access = access;
    expected = model.predict(store.req, scoreboard.ctrl, core_id_t'(core));
    foreach (model.updates[u]) begin
      pte_t written = pte_t'(model.updates[u].new_pte);
      if (model.updates[u].addr == leaf && written.d) expect_dirty = 1;
    end
    kinds = {kinds, (i > 0) ? ", " : "", store.label, (access == ACC_AMO) ? " AMO" : " store",
             expected.fault ? $sformatf(" (cause %0d)", expected.cause) : ""};
    stores.push_back(store);
    wait_accepted(store);
    if (i == 0) parked = slice_misses_open(0) > park_threshold();
    if (i > 0 && stores[0].answered) overlapped = 0;
    if (i + 1 < store_count) wait_cycles($urandom_range(60, 1));
  end
  wait_answered(stores, ParkQuietCycles);
  updates = updates_of(leaf) - updates_before;
  pte = pte_t'(mem.read64(leaf));
  phase($sformatf("%s: %s page %h: %s; D %0d, %0d AtomicCompares, latencies %0d to %0d cycles%s%s",
                  name, space.name, page.va, kinds, pte.d, updates,
                  stores[0].answer_cycle - stores[0].accept_cycle,
                  stores[$].answer_cycle - stores[$].accept_cycle,
                  overlapped ? "" : ", first store answered early", parked ? "" : ", slice not full"));

  // Every store answered, D and the updates as the model says
  foreach (stores[i]) begin
    check(stores[i].answered, $sformatf("%s: %s store unanswered", name, stores[i].label));
  end
  check(pte.d == expect_dirty,
        $sformatf("%s: leaf %h has D %0d after the stores, the model expects %0d", name, leaf,
                  pte.d, expect_dirty));
  check(expect_dirty ? (updates >= 1) : (updates == 0),
        $sformatf("%s: %0d AtomicCompares of leaf %h where the model %s D", name, updates, leaf,
                  expect_dirty ? "sets" : "never sets"));
endtask

task automatic test_store_priv_park();
  sys_space space;
  sys_space sv39;
  sys_space two;
  vaddr_t pages[NumCores][$];
  sys_page store_pages[$];
  int rounds;
  int next_region = 4096;
  int bound;
  int quiet = ParkQuietCycles;
  int overlapped_rounds = 0;
  int parked_rounds = 0;
  int dirty_rounds = 0;
  int sent = 0;
  bit streaming = 1;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 32;
  bound = StarveWaitCycles + ShootdownTarget + 2 * quiet + StarveFillMargin;
  start_test();
  space = new_single(AtpSv39, asid_t'(16'h0F90));
  sv39 = new_single(AtpSv39, asid_t'(16'h0F91));
  two = new_guest(AtpSv39, asid_t'(16'h0F92), AtpSv39, vmid_t'(14'h0F9));
  park_pages(space, 600, pages);

  // User and supervisor pages with A set and D clear in slice 0, a quarter of them two-stage
  for (int round = 0; round < rounds; round++) begin
    bit guest = round >= rounds - rounds / 4;
    sys_space target = guest ? two : sv39;
    vaddr_t va = region_in_slice(0, next_region) + vaddr_t'($urandom_range(511, 1)) * 64'h1000;
    store_pages.push_back(target.map(va, SIZE_4K, alp_pte_flags(coin() ? "VRWUA" : "VRWA"),
                                     host_page(SIZE_4K), SIZE_4K));
    void'(probe(0, target.map(va & ~vaddr_t'(64'hFFF) ^ vaddr_t'(64'h1000), SIZE_4K,
                              alp_pte_flags("VRWAD"), host_page(SIZE_4K), SIZE_4K),
                ACC_LOAD, 0, "warm the tables"));
  end
  drain();
  scoreboard.forget_history();
  axi_knobs.read_latency_min = 250;
  axi_knobs.read_latency_max = 400;
  axi_knobs.write_latency_min = 250;
  axi_knobs.write_latency_max = 400;
  busy_peak = 0;

  phase($sformatf("%0d rounds of two or three stores from core 0 with mixed privilege and SUM while cores 1 to %0d miss into slice 0, bound %0d cycles",
                  rounds, NumCores - 1, bound));
  fork
    stream_slice_misses(space, pages, 1, 0, streaming, sent);
    begin
      longint start = cycle;
      while (slice_misses_open(0) <= park_threshold() && cycle - start < 20000) wait_cycles(8);
      phase($sformatf("%0d misses open in slice 0 after %0d cycles", slice_misses_open(0),
                      cycle - start));
      for (int round = 0; round < rounds; round++) begin
        bit guest = round >= rounds - rounds / 4;
        bit overlapped;
        bit parked;
        pte_t pte;
        store_park_round(round, guest ? two : sv39, store_pages[round], 0, $urandom_range(3, 2),
                         overlapped, parked);
        overlapped_rounds += overlapped;
        parked_rounds += parked;
        pte = pte_t'(mem.read64(leaf_word(guest ? two : sv39, store_pages[round])));
        dirty_rounds += pte.d;
      end
      streaming = 0;
    end
    begin
      while (streaming) begin
        if (cycle % 256 == 0) void'(scoreboard.overdue(cycle, bound));
        @(posedge clk);
      end
    end
  join
  drain(bound);

  check(2 * overlapped_rounds >= rounds,
        $sformatf("the first store was still out when the later ones were taken in only %0d of %0d rounds",
                  overlapped_rounds, rounds));
  check(2 * parked_rounds >= rounds,
        $sformatf("slice 0 had more than %0d misses open at the first store in only %0d of %0d rounds",
                  park_threshold(), parked_rounds, rounds));
  check(dirty_rounds > 0 && dirty_rounds < rounds,
        $sformatf("%0d of %0d rounds set D, so the rounds never mixed both outcomes", dirty_rounds,
                  rounds));
  check(scoreboard.max_latency <= bound,
        $sformatf("a lookup was answered after %0d cycles, bound %0d", scoreboard.max_latency,
                  bound));
  check_starving_rules(quiet);
  phase($sformatf("%0d rounds, %0d with D set, %0d with the stores overlapping, %0d with slice 0 full at the first store; %0d stream lookups, %0d walk contexts busy at most, longest lookup %0d cycles",
                  rounds, dirty_rounds, overlapped_rounds, parked_rounds, sent, busy_peak,
                  scoreboard.max_latency));
endtask
