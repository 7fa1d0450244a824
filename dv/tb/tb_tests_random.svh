// Random and reset tests

// Random spaces of every regime and page size
typedef alp_space space_list_t[$];

function automatic space_list_t build_random_spaces(int pages_each);
  alp_space spaces[$];
  for (int i = 0; i < 7; i++) begin
    alp_space space = new(mem, pool);
    alp_page_pool guest_tables = new(ppn_t'(44'h10000 + 44'h10000 * i), 64'h10000);
    case (i)
      0: space.bare(PRIV_M);
      1: space.single(AtpSv39, asid_t'($urandom));
      2: space.single(AtpSv48, asid_t'($urandom));
      3: space.single(AtpSv39, asid_t'($urandom), PRIV_S, 1'b0);
      4: space.guest(AtpSv39, asid_t'($urandom), AtpSv39, vmid_t'($urandom), guest_tables);
      5: space.guest(AtpSv48, asid_t'($urandom), AtpSv48, vmid_t'($urandom), guest_tables);
      default: space.guest(AtpBare, '0, AtpSv39, vmid_t'($urandom), guest_tables);
    endcase
    if (i != 0) begin
      for (int page = 0; page < pages_each; page++) begin
        int draw = $urandom_range(99, 0);
        page_size_e size = draw < 60 ? SIZE_4K : draw < 75 ? SIZE_64K : draw < 92 ? SIZE_2M :
            SIZE_1G;
        page_size_e g_size = ($urandom_range(1, 0) == 0) ? SIZE_4K : SIZE_2M;
        pte_t leaf = alp_pte_flags("VRAD");
        pte_t g_leaf = alp_pte_flags("VRUAD");
        leaf.w = $urandom_range(3, 0) != 0;
        leaf.x = $urandom_range(1, 0);
        leaf.u = $urandom_range(1, 0);
        leaf.a = $urandom_range(7, 0) != 0;
        leaf.d = $urandom_range(3, 0) != 0;
        leaf.v = $urandom_range(31, 0) != 0;
        g_leaf.w = $urandom_range(7, 0) != 0;
        g_leaf.x = $urandom_range(3, 0) != 0;
        g_leaf.a = $urandom_range(7, 0) != 0;
        g_leaf.d = $urandom_range(3, 0) != 0;
        space.map_page(space.random_va(size), random_ppn(), size, leaf, g_size, g_leaf);
      end
    end
    spaces.push_back(space);
  end
  return spaces;
endfunction

// Random lookup in a random space with random privilege and status bits
function automatic void push_random_lookup(alp_space spaces[$], int core);
  alp_space space = spaces[$urandom_range(spaces.size() - 1, 0)];
  xlate_ctx_t ctx = space.ctx;
  vaddr_t va;
  if (ctx.priv != PRIV_M) begin
    ctx.priv = $urandom_range(1, 0) ? PRIV_U : PRIV_S;
    ctx.sum = $urandom_range(1, 0);
    ctx.mxr = $urandom_range(3, 0) == 0;
    ctx.vs_sum = $urandom_range(1, 0);
    ctx.vs_mxr = $urandom_range(3, 0) == 0;
  end
  if (space.pages.size() == 0 || $urandom_range(19, 0) == 0) begin
    va = space.pages.size() == 0 ? vaddr_t'({$urandom_range(15, 0), $urandom}) :
        space.random_va(SIZE_4K);
  end else begin
    va = space.random_lookup_va();
  end
  if (ctx.virt && $urandom_range(7, 0) == 0) begin
    void'(push(core, int'($urandom_range(DtlbLookupPorts - 1, 0)), va, ACC_LOAD, ctx, 1'b1));
  end else begin
    push_random_port(core, va, random_access(), ctx);
  end
endfunction

// Random traffic over every regime on fixed seeds
// With +errors the subordinate and the check port fail accesses at random;
// an access fault is then accepted in place of the predicted response.
task automatic test_random();
  alp_space spaces[$];
  int lookups;
  if (!$value$plusargs("lookups=%d", lookups)) lookups = 3000;
  start_test();
  spaces = build_random_spaces(40);
  if ($test$plusargs("errors")) begin
    axi_knobs.error_permille = 20;
    chk_knobs.deny_permille = 10;
    sb.access_faults_ok = 1;
  end
  axi_knobs.read_latency_max = 40;
  axi_knobs.ar_ready_percent = 70;
  axi_knobs.response_gap_max = 4;
  chk_knobs.latency_max = 6;
  chk_knobs.ready_percent = 70;
  bubble_percent = 30;
  for (int i = 0; i < lookups; i++) begin
    push_random_lookup(spaces, int'($urandom_range(NumCores - 1, 0)));
    if (i % 500 == 499) begin
      phase($sformatf("%0d lookups queued, %0d answered", i + 1, sb.answered));
      while (queued() > 200) wait_cycles(16);
    end
  end
  drain();
  check(sb.answered == lookups, $sformatf("%0d answered of %0d", sb.answered, lookups));
  if (sb.access_faults_ok) begin
    $display("%s: %0d access faults from injected errors", test_name, sb.injected_faults);
    check(sb.injected_faults > 0, "no injected error reached a response");
  end
endtask

// Reset in mid-traffic, then a lookup in the first cycle after reset
task automatic test_reset();
  alp_space spaces[$];
  start_test();
  spaces = build_random_spaces(24);
  axi_knobs.read_latency_max = 60;
  for (int round = 0; round < 4; round++) begin
    alp_lookup first;
    longint release_cycle;
    phase($sformatf("round %0d: traffic", round));
    for (int i = 0; i < 60 * NumCores; i++) push_random_lookup(spaces, i % NumCores);
    wait_cycles(50 + $urandom_range(300, 0));
    phase($sformatf("round %0d: reset with %0d lookups pending, %0d AXI transactions open", round,
                    sb.pending(), u_axi.outstanding()));
    rst_n <= 1'b0;
    wait_cycles(3);
    sb.clear();
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) port_queue[core][port].delete();
    end
    first = push(round % NumCores, 0, spaces[1].random_lookup_va(), ACC_LOAD, spaces[1].ctx);
    present_in_reset = 1;
    @(posedge clk);
    release_cycle = cycle;
    rst_n <= 1'b1;
    @(posedge clk);
    present_in_reset = 0;
    drain();
    check(first.answered && first.accept_cycle == release_cycle + 1,
          $sformatf("lookup presented in the first cycle after reset accepted in cycle %0d, reset ended in %0d",
                    first.accept_cycle, release_cycle));
  end
  phase("traffic after the last reset");
  for (int i = 0; i < 100 * NumCores; i++) push_random_lookup(spaces, i % NumCores);
  drain();
endtask
