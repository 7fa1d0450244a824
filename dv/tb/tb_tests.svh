// Top-level tests

// Random access kind for a data port
function automatic access_e random_access(int load_percent = 60);
  int draw = $urandom_range(99, 0);
  if (draw < load_percent) return ACC_LOAD;
  return (draw < load_percent + (100 - load_percent) / 2) ? ACC_STORE : ACC_AMO;
endfunction

// Random host page above the table pool
function automatic ppn_t random_ppn();
  return ppn_t'({$urandom_range(32'h3ff, 32'h1), $urandom});
endfunction

// Wait a number of cycles
task automatic wait_cycles(int cycles);
  repeat (cycles) @(posedge clk);
endtask

// Port of an access kind on a core, a DTLB port chosen at random
function automatic int port_for(access_e access);
  if (access == ACC_FETCH) return ItlbPort;
  return int'($urandom_range(DtlbLookupPorts - 1, 0));
endfunction

// Queue a lookup and check that the reference model predicts the intended outcome
// The intent is written from the specification by the test, so a disagreement
// flags the test or the model before the design is blamed.
function automatic alp_lookup want(int core, vaddr_t vaddr, access_e access, xlate_ctx_t ctx,
                                   fault_e kind, string label, bit hlvx = 1'b0,
                                   int port = -1);
  alp_lookup lookup;
  lookup_rsp_t predicted;
  lookup_req_t req = '0;
  req.vaddr = vaddr;
  req.access = access;
  req.hlvx = hlvx;
  req.ctx = ctx;
  predicted = model.predict(req, sb.ctrl, core_id_t'(core));
  if (predicted.fault != (kind != FAULT_NONE) ||
      (predicted.fault && predicted.cause != model.cause_of(kind, access))) begin
    string reads = "";
    foreach (model.reads[i]) reads = {reads, $sformatf(" %h:%h", model.reads[i],
                                                       mem.read64(model.reads[i]))};
    test_errors++;
    $error("%s: case '%s' access %0d: reference model predicts %s, the case intends fault kind %0d",
           test_name, label, access, model.rsp_string(predicted), kind);
    $display("    va %h, walk reads%s", vaddr, reads);
  end
  return push(core, (port >= 0) ? port : port_for(access), vaddr, access, ctx, hlvx);
endfunction

// Access kinds of one case: load, store and fetch with their intents
function automatic void want_all(int core, vaddr_t vaddr, xlate_ctx_t ctx, fault_e load_kind,
                                 fault_e store_kind, fault_e fetch_kind, string label);
  void'(want(core, vaddr, ACC_LOAD, ctx, load_kind, label, 1'b0, 0));
  void'(want(core, vaddr, ACC_STORE, ctx, store_kind, label, 1'b0, 1));
  void'(want(core, vaddr, ACC_FETCH, ctx, fetch_kind, label));
endfunction

// Reset the block with the models and clear the counters
task automatic start_test();
  reset_dut();
  sb.clear_counts();
endtask

// Print progress of a phase
function automatic void phase(string text);
  $display("[%0d] %s: %s", cycle, test_name, text);
endfunction

// Bare and Sv39 lookups on every port of every core
task automatic test_smoke();
  alp_space bare_space = new(mem, pool);
  alp_space sv39 = new(mem, pool);
  start_test();
  bare_space.bare();
  sv39.single(AtpSv39, asid_t'(16'h1234));
  for (int i = 0; i < 8; i++) begin
    sv39.map_page(sv39.random_va(SIZE_4K), random_ppn(), SIZE_4K, alp_pte_flags("VRWXAD"));
  end
  phase("Bare lookups");
  for (int core = 0; core < NumCores; core++) begin
    for (int port = 0; port < PortsPerCore; port++) begin
      void'(push(core, port, vaddr_t'({$urandom_range(255, 0), 28'h0}) + vaddr_t'(core * 4096),
                 ACC_LOAD, bare_space.ctx));
    end
  end
  drain();
  phase("Sv39 lookups");
  for (int core = 0; core < NumCores; core++) begin
    for (int port = 0; port < PortsPerCore; port++) begin
      void'(push(core, port, sv39.random_lookup_va(), ACC_LOAD, sv39.ctx));
    end
  end
  drain();
  check(sb.answered == 6 * NumCores, $sformatf("%0d responses, expected %0d", sb.answered,
                                                6 * NumCores));
endtask

`include "tb_tests_faults.svh"
`include "tb_tests_gstage.svh"
`include "tb_tests_paths.svh"
`include "tb_tests_random.svh"
`include "tb_tests_bench.svh"
`include "tb_tests_ids.svh"
`include "tb_tests_high.svh"

// Dispatch a test by name
// Each test runs in a process of its own, so a simulator that inlines tasks
// compiles it as a separate function instead of one function for all tests.
task automatic run_test(string name);
  case (name)
    "smoke": fork test_smoke(); join_none
    "pte_faults": fork test_pte_faults(); join_none
    "perms": fork test_perms(); join_none
    "guest_faults": fork test_guest_faults(); join_none
    "g_pte_faults": fork test_g_pte_faults(); join_none
    "superpages": fork test_superpages(); join_none
    "merges": fork test_merges(); join_none
    "exhaustion": fork test_exhaustion(); join_none
    "axi_error": fork test_axi_error(); join_none
    "ad_race": fork test_ad_race(); join_none
    "svadu_svade": fork test_svadu_svade(); join_none
    "guest_write_protect": fork test_guest_write_protect(); join_none
    "vs_dirty_order": fork test_vs_dirty_order(); join_none
    "merged_outcomes": fork test_merged_outcomes(); join_none
    "asids": fork test_asids(); join_none
    "random": fork test_random(); join_none
    "reset": fork test_reset(); join_none
    "bench_l2hit": fork test_bench_l2hit(); join_none
    "axi_ids": fork test_axi_ids(); join_none
    "high_addresses": fork test_high_addresses(); join_none
    default: begin
      $display("FAIL %s: no such test", name);
      $fatal(1, "unknown test %s", name);
    end
  endcase
  wait fork;
endtask
