// Tag policy and register tests

// Random tag attributes with a legal granule
function automatic tag_attr_t random_attr();
  return alp_tag_attr(tag_mode_e'($urandom_range(3, 0)), tag_granule_e'($urandom_range(2, 0)),
                      1'($urandom_range(1, 0)));
endfunction

// Push a command and wait until CMD_STATUS counts it
task automatic command_and_wait(ppn_t first, longint unsigned count, string label);
  bit slverr;
  sys_command command;
  push_command(first, count, slverr, command);
  check(!slverr, $sformatf("push of %s refused", label));
  wait_commands();
  if (command != null) begin
    phase($sformatf("%s: pages %h..%h counted %0d cycles after the push", label, command.first,
                    command.last, command.seen_done_cycle - command.push_cycle));
  end
endtask

// Strict loads of pages overlapping a host range, from every core
// Strict lookups hold only while nothing changes, so background traffic
// pauses until they are answered.
task automatic probe_range(sys_page pages[$], ppn_t first, ppn_t last, string label);
  bit traffic_was_on = traffic_on;
  traffic_on = 0;
  probe_range_lookups(pages, first, last, label);
  drain();
  traffic_on = traffic_was_on;
endtask

function automatic void probe_range_lookups(sys_page pages[$], ppn_t first, ppn_t last,
                                            string label);
  foreach (pages[i]) begin
    ppn_t base = pages[i].host & ~ppn_t'(alp_size_pages(pages[i].size) - 1);
    ppn_t top = base + ppn_t'(alp_size_pages(pages[i].size) - 1);
    if (pages[i].has_g) begin
      base = pages[i].host & ~ppn_t'(alp_size_pages(pages[i].g_size) - 1);
      top = base + ppn_t'(alp_size_pages(pages[i].g_size) - 1);
    end
    if (top < first || base > last) continue;
    for (int core = 0; core < NumCores; core++) begin
      void'(probe(core, pages[i], ACC_LOAD, -1, label, core % 2));
    end
  end
endfunction

// Tag attributes through the registers, changed under traffic by commands
task automatic test_tag_policy();
  sys_space sv39;
  sys_space two;
  sys_space bare;
  sys_page pages[$];
  sys_page whole;
  ppn_t regions[$];
  int rounds;
  bit slverr;
  sys_command moved;
  ppn_t moved_first;
  logic [ApbDataWidth-1:0] value;
  if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
  start_test();
  set_ctrl_reg(1'b0, 1'b1);

  // Pages over uniform, non-uniform and untagged regions
  sv39 = new_single(AtpSv39, asid_t'(16'h00A1));
  two = new_guest(AtpSv39, asid_t'(16'h00A2), AtpSv39, vmid_t'(14'h00D));
  bare = new_machine();
  for (int i = 0; i < 8; i++) begin
    int unsigned offset = (40 + 3 * i) * PagesPer2M;
    ppn_t region_base = DataFirst + ppn_t'(offset);
    regions.push_back(region_base);
    if (i % 3 == 2) fracture_region(region_base);
    else tags.set_region(region_of(region_base), random_attr());
  end
  for (int i = 0; i < 8; i++) begin
    pages.push_back(sv39.map(vaddr_t'(64'h1000_0000) + vaddr_t'(i) * 64'h20_0000, SIZE_4K,
                             alp_pte_flags("VRWXAD"), regions[i] + ppn_t'(5) + ppn_t'(i)));
  end
  pages.push_back(sv39.map(vaddr_t'(64'h3000_0000), SIZE_2M, alp_pte_flags("VRWXAD"), regions[0]));
  pages.push_back(sv39.map(vaddr_t'(64'h3020_0000), SIZE_2M, alp_pte_flags("VRWXAD"), regions[2]));
  whole = sv39.map(vaddr_t'(64'h3040_0000), SIZE_2M, alp_pte_flags("VRWXAD"), regions[4]);
  pages.push_back(whole);
  pages.push_back(sv39.map(vaddr_t'(64'h8000_0000), SIZE_1G, alp_pte_flags("VRWXAD"),
                           ppn_t'(44'h180000)));
  pages.push_back(two.map(vaddr_t'(64'h1000_0000), SIZE_4K, alp_pte_flags("VRWXAD"),
                          regions[1] + ppn_t'(9), SIZE_4K));
  pages.push_back(two.map(vaddr_t'(64'h1020_0000), SIZE_2M, alp_pte_flags("VRWXAD"), regions[3],
                          SIZE_2M));
  pages.push_back(bare_page(bare, regions[5] + ppn_t'(77), SIZE_4K));
  pages.push_back(bare_page(bare, regions[6], SIZE_2M));
  for (int r = 0; r < PagesPer1G / PagesPer2M; r += 37) begin
    tags.set_region(region_of(ppn_t'(44'h180000)) + r, random_attr());
  end
  scoreboard.forget_history();

  // Tagging on through the registers, then the whole space invalidated
  phase("program TAG_BASE and TAG_REGIONS, enable tagging");
  program_tag_table(SummaryBase, 64'(TagRegions), 1'b1);
  reg_get(RegTagBaseLo, value);
  check(value == SummaryBase[31:0], $sformatf("TAG_BASE_LO reads %h", value));
  reg_get(RegTagRegionsLo, value);
  check(value == TagRegions, $sformatf("TAG_REGIONS_LO reads %h", value));
  reg_get(RegCtrl, value);
  check(value == 32'h3, $sformatf("CTRL reads %h, expected 3", value));
  traffic_all(pages);
  traffic_depth = 1;
  traffic_on = 1;
  wait_cycles(200);
  command_and_wait('0, 64'hFFF_FFFF_FFFF, "full range after enabling");
  probe_range(pages, '0, '1, "after the full-range command");

  // Policy changes under traffic
  for (int round = 0; round < rounds; round++) begin
    int pick = $urandom_range(regions.size() - 1, 0);
    ppn_t base = regions[pick];
    int kind = $urandom_range(4, 0);
    wait_cycles($urandom_range(150, 20));
    stamp();
    case (kind)
      0: begin
        tags.set_region(region_of(base), random_attr());
        phase($sformatf("round %0d: region %0d gets a new uniform summary", round,
                        region_of(base)));
        command_and_wait(base, 64'(PagesPer2M), "region command");
        probe_range(pages, base, base + (ppn_t'(PagesPer2M) - 1), "after a region command");
      end
      1: begin
        ppn_t page = base + ppn_t'($urandom_range(PagesPer2M - 1, 0));
        tags.set_page(page, random_attr());
        phase($sformatf("round %0d: page %h gets a new descriptor", round, page));
        command_and_wait(page, 1, "page command");
        probe_range(pages, page, page, "after a page command");
      end
      2: begin
        // Part of a cached 2 MiB entry changes, and the command names that page alone
        ppn_t page = regions[4] + ppn_t'($urandom_range(PagesPer2M - 1, 0));
        tags.set_page(page, random_attr());
        phase($sformatf("round %0d: page %h inside the cached 2 MiB entry changes", round, page));
        command_and_wait(page, 1, "command for part of a 2 MiB entry");
        traffic_on = 0;
        for (int core = 0; core < NumCores; core++) begin
          void'(probe(core, whole, ACC_LOAD, int'(page - regions[4]), "changed page of 2 MiB"));
          void'(probe(core, whole, ACC_LOAD, -1, "rest of the 2 MiB entry"));
        end
        drain();
        traffic_on = 1;
      end
      3: begin
        // The range is taken at the push: rewriting CMD_BASE afterwards changes nothing
        moved_first = regions[(pick + 1) % regions.size()];
        tags.set_region(region_of(base), random_attr());
        push_command(base, 64'(PagesPer2M), slverr, moved);
        check(!slverr, "push refused");
        reg_set(RegCmdBaseLo, {moved_first[19:0], 12'h000});
        reg_set(RegCmdBaseHi, 32'(moved_first[PpnWidth-1:20]));
        phase($sformatf("round %0d: region %0d changes, CMD_BASE rewritten after the push", round,
                        region_of(base)));
        wait_commands();
        probe_range(pages, base, base + (ppn_t'(PagesPer2M) - 1), "range taken at the push");
      end
      default: begin
        // A command that covers nothing changed, and one that leaves a change unsettled
        tags.set_region(region_of(base), random_attr());
        phase($sformatf("round %0d: region %0d changes, command for another region", round,
                        region_of(base)));
        command_and_wait(regions[(pick + 1) % regions.size()], 64'(PagesPer2M), "unrelated command");
        command_and_wait(base, 64'(PagesPer2M), "late region command");
        probe_range(pages, base, base + (ppn_t'(PagesPer2M) - 1), "after the late command");
      end
    endcase
  end

  // Several commands queued at once
  phase("four commands queued back to back");
  for (int i = 0; i < 4; i++) begin
    sys_command command;
    stamp();
    tags.set_region(region_of(regions[i]), random_attr());
    push_command(regions[i], 64'(PagesPer2M), slverr, command);
    check(!slverr, $sformatf("queued push %0d refused", i));
  end
  wait_commands();
  probe_range(pages, '0, '1, "after queued commands");

  // Reserved encodings are access faults
  phase("reserved granule in a summary");
  stamp();
  tags.write_summary_raw(region_of(regions[1]), 64'h19);
  command_and_wait(regions[1], 64'(PagesPer2M), "reserved summary");
  probe_range(pages, regions[1], regions[1] + (ppn_t'(PagesPer2M) - 1), "reserved summary");
  stamp();
  tags.set_region(region_of(regions[1]), random_attr());
  command_and_wait(regions[1], 64'(PagesPer2M), "legal summary again");

  // Tagging off again
  phase("disable tagging and invalidate the whole space");
  set_ctrl_reg(1'b0, 1'b1);
  command_and_wait(ppn_t'(44'h1), 64'hFFF_FFFF_FFFF, "full range after disabling");
  traffic_on = 0;
  drain();
  probe_range(pages, '0, '1, "tagging off");
  drain();
  check(scoreboard.strict_answers > 0, "no strict lookup was answered");
endtask

// Register reads, writes and error responses
task automatic test_regs();
  logic [ApbDataWidth-1:0] value;
  logic [ApbDataWidth-1:0] expected;
  logic [ApbDataWidth-1:0] status;
  bit slverr;
  int accepted = 0;
  int refused = 0;
  logic [ApbAddrWidth-1:0] rw_addrs[$] = '{RegCtrl, RegTagBaseLo, RegTagBaseHi, RegTagRegionsLo,
                                            RegTagRegionsHi, RegCmdBaseLo, RegCmdBaseHi,
                                            RegCmdPagesLo, RegCmdPagesHi};
  logic [ApbDataWidth-1:0] rw_masks[$] = '{32'h0000_0003, 32'hFFFF_FFF8, 32'h00FF_FFFF,
                                           32'hFFFF_FFFF, 32'h0000_0007, 32'hFFFF_F000,
                                           32'h00FF_FFFF, 32'hFFFF_FFFF, 32'h0000_0FFF};
  logic [ApbAddrWidth-1:0] unmapped[$] = '{12'h00C, 12'h038, 12'h03C, 12'h040, 12'h100, 12'h7FC,
                                           12'hFFC};
  logic [ApbAddrWidth-1:0] read_only[$] = '{RegId, RegConfig, RegCmdStatus};
  start_test();

  phase("ID and CONFIG");
  reg_read(RegId, value, slverr);
  check(!slverr && value == IdValue, $sformatf("ID reads %h (error %0b)", value, slverr));
  expected = (32'(Cfg.DtlbEntries) << 16) | (32'(Cfg.NumWalkers) << 8) |
      (32'(Cfg.NumSlices) << 4) | 32'(Cfg.NumCores);
  reg_read(RegConfig, value, slverr);
  check(!slverr && value == expected, $sformatf("CONFIG reads %h, expected %h", value, expected));
  apb_access(1'b0, RegId + 12'h2, '0, '0, value, slverr, 3'b111);
  check(!slverr && value == IdValue, $sformatf("ID at offset 2 with pprot 7 reads %h", value));

  phase("reset values and writable bits");
  foreach (rw_addrs[i]) begin
    reg_get(rw_addrs[i], value);
    check(value == '0, $sformatf("register %h resets to %h", rw_addrs[i], value));
    reg_set(rw_addrs[i], 32'hFFFF_FFFF);
    reg_get(rw_addrs[i], value);
    check(value == rw_masks[i], $sformatf("register %h reads %h after writing ones, expected %h",
                                              rw_addrs[i], value, rw_masks[i]));
    reg_set(rw_addrs[i], 32'hA5C3_5A3C);
    reg_get(rw_addrs[i], value);
    check(value == (32'hA5C3_5A3C & rw_masks[i]),
          $sformatf("register %h reads %h after writing a5c35a3c", rw_addrs[i], value));
    reg_write(rw_addrs[i], 32'h0000_0000, slverr, 4'b0101);
    reg_get(rw_addrs[i], value);
    check(value == (32'hA500_5A00 & rw_masks[i]),
          $sformatf("register %h reads %h after a write of bytes 0 and 2", rw_addrs[i], value));
    reg_set(rw_addrs[i], 32'h0);
  end
  reg_read(RegCmdStatus, value, slverr);
  check(!slverr && value == '0, $sformatf("CMD_STATUS resets to %h", value));
  reg_read(RegCmdPush, value, slverr);
  check(!slverr && value == '0, $sformatf("CMD_PUSH reads %h with error %0b", value, slverr));

  phase("unmapped addresses and read-only registers");
  reg_set(RegTagRegionsLo, 32'h1234_5678);
  foreach (unmapped[i]) begin
    reg_read(unmapped[i], value, slverr);
    check(slverr && value == '0, $sformatf("read of unmapped %h: error %0b data %h", unmapped[i],
                                           slverr, value));
    reg_write(unmapped[i], 32'hFFFF_FFFF, slverr);
    check(slverr, $sformatf("write of unmapped %h accepted", unmapped[i]));
  end
  foreach (read_only[i]) begin
    logic [ApbDataWidth-1:0] earlier;
    reg_get(read_only[i], earlier);
    reg_write(read_only[i], 32'hFFFF_FFFF, slverr);
    check(slverr, $sformatf("write of read-only %h accepted", read_only[i]));
    reg_get(read_only[i], value);
    check(value == earlier, $sformatf("read-only %h changed from %h to %h", read_only[i], earlier,
                                     value));
  end
  reg_get(RegTagRegionsLo, value);
  check(value == 32'h1234_5678, $sformatf("TAG_REGIONS_LO changed to %h by refused writes", value));
  reg_get(RegCtrl, value);
  check(value == '0, $sformatf("CTRL changed to %h by refused writes", value));

  phase("pushes that do nothing and pushes that are refused");
  reg_set(RegCmdBaseLo, 32'h4000_0000);
  reg_set(RegCmdPagesLo, 32'h0);
  reg_write(RegCmdPush, 32'h1, slverr);
  check(slverr, "push with CMD_PAGES = 0 accepted");
  reg_set(RegCmdPagesLo, 32'h4_0000);
  reg_write(RegCmdPush, 32'h2, slverr);
  check(!slverr, "write of 0 to CMD_PUSH bit 0 refused");
  reg_write(RegCmdPush, 32'h1, slverr, 4'b1110);
  check(!slverr, "write to CMD_PUSH without byte 0 refused");
  wait_cycles(4);
  reg_get(RegCmdStatus, value);
  check(value == '0, $sformatf("CMD_STATUS %h after pushes that do nothing", value));
  check(shootdown_starts == 0, $sformatf("%0d shootdowns after pushes that do nothing",
                                         shootdown_starts));

  phase("fill the command queue with 1 GiB commands");
  for (int i = 0; i < 8; i++) begin
    logic [ApbDataWidth-1:0] status_before;
    logic [ApbDataWidth-1:0] status_after;
    reg_get(RegCmdStatus, status_before);
    reg_write(RegCmdPush, 32'h1, slverr);
    reg_get(RegCmdStatus, status_after);
    if (slverr) refused++;
    else accepted++;
    phase($sformatf("push %0d: error %0b, level %0d before, %0d after, busy %0b", i, slverr,
                    status_before[StatusLevelWidth-1:0], status_after[StatusLevelWidth-1:0],
                    status_after[StatusBusyBit]));
    if (status_before[StatusDoneLsb+:StatusDoneWidth] == status_after[StatusDoneLsb+:StatusDoneWidth]) begin
      check(slverr == (status_before[StatusLevelWidth-1:0] == 3'd4),
            $sformatf("push %0d with queue level %0d answered error %0b", i,
                      status_before[StatusLevelWidth-1:0], slverr));
      check(status_after[StatusBusyBit], $sformatf("busy clear with level %0d", status_after[2:0]));
    end
    check(status_after[StatusLevelWidth-1:0] <= 3'd4, $sformatf("queue level %0d", status_after[2:0]));
  end
  check(refused > 0, "no push was refused on a full queue");
  phase($sformatf("%0d pushes accepted, %0d refused; wait for the queue to empty", accepted,
                  refused));
  begin
    longint start = cycle;
    do reg_get(RegCmdStatus, status);
    while (int'(status[StatusDoneLsb+:StatusDoneWidth]) < accepted && cycle - start < 20000);
  end
  wait_cycles(2);
  reg_get(RegCmdStatus, status);
  check(status == (32'(accepted) << StatusDoneLsb),
        $sformatf("CMD_STATUS %h after %0d commands, expected level 0, idle", status, accepted));
  check(shootdown_dones == longint'(accepted), $sformatf("%0d shootdowns completed for %0d commands",
                                               shootdown_dones, accepted));

  phase("a range past the top of the address space is capped");
  reg_set(RegCmdBaseLo, 32'hFFFF_F000);
  reg_set(RegCmdBaseHi, 32'h00FF_FFFF);
  reg_set(RegCmdPagesLo, 32'hFFFF_FFFF);
  reg_set(RegCmdPagesHi, 32'h0000_0FFF);
  reg_write(RegCmdPush, 32'h1, slverr);
  check(!slverr, "push of a range past the top refused");
  begin
    longint start = cycle;
    do reg_get(RegCmdStatus, status);
    while (int'(status[StatusDoneLsb+:StatusDoneWidth]) < accepted + 1 && cycle - start < 20000);
  end
  check(int'(status[StatusDoneLsb+:StatusDoneWidth]) == accepted + 1,
        $sformatf("capped command not counted, CMD_STATUS %h", status));
endtask
