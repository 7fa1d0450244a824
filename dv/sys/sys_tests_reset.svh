// Reset tests

// Reset in the middle of fences, commands and lookups, then a lookup, a fence
// and an APB access in the first cycle after reset
task automatic test_reset();
  sys_page pages[$];
  int rounds;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 5;
  start_test();
  build_fence_world(pages);
  scoreboard.forget_history();
  traffic_all(pages);
  traffic_depth = 2;
  for (int round = 0; round < rounds; round++) begin
    sys_lookup first_lookup;
    sys_lookup first_lookups[$];
    sys_fence first_fence;
    sys_command command;
    logic [ApbDataWidth-1:0] value;
    bit slverr;
    longint release_cycle;
    int held;

    // Traffic, tagging, fences from every core and queued commands
    phase($sformatf("round %0d: traffic, fences and tag-policy commands", round));
    if (round % 2 == 1) program_tag_table(SummaryBase, 64'(TagRegions), 1'b1);
    traffic_on = 1;
    for (int core = 0; core < NumCores; core++) begin
      for (int i = 0; i < 3; i++) void'(send_fence(core, random_fence(pages)));
      if (core % 2 == 0) void'(send_fence(core, make_fence(FENCE_INVAL_IR, 1'b0)));
    end
    for (int i = 0; i < 3; i++) begin
      push_command(DataFirst + ppn_t'(i * PagesPer1G), 64'(PagesPer1G), slverr, command);
    end
    wait_cycles($urandom_range(60, 5));
    read_status(value);
    phase($sformatf("round %0d: reset with %0d lookups, %0d fences and %0d commands outstanding (status %h)",
                    round, scoreboard.pending(), fences_pending(), commands.size(), value));

    // Reset, at a rising edge or in the middle of a cycle
    traffic_on = 0;
    present_in_reset = 1;
    if (round % 2 == 0) begin
      rst_n <= 1'b0;
      @(posedge clk);
    end else begin
      @(negedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
    end
    held = 2 + round % 3;
    repeat (held) @(posedge clk);

    // Drop what the reset lost and change tables while it is held
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) begin
        port_queue[core][port].delete();
        presented[core][port] = null;
      end
      fence_queue[core].delete();
      fence_presented[core] = null;
    end
    forget_in_flight();
    stamp();
    for (int i = 0; i < 3; i++) begin
      string what;
      void'(mutate_page(pages[$urandom_range(pages.size() - 2, 0)], what));
      phase($sformatf("round %0d: during reset, %s", round, what));
    end
    scoreboard.forget_history();
    first_lookups.delete();
    for (int core = 0; core < NumCores; core++) begin
      for (int port = 0; port < PortsPerCore; port++) begin
        sys_page page = pages[(round + core + port) % (pages.size() - 1)];
        first_lookups.push_back(probe(core, page, (port == ItlbPort) ? ACC_FETCH : ACC_LOAD, -1,
                                      "first cycle after reset", port));
      end
    end
    first_lookup = first_lookups[0];
    first_fence = send_fence(round % NumCores, make_fence(FENCE_SFENCE_VMA, 1'b1));
    @(posedge clk);

    // Release: the lookup and the fence are already valid, APB starts its setup phase
    release_cycle = cycle;
    rst_n <= 1'b1;
    reg_read(RegCtrl, value, slverr);
    present_in_reset = 0;
    check(!slverr && value == '0, $sformatf("CTRL read in the first cycles after reset: %h error %0b",
                                            value, slverr));
    read_status(value);
    check(value == '0, $sformatf("CMD_STATUS %h after reset", value));
    drain();
    wait_fence(first_fence);
    foreach (first_lookups[i]) begin
      check(first_lookups[i].answered && first_lookups[i].accept_cycle == release_cycle + 1,
            $sformatf("core %0d port %0d lookup valid in the first cycle after reset accepted in cycle %0d, reset ended in %0d",
                      first_lookups[i].core, first_lookups[i].port, first_lookups[i].accept_cycle,
                      release_cycle));
    end
    phase($sformatf("round %0d: first lookup accepted %0d cycles after release, fence accepted after %0d and acknowledged after %0d",
                    round, first_lookup.accept_cycle - release_cycle,
                    first_fence.accept_cycle - release_cycle, first_fence.ack_cycle - release_cycle));

    // Nothing cached survives: every page reads as the tables are now
    probe_all(pages, "after reset");
    drain();
  end
  phase("traffic after the last reset");
  traffic_on = 1;
  for (int i = 0; i < 10; i++) begin
    sys_fence fence;
    fence_and_wait($urandom_range(NumCores - 1, 0), random_fence(pages), fence);
  end
  traffic_on = 0;
  drain();
  drain_fences();
  check(reset_checks > 0, "no cycle was checked in reset");
endtask
