// Shootdown controller unit test
module tb;
  import alp_pkg::*;

`ifdef SD_TB_CORES
  localparam int unsigned Cores = `SD_TB_CORES;
`else
  localparam int unsigned Cores = 8;
`endif
`ifdef SD_TB_SLICES
  localparam int unsigned Slices = `SD_TB_SLICES;
`else
  localparam int unsigned Slices = 4;
`endif
`ifdef SD_TB_QUEUE
  localparam int unsigned QueueDepth = `SD_TB_QUEUE;
`else
  localparam int unsigned QueueDepth = 4;
`endif

  function automatic alp_cfg_t make_cfg();
    alp_cfg_t cfg = AlpDefaultCfg;
    cfg.NumCores = Cores;
    cfg.NumSlices = Slices;
    cfg.FenceQueueDepth = QueueDepth;
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = make_cfg();
  localparam int unsigned Targets = Cores + Slices + 2;

  // A hold has no limit, so the directed holds run well past the earlier 4,096-cycle cap
  localparam int unsigned LongHold = 10000;

  // Cycles from the last fence transfer to the broadcast, once nothing holds it
  localparam int unsigned StartLatency = 3;

  // Cycles from a barrier transfer to its acknowledgment at the core
  localparam int unsigned BarrierLatency = 6;

  localparam int unsigned WatchdogCycles = 600000;
  localparam int unsigned DrainCycles = 40000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned ProgressStep = 100;
  localparam int unsigned RangeSpan = 32'h4_0000;

  typedef struct packed {
    ppn_t first;
    ppn_t last;
  } command_t;

  logic                      clk = 1'b0;
  logic                      rst_n;
  int unsigned               cycle;
  int unsigned               errors;
  string                     test_name;

  // Core fence ports
  logic                      fence_req_valid     [  Cores];
  fence_req_t                fence_req           [  Cores];
  logic                      fence_req_ready     [  Cores];
  logic                      fence_ack_valid     [  Cores];
  fence_ack_t                fence_ack           [  Cores];

  // Controller to network
  logic                      ctrl_inv_valid;
  inv_t                      ctrl_inv;
  epoch_t                    ctrl_epoch;
  logic        [Targets-1:0] ctrl_ack;
  logic                      ctrl_fence_valid    [  Cores];
  fence_req_t                ctrl_fence          [  Cores];
  logic                      ctrl_fence_pop      [  Cores];
  logic                      ctrl_fence_ack_valid[  Cores];
  fence_ack_t                ctrl_fence_ack      [  Cores];

  // Operation as the targets see it
  logic                      inv_valid;
  inv_t                      inv;
  epoch_t                    epoch;
  logic                      target_ack          [Targets];
  logic                      core_ack            [  Cores];
  logic                      slice_ack           [ Slices];
  logic                      walk_ack;
  logic                      tag_ack;

  // Commands, starvation and events
  logic                      cmd_valid;
  command_t                  cmd;
  logic                      cmd_ready;
  logic                      cmd_done;
  logic                      walk_starving;
  logic                      hold;
  logic                      start_event;
  logic                      done_event;

  alp_shootdown #(
      .Cfg(Cfg)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .fence_valid_i    (ctrl_fence_valid),
      .fence_i          (ctrl_fence),
      .fence_pop_o      (ctrl_fence_pop),
      .fence_ack_valid_o(ctrl_fence_ack_valid),
      .fence_ack_o      (ctrl_fence_ack),
      .cmd_valid_i      (cmd_valid),
      .cmd_hpa_first_i  (cmd.first),
      .cmd_hpa_last_i   (cmd.last),
      .cmd_ready_o      (cmd_ready),
      .cmd_done_o       (cmd_done),
      .walk_starving_i  (walk_starving),
      .hold_o           (hold),
      .inv_valid_o      (ctrl_inv_valid),
      .inv_o            (ctrl_inv),
      .epoch_o          (ctrl_epoch),
      .ack_i            (ctrl_ack),
      .start_o          (start_event),
      .done_o           (done_event)
  );

  alp_inv_net #(
      .Cfg(Cfg)
  ) u_net (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .ctrl_inv_valid_i      (ctrl_inv_valid),
      .ctrl_inv_i            (ctrl_inv),
      .ctrl_epoch_i          (ctrl_epoch),
      .ctrl_ack_o            (ctrl_ack),
      .ctrl_fence_valid_o    (ctrl_fence_valid),
      .ctrl_fence_o          (ctrl_fence),
      .ctrl_fence_pop_i      (ctrl_fence_pop),
      .ctrl_fence_ack_valid_i(ctrl_fence_ack_valid),
      .ctrl_fence_ack_i      (ctrl_fence_ack),
      .inv_valid_o           (inv_valid),
      .inv_o                 (inv),
      .epoch_o               (epoch),
      .core_ack_i            (core_ack),
      .slice_ack_i           (slice_ack),
      .walk_ack_i            (walk_ack),
      .tag_ack_i             (tag_ack),
      .core_fence_ready_o    (fence_req_ready),
      .core_fence_valid_i    (fence_req_valid),
      .core_fence_i          (fence_req),
      .core_fence_ack_valid_o(fence_ack_valid),
      .core_fence_ack_o      (fence_ack)
  );

  // Target acknowledgments in network order
  for (genvar core = 0; core < Cores; core++) begin : gen_core_ack
    assign core_ack[core] = target_ack[core];
  end

  for (genvar slice = 0; slice < Slices; slice++) begin : gen_slice_ack
    assign slice_ack[slice] = target_ack[Cores+slice];
  end

  assign walk_ack = target_ack[Cores+Slices];
  assign tag_ack  = target_ack[Cores+Slices+1];

  // Clock and watchdog
  // The clock starts low from its declaration, so no falling edge at time zero
  // samples the outputs before a random start state has been reset.
  initial begin
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s: watchdog expired after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic fail(input string message);
    errors++;
    $display("ERROR [%0d] %s", cycle, message);
    if (errors >= MaxErrors) begin
      $display("FAIL %s: stopped after %0d errors", test_name, errors);
      $fatal(1, "errors");
    end
  endtask

  // Reference model, every fence until its acknowledgment
  fence_req_t sent_fences[Cores][$];
  int unsigned sent_cycles[Cores][$];
  fence_req_t waiting_ops[Cores][$];
  epoch_t done_ops[Cores][$];
  command_t waiting_commands[$];
  epoch_t done_commands[$];
  epoch_t model_epoch;
  logic op_active;
  inv_t op_seen;
  logic op_from_command;
  int unsigned op_core;
  logic op_complete;
  logic target_acked[Targets];

  // Counters kept across resets
  int unsigned fences_sent;
  int unsigned fences_acked;
  int unsigned barriers_acked;
  int unsigned commands_sent;
  int unsigned commands_done;
  int unsigned ops_broadcast;
  int unsigned ops_completed;
  int unsigned ctrl_starts;
  int unsigned ctrl_ends;
  int unsigned start_events;
  int unsigned done_events;
  int unsigned resets_in_operation;
  int unsigned last_ack_latency[Cores];
  int unsigned acks_per_core[Cores];

  // Starvation bookkeeping at the controller side
  logic ctrl_valid_before;
  int unsigned hold_cycles;

  // Broadcast kind of a fence, from the fence table of the specification
  function automatic inv_op_e expected_kind(fence_op_e op);
    case (op)
      FENCE_HFENCE_VVMA: return INV_HFENCE_VVMA;
      FENCE_HFENCE_GVMA: return INV_HFENCE_GVMA;
      default: return INV_SFENCE_VMA;
    endcase
  endfunction

  // Compare a broadcast with the fence it must carry out
  function automatic string fence_mismatch(fence_req_t fence, int unsigned core, inv_t op);
    if (op.op != expected_kind(fence.op)) return "operation kind";
    if (int'(op.core) != int'(core)) return "issuing core";
    if (op.global_op != fence.global_op) return "global flag";
    if (op.addr_valid != fence.addr_valid) return "address valid";
    if (fence.addr_valid && op.vpn != fence.addr[XlenWidth-1:PageOffsetWidth]) return "page number";
    if (fence.op == FENCE_HFENCE_GVMA) begin
      if (op.asid_valid) return "ASID on a GVMA";
      if (op.vmid_valid != fence.vmid_valid) return "VMID valid";
      if (fence.vmid_valid && op.vmid != fence.vmid) return "VMID";
    end else begin
      if (op.asid_valid != fence.asid_valid) return "ASID valid";
      if (fence.asid_valid && op.asid != fence.asid) return "ASID";
    end
    if (fence.op == FENCE_HFENCE_VVMA && (!op.vmid_valid || op.vmid != fence.vmid))
      return "VVMA VMID";
    return "";
  endfunction

  task automatic model_reset();
    for (int unsigned core = 0; core < Cores; core++) begin
      sent_fences[core].delete();
      sent_cycles[core].delete();
      waiting_ops[core].delete();
      done_ops[core].delete();
    end
    waiting_commands.delete();
    done_commands.delete();
    model_epoch = '0;
    op_active   = 1'b0;
    op_complete = 1'b0;
    for (int unsigned target = 0; target < Targets; target++) target_acked[target] = 1'b0;
    ctrl_valid_before = 1'b0;
    hold_cycles = 0;
  endtask

  task automatic model_accept_fence(int unsigned core, fence_req_t fence);
    sent_fences[core].push_back(fence);
    sent_cycles[core].push_back(cycle);
    if (fence.op != FENCE_INVAL_IR) waiting_ops[core].push_back(fence);
    fences_sent++;
  endtask

  task automatic model_accept_command(command_t command);
    waiting_commands.push_back(command);
    commands_sent++;
  endtask

  // Watch the channel as every target sees it
  task automatic monitor_channel();
    if (inv_valid) begin
      if (!op_active) begin
        string mismatch;
        if (epoch !== model_epoch)
          fail($sformatf("epoch %0d at start, expected %0d", epoch, model_epoch));
        if (inv.epoch !== epoch + 1'b1) begin
          fail($sformatf("operation numbered %0d with epoch %0d", inv.epoch, epoch));
        end
        op_active = 1'b1;
        op_complete = 1'b0;
        op_seen = inv;
        op_from_command = inv.op == INV_TAG_POLICY;
        op_core = int'(inv.core);
        for (int unsigned target = 0; target < Targets; target++) target_acked[target] = 1'b0;
        ops_broadcast++;
        if (op_from_command) begin
          if (waiting_commands.size() == 0) begin
            fail("tag-policy operation with no command waiting");
          end else begin
            command_t command;
            command = waiting_commands.pop_front();
            if (inv.hpa_first !== command.first || inv.hpa_last !== command.last ||
                !inv.global_op) begin
              fail($sformatf(
                   "tag-policy pages %h..%h, expected %h..%h",
                   inv.hpa_first,
                   inv.hpa_last,
                   command.first,
                   command.last
                   ));
            end
          end
        end else if (op_core >= Cores) begin
          fail($sformatf("operation from core %0d", op_core));
        end else if (waiting_ops[op_core].size() == 0) begin
          fail($sformatf("operation from core %0d with no fence waiting", op_core));
        end else begin
          fence_req_t fence;
          fence = waiting_ops[op_core].pop_front();
          mismatch = fence_mismatch(fence, op_core, inv);
          if (mismatch != "") begin
            fail($sformatf("core %0d fence %0d with wrong %s", op_core, fence.id, mismatch));
          end
        end
      end else if (inv !== op_seen) begin
        fail("operation changed while valid");
      end
      if (epoch !== model_epoch) fail("epoch moved during an operation");
    end else if (op_active) begin
      if (!op_complete) fail("operation ended before every target acknowledged");
      if (epoch !== op_seen.epoch) begin
        fail($sformatf("epoch %0d after operation %0d", epoch, op_seen.epoch));
      end
      model_epoch = op_seen.epoch;
      op_active   = 1'b0;
      ops_completed++;
      if (ops_completed % ProgressStep == 0) begin
        $display("[%0d] %0d operations completed, %0d fences and %0d commands acknowledged", cycle,
                 ops_completed, fences_acked, commands_done);
      end
    end else if (epoch !== model_epoch) begin
      fail("epoch moved outside an operation");
    end
  endtask

  // Record one target acknowledgment
  task automatic model_target_ack(int unsigned target);
    if (!op_active || target_acked[target]) begin
      fail($sformatf("target %0d acknowledged outside an operation", target));
      return;
    end
    target_acked[target] = 1'b1;
    for (int unsigned other = 0; other < Targets; other++) begin
      if (!target_acked[other]) return;
    end
    op_complete = 1'b1;
    if (op_from_command) done_commands.push_back(op_seen.epoch);
    else if (op_core < Cores) done_ops[op_core].push_back(op_seen.epoch);
  endtask

  // Check fence acknowledgments and command completions
  task automatic check_completions();
    for (int unsigned core = 0; core < Cores; core++) begin
      if (fence_ack_valid[core]) begin
        if (sent_fences[core].size() == 0) begin
          fail($sformatf("core %0d acknowledgment with no fence outstanding", core));
        end else begin
          fence_req_t  expected;
          int unsigned sent_at;
          expected = sent_fences[core].pop_front();
          sent_at = sent_cycles[core].pop_front();
          last_ack_latency[core] = cycle - sent_at;
          acks_per_core[core]++;
          if (fence_ack[core].id !== expected.id) begin
            fail($sformatf(
                 "core %0d fence %0d acknowledged, expected %0d",
                 core,
                 fence_ack[core].id,
                 expected.id
                 ));
          end
          if (expected.op == FENCE_INVAL_IR) begin
            barriers_acked++;
          end else if (done_ops[core].size() == 0) begin
            fail($sformatf("core %0d fence %0d acknowledged early", core, expected.id));
          end else begin
            epoch_t op_epoch;
            op_epoch = done_ops[core].pop_front();
            if (alp_epoch_after(op_epoch, epoch)) begin
              fail($sformatf("core %0d acknowledged at epoch %0d before %0d", core, epoch, op_epoch
                   ));
            end
          end
          fences_acked++;
        end
      end
    end
    if (cmd_done) begin
      if (done_commands.size() == 0) begin
        fail("command done with no completed command");
      end else begin
        epoch_t op_epoch;
        op_epoch = done_commands.pop_front();
        if (alp_epoch_after(op_epoch, ctrl_epoch)) fail("command done before the epoch advanced");
      end
      commands_done++;
    end
  endtask

  // Starvation guard and events at the controller side
  task automatic check_controller();
    if (ctrl_inv_valid && !ctrl_valid_before) begin
      ctrl_starts++;
      if (!start_event) fail("no start event with the operation");
      if (walk_starving) begin
        fail($sformatf("operation started while a waiter starved, %0d cycles into the hold",
                       hold_cycles));
      end
      hold_cycles = 0;
    end else begin
      if (start_event) fail("start event without a new operation");
    end
    if (hold) hold_cycles++;
    if (hold && (ctrl_inv_valid || !walk_starving)) begin
      fail("hold published without a starving waiter and a waiting operation");
    end
    if (!ctrl_inv_valid && ctrl_valid_before) begin
      ctrl_ends++;
      if (!done_event) fail("no done event with the completion");
    end else if (done_event) begin
      fail("done event without a completion");
    end
    if (start_event) start_events++;
    if (done_event) done_events++;
    ctrl_valid_before = ctrl_inv_valid;
  endtask

  // Nothing may leave the block while it is in reset
  task automatic check_reset_outputs();
    logic busy;
    busy = ctrl_inv_valid || inv_valid || cmd_ready || cmd_done || start_event || done_event;
    for (int unsigned core = 0; core < Cores; core++) begin
      busy |= fence_req_ready[core] || fence_ack_valid[core];
    end
    if (busy) begin
      fail($sformatf(
           "active in reset: operation %b%b command %b%b events %b%b",
           ctrl_inv_valid,
           inv_valid,
           cmd_ready,
           cmd_done,
           start_event,
           done_event
           ));
    end
  endtask

  // Targets, acknowledging after a random delay
  int unsigned ack_delay_min;
  int unsigned ack_delay_max;
  int unsigned ack_zero_percent;
  int unsigned target_delay[Targets];
  logic target_seen[Targets];
  logic target_done[Targets];

  function automatic int unsigned pick_delay();
    if ($urandom_range(99, 0) < ack_zero_percent) return 0;
    return $urandom_range(ack_delay_max, ack_delay_min);
  endfunction

  task automatic drive_targets();
    for (int unsigned target = 0; target < Targets; target++) begin
      target_ack[target] = 1'b0;
      if (!inv_valid) begin
        target_seen[target] = 1'b0;
        target_done[target] = 1'b0;
      end else begin
        if (!target_seen[target]) begin
          target_seen[target]  = 1'b1;
          target_delay[target] = pick_delay();
        end
        if (!target_done[target]) begin
          if (target_delay[target] == 0) begin
            target_ack[target]  = 1'b1;
            target_done[target] = 1'b1;
            model_target_ack(target);
          end else begin
            target_delay[target]--;
          end
        end
      end
    end
  endtask

  // Fence and command sources
  int unsigned fence_budget[Cores];
  int unsigned fence_gap_max;
  int unsigned fence_gap[Cores];
  int unsigned barrier_percent;
  fence_id_t next_id[Cores];
  fence_req_t directed_fences[Cores][$];
  int unsigned command_budget;
  int unsigned command_gap_max;
  int unsigned command_gap;
  command_t directed_commands[$];
  logic starve_request;

  function automatic fence_req_t random_fence();
    fence_req_t  fence;
    int unsigned kind;
    fence = '0;
    kind  = $urandom_range(99, 0);
    if (kind < barrier_percent) begin
      fence.op = FENCE_INVAL_IR;
      return fence;
    end
    case ($urandom_range(
        2, 0
    ))
      0: fence.op = FENCE_SFENCE_VMA;
      1: fence.op = FENCE_HFENCE_VVMA;
      default: fence.op = FENCE_HFENCE_GVMA;
    endcase
    fence.global_op = 1'($urandom_range(1, 0));
    fence.addr_valid = 1'($urandom_range(1, 0));
    fence.addr = {$urandom(), $urandom()};
    fence.asid_valid = 1'($urandom_range(1, 0));
    fence.asid = asid_t'($urandom());
    fence.vmid_valid = 1'($urandom_range(1, 0));
    fence.vmid = vmid_t'($urandom());
    return fence;
  endfunction

  function automatic fence_req_t make_fence(fence_op_e op, logic global_op, logic addr_valid,
                                            vaddr_t addr);
    fence_req_t fence;
    fence = '0;
    fence.op = op;
    fence.global_op = global_op;
    fence.addr_valid = addr_valid;
    fence.addr = addr;
    fence.asid_valid = op == FENCE_SFENCE_VMA;
    fence.asid = 16'h0042;
    fence.vmid_valid = op != FENCE_SFENCE_VMA;
    fence.vmid = 14'h0123;
    return fence;
  endfunction

  function automatic command_t random_command();
    command_t command;
    command.first = ppn_t'({$urandom(), $urandom()});
    command.last  = command.first + ppn_t'($urandom_range(RangeSpan, 0));
    if (command.last < command.first) command.last = '1;
    return command;
  endfunction

  // A transfer seen in one cycle is booked at the next sample, after its edge
  logic fence_taken[Cores];
  logic command_taken;

  task automatic drive_sources();
    for (int unsigned core = 0; core < Cores; core++) begin
      if (fence_taken[core]) begin
        model_accept_fence(core, fence_req[core]);
        fence_req_valid[core] = 1'b0;
      end
      if (!fence_req_valid[core]) begin
        if (directed_fences[core].size() != 0) begin
          fence_req[core] = directed_fences[core].pop_front();
          fence_req[core].id = next_id[core];
          fence_req_valid[core] = 1'b1;
          next_id[core]++;
        end else if (fence_budget[core] != 0) begin
          if (fence_gap[core] != 0) begin
            fence_gap[core]--;
          end else begin
            fence_req[core] = random_fence();
            fence_req[core].id = next_id[core];
            fence_req_valid[core] = 1'b1;
            next_id[core]++;
            fence_budget[core]--;
            fence_gap[core] = $urandom_range(fence_gap_max, 0);
          end
        end
      end
      fence_taken[core] = fence_req_valid[core] && fence_req_ready[core];
    end
    if (command_taken) begin
      model_accept_command(cmd);
      cmd_valid = 1'b0;
    end
    if (!cmd_valid) begin
      if (directed_commands.size() != 0) begin
        cmd = directed_commands.pop_front();
        cmd_valid = 1'b1;
      end else if (command_budget != 0) begin
        if (command_gap != 0) begin
          command_gap--;
        end else begin
          cmd = random_command();
          cmd_valid = 1'b1;
          command_budget--;
          command_gap = $urandom_range(command_gap_max, 0);
        end
      end
    end
    command_taken = cmd_valid && cmd_ready;
    walk_starving = starve_request;
  endtask

  task automatic idle_sources();
    for (int unsigned core = 0; core < Cores; core++) begin
      fence_req_valid[core] = 1'b0;
      fence_req[core] = '0;
      fence_taken[core] = 1'b0;
      next_id[core] = '0;
    end
    cmd_valid = 1'b0;
    command_taken = 1'b0;
    cmd = '0;
    walk_starving = starve_request;
    for (int unsigned target = 0; target < Targets; target++) begin
      target_ack[target]  = 1'b0;
      target_seen[target] = 1'b0;
      target_done[target] = 1'b0;
    end
  endtask

  // Forget everything in flight at once, even for a reset shorter than a cycle
  always @(negedge rst_n) begin
    model_reset();
    idle_sources();
  end

  // Sample in mid-cycle and drive for the next edge
  always @(negedge clk) begin
    if (!rst_n) begin
      check_reset_outputs();
      model_reset();
      idle_sources();
    end else begin
      monitor_channel();
      check_completions();
      check_controller();
      drive_targets();
      drive_sources();
    end
  end

  // Nothing left to send or to answer
  function automatic logic quiet();
    logic busy;
    busy = op_active || cmd_valid || command_taken || directed_commands.size() != 0 ||
        command_budget != 0 || waiting_commands.size() != 0 || done_commands.size() != 0;
    for (int unsigned core = 0; core < Cores; core++) begin
      busy |= fence_req_valid[core] || fence_taken[core] || directed_fences[core].size() != 0 ||
          fence_budget[core] != 0 || sent_fences[core].size() != 0;
    end
    return !busy;
  endfunction

  task automatic wait_quiet(input string step);
    int unsigned waited;
    waited = 0;
    while (!quiet()) begin
      @(posedge clk);
      waited++;
      if (waited > DrainCycles) begin
        fail($sformatf("%s did not drain", step));
        return;
      end
    end
    repeat (4) @(posedge clk);
    $display("[%0d] %s drained: %0d operations, %0d fences, %0d barriers, %0d commands", cycle,
             step, ops_completed, fences_acked, barriers_acked, commands_done);
  endtask

  // Reset lands at a random point of the cycle, never on the sampling edge
  function automatic int unsigned reset_offset();
    int unsigned offset;
    offset = $urandom_range(8, 1);
    return (offset >= 5) ? offset + 1 : offset;
  endfunction

  task automatic reset_block(input int unsigned cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1 rst_n = 1'b1;
  endtask

  task automatic set_targets(input int unsigned delay_max, input int unsigned zero_percent,
                             input int unsigned delay_min = 0);
    ack_delay_min = delay_min;
    ack_delay_max = delay_max;
    ack_zero_percent = zero_percent;
  endtask

  task automatic push_fence(input int unsigned core, input fence_req_t fence);
    directed_fences[core].push_back(fence);
  endtask

  // Wait for the controller to start an operation, up to a bound
  task automatic wait_start(input int unsigned bound, output int unsigned waited);
    int unsigned starts;
    starts = ctrl_starts;
    waited = 0;
    while (ctrl_starts == starts && waited <= bound) begin
      @(posedge clk);
      waited++;
    end
  endtask

  // Wait until a core has its next acknowledgment, up to a bound
  task automatic wait_ack(input int unsigned core, input int unsigned bound, output logic seen);
    int unsigned acks;
    int unsigned waited;
    acks   = acks_per_core[core];
    waited = 0;
    while (acks_per_core[core] == acks && waited <= bound) begin
      @(posedge clk);
      waited++;
    end
    seen = acks_per_core[core] != acks;
  endtask

  // Random fences from every core and commands, with resets in mid-operation
  task automatic test_random();
    int unsigned rounds;
    rounds = 4;
    for (int unsigned round = 0; round < rounds; round++) begin
      $display("[%0d] random round %0d", cycle, round);
      set_targets(round == 1 ? 120 : 24, 25);
      fence_gap_max   = (round == 2) ? 0 : 40;
      command_gap_max = 60;
      barrier_percent = 15;
      for (int unsigned core = 0; core < Cores; core++) fence_budget[core] = 40;
      command_budget = 25;

      // Short starving pulses, each well under the hold limit
      fork
        begin
          repeat (6) begin
            repeat ($urandom_range(900, 100)) @(posedge clk);
            starve_request = 1'b1;
            repeat ($urandom_range(300, 10)) @(posedge clk);
            starve_request = 1'b0;
          end
        end
      join_none

      // Reset once an operation is partly acknowledged, then drain what follows
      if (round != rounds - 1) begin
        int unsigned waited;
        waited = 0;
        while (!(op_active && !op_complete) && waited < DrainCycles) begin
          @(posedge clk);
          waited++;
        end
        repeat ($urandom_range(3, 0)) @(posedge clk);
        repeat (reset_offset()) #1;
        if (op_active) resets_in_operation++;
        $display("[%0d] reset in mid-operation (epoch %0d)", cycle, model_epoch);
        rst_n = 1'b0;
        starve_request = 1'b0;
        for (int unsigned core = 0; core < Cores; core++) begin
          push_fence(core, random_fence());
          fence_budget[core] = 20;
        end
        directed_commands.push_back(random_command());
        repeat ($urandom_range(4, 1)) @(posedge clk);
        #1 rst_n = 1'b1;
        $display("[%0d] reset released, a fence waits on every core", cycle);
      end
      wait fork;
      wait_quiet($sformatf("random round %0d", round));
    end
    if (resets_in_operation == 0) fail("no reset landed in an operation");
  endtask

  // Barriers complete after their own core's operations and never broadcast
  task automatic test_barrier();
    int unsigned broadcasts;
    int unsigned core0_acks;
    int unsigned waited;
    logic seen;

    $display("[%0d] barrier alone", cycle);
    set_targets(4, 50);
    broadcasts = ops_broadcast;
    push_fence(0, make_fence(FENCE_INVAL_IR, 1'b0, 1'b0, '0));
    wait_ack(0, 50, seen);
    if (!seen) fail("lone barrier not acknowledged");
    else if (last_ack_latency[0] > BarrierLatency) begin
      fail($sformatf("lone barrier took %0d cycles", last_ack_latency[0]));
    end
    wait_quiet("barrier alone");
    if (ops_broadcast != broadcasts) fail("barrier broadcast an operation");

    $display("[%0d] barriers behind slow operations", cycle);
    set_targets(80, 0, 40);
    broadcasts = ops_broadcast;
    core0_acks = acks_per_core[0];
    push_fence(0, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, 64'h0000_7fff_1234_5000));
    push_fence(0, make_fence(FENCE_INVAL_IR, 1'b0, 1'b0, '0));
    push_fence(0, make_fence(FENCE_HFENCE_GVMA, 1'b0, 1'b1, 64'h0000_0012_3456_7000));
    push_fence(0, make_fence(FENCE_INVAL_IR, 1'b0, 1'b0, '0));
    push_fence(0, make_fence(FENCE_INVAL_IR, 1'b0, 1'b0, '0));
    wait_start(50, waited);

    // Another core's barrier does not wait for core 0
    if (Cores > 1) begin
      push_fence(Cores - 1, make_fence(FENCE_INVAL_IR, 1'b0, 1'b0, '0));
      wait_ack(Cores - 1, 50, seen);
      if (!seen) fail("barrier of an idle core waited for another core");
      else if (last_ack_latency[Cores-1] > BarrierLatency) begin
        fail($sformatf("barrier of an idle core took %0d cycles", last_ack_latency[Cores-1]));
      end
      if (acks_per_core[0] != core0_acks) fail("core 0 operation finished before the slow targets");
    end
    wait_quiet("barriers behind operations");
    if (ops_broadcast - broadcasts != 2) begin
      fail($sformatf("%0d operations broadcast for two fences", ops_broadcast - broadcasts));
    end

    $display("[%0d] barrier beside a command", cycle);
    directed_commands.push_back('{first: 44'h100, last: 44'h1ff});
    push_fence(0, make_fence(FENCE_INVAL_IR, 1'b0, 1'b0, '0));
    wait_quiet("barrier beside a command");

    $display("[%0d] barrier-heavy random traffic", cycle);
    set_targets(16, 30);
    fence_gap_max   = 4;
    barrier_percent = 60;
    for (int unsigned core = 0; core < Cores; core++) fence_budget[core] = 40;
    wait_quiet("barrier-heavy traffic");
  endtask

  // Starvation guard: hold, release, time limit
  task automatic test_starve();
    int unsigned waited;
    int unsigned held_start;
    logic seen;

    $display("[%0d] hold until the starving waiter is answered", cycle);
    set_targets(4, 50);
    starve_request = 1'b1;
    @(posedge clk);
    push_fence(0, make_fence(FENCE_HFENCE_GVMA, 1'b1, 1'b1, 64'h0000_0040_0000_0000));
    wait_start(1000, waited);
    if (waited <= 1000) fail($sformatf("operation started %0d cycles into the hold", waited));
    if (!hold) fail("hold not published while the operation waits");
    starve_request = 1'b0;
    wait_start(20, waited);
    if (waited > StartLatency + 2)
      fail($sformatf("held operation took %0d cycles after release", waited));
    wait_quiet("hold and release");

    $display("[%0d] hold without a limit for a waiter that is never answered", cycle);
    starve_request = 1'b1;
    @(posedge clk);
    held_start = cycle;
    push_fence(1 % Cores, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, 64'h0000_0000_8000_1000));
    push_fence(2 % Cores, make_fence(FENCE_HFENCE_VVMA, 1'b1, 1'b0, '0));
    directed_commands.push_back('{first: 44'h4000, last: 44'h43ff});
    wait_start(LongHold, waited);
    if (waited <= LongHold) fail($sformatf("held operation started after %0d cycles", waited));
    else $display("[%0d] still held after %0d cycles", cycle, waited);
    if (!hold) fail("hold not published while the operations wait");

    // The next operation is held again for a waiter that starves after the release
    starve_request = 1'b0;
    wait_start(20, waited);
    if (waited > StartLatency + 2) begin
      fail($sformatf("first operation took %0d cycles after release", waited));
    end
    repeat (2) @(posedge clk);
    starve_request = 1'b1;
    wait_start(LongHold, waited);
    if (waited <= LongHold) begin
      fail($sformatf("second operation was not held again (%0d cycles)", waited));
    end
    starve_request = 1'b0;
    wait_quiet("hold without a limit");
    $display("[%0d] unlimited hold phase took %0d cycles", cycle, cycle - held_start);

    $display("[%0d] walk starts starving during an operation", cycle);
    set_targets(60, 0, 30);
    push_fence(0, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b0, '0));
    push_fence(0, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, 64'h0000_0000_0000_3000));
    wait_start(50, waited);
    starve_request = 1'b1;
    wait_ack(0, 200, seen);
    if (!seen) fail("running operation did not finish under the hold");
    wait_start(800, waited);
    if (waited <= 800) fail("queued operation started while the walk was starving");
    starve_request = 1'b0;
    wait_quiet("starving during an operation");

    $display("[%0d] barrier during a hold", cycle);
    set_targets(4, 50);
    starve_request = 1'b1;
    @(posedge clk);
    push_fence(0, make_fence(FENCE_HFENCE_GVMA, 1'b0, 1'b0, '0));
    push_fence(0, make_fence(FENCE_INVAL_IR, 1'b0, 1'b0, '0));
    repeat (20) @(posedge clk);
    if (Cores > 1) begin
      push_fence(1, make_fence(FENCE_INVAL_IR, 1'b0, 1'b0, '0));
      wait_ack(1, 50, seen);
      if (!seen) fail("barrier of another core held by the guard");
    end
    repeat (300) @(posedge clk);
    if (sent_fences[0].size() != 2) fail("core 0 barrier passed its held operation");
    starve_request = 1'b0;
    wait_quiet("barrier during a hold");

    $display("[%0d] reset during a hold clears the published hold", cycle);
    starve_request = 1'b1;
    push_fence(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b0, '0));
    repeat (3000) @(posedge clk);
    if (!hold) fail("hold not published before the reset");
    #2 reset_block(3);
    if (hold) fail("hold published after the reset");
    push_fence(0, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b0, '0));
    wait_start(3000, waited);
    if (waited <= 3000) fail($sformatf("operation after reset held only %0d cycles", waited));
    starve_request = 1'b0;
    wait_start(20, waited);
    if (waited > StartLatency + 2) begin
      fail($sformatf("operation after reset took %0d cycles after release", waited));
    end
    wait_quiet("reset during a hold");
  endtask

  // Reset at chosen points of an operation, and a fence in the first cycle after it
  task automatic test_reset();
    int unsigned waited;
    for (int unsigned point = 0; point < 12; point++) begin
      $display("[%0d] reset point %0d", cycle, point);
      set_targets(30 + 10 * point, 0);
      for (int unsigned core = 0; core < Cores; core++) begin
        push_fence(core, random_fence());
        push_fence(core, random_fence());
      end
      directed_commands.push_back(random_command());
      wait_start(200, waited);
      repeat (point * 3) @(posedge clk);
      repeat (reset_offset()) #1;
      if (op_active) resets_in_operation++;
      rst_n = 1'b0;
      for (int unsigned core = 0; core < Cores; core++) directed_fences[core].delete();
      directed_commands.delete();
      repeat (2) @(posedge clk);
      for (int unsigned core = 0; core < Cores; core++) begin
        push_fence(core, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, 64'h0000_0000_0010_0000));
      end
      directed_commands.push_back('{first: 44'h0, last: 44'hfff});
      #1 rst_n = 1'b1;
      set_targets(8, 30);
      wait_quiet($sformatf("reset point %0d", point));
      if (model_epoch != epoch_t'(Cores + 1)) begin
        fail($sformatf("epoch %0d after reset and %0d operations", model_epoch, Cores + 1));
      end
    end
    if (resets_in_operation < 8) fail("too few resets landed in an operation");
  endtask

  // Stimulus
  initial begin
    string name;
    cycle = 0;
    errors = 0;
    starve_request = 1'b0;
    command_budget = 0;
    command_gap = 0;
    fence_gap_max = 0;
    command_gap_max = 0;
    barrier_percent = 10;
    set_targets(8, 25);
    for (int unsigned core = 0; core < Cores; core++) begin
      fence_budget[core] = 0;
      fence_gap[core] = 0;
      last_ack_latency[core] = 0;
      acks_per_core[core] = 0;
    end
    if (!$value$plusargs("test=%s", name)) name = "random";
    test_name = {"shootdown_", name};
    $display("[0] %s: %0d cores, %0d slices, fence queues of %0d", test_name, Cores, Slices,
             QueueDepth);

    // Reset with a fence already waiting on every core
    idle_sources();
    model_reset();

    // Pulse the reset before the first clock edge, because a random start state sees no falling edge at time zero
    rst_n = 1'b0;
    #1 rst_n = 1'b1;
    #1 rst_n = 1'b0;
    for (int unsigned core = 0; core < Cores; core++) begin
      push_fence(core, make_fence(FENCE_SFENCE_VMA, 1'b0, 1'b1, 64'h0000_0000_1234_5000));
    end
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
    $display("[%0d] reset released", cycle);
    wait_quiet("first fences");

    case (name)
      "random":  test_random();
      "barrier": test_barrier();
      "starve":  test_starve();
      "reset":   test_reset();
      default:   fail({"unknown test ", name});
    endcase

    // Every fence and command answered exactly once
    $display("[%0d] %0d fences sent, %0d acknowledged; %0d commands sent, %0d done", cycle,
             fences_sent, fences_acked, commands_sent, commands_done);
    $display("[%0d] %0d operations broadcast, %0d completed, %0d start and %0d done events", cycle,
             ops_broadcast, ops_completed, start_events, done_events);
    if (start_events != ctrl_starts || done_events != ctrl_ends) fail("event count mismatch");
    if (ops_completed == 0 || fences_acked == 0) fail("no traffic completed");
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "errors");
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // Reset rule of the outputs
  logic outputs_quiet;
  logic outputs_known;

  always_comb begin
    outputs_quiet = {ctrl_inv_valid, inv_valid, cmd_done, start_event, done_event} === 5'b00000;
    outputs_known = !$isunknown({ctrl_inv_valid, inv_valid, cmd_ready, cmd_done, start_event,
                                 done_event, ctrl_ack});
    for (int core = 0; core < Cores; core++) begin
      outputs_quiet &= {ctrl_fence_pop[core], ctrl_fence_ack_valid[core], fence_ack_valid[core]} === 3'b000;
      outputs_known &= !$isunknown({ctrl_fence_pop[core], ctrl_fence_ack_valid[core],
                                    fence_ack_valid[core], fence_req_ready[core],
                                    ctrl_fence_valid[core]});
    end
  end

  alp_reset_check #(
      .Name("shootdown controller")
  ) u_reset_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .quiet_i(outputs_quiet),
      .known_i(outputs_known)
  );

endmodule
