// Tag-attribute engine unit test
module tb;
  import alp_pkg::*;
  import alp_ref_pkg::*;
  import tag_tb_pkg::*;

`ifdef TAG_TB_CONTEXTS
  localparam int unsigned Contexts = `TAG_TB_CONTEXTS;
`else
  localparam int unsigned Contexts = 8;
`endif
`ifdef TAG_TB_CACHE
  localparam int unsigned CacheEntries = `TAG_TB_CACHE;
`else
  localparam int unsigned CacheEntries = 64;
`endif

  function automatic alp_cfg_t make_cfg();
    alp_cfg_t cfg = AlpDefaultCfg;
    cfg.TagContexts = Contexts;
    cfg.TagCacheEntries = CacheEntries;
    return cfg;
  endfunction

  localparam alp_cfg_t Cfg = make_cfg();

  // Memory layout
  localparam paddr_t TableBase = 56'h0000_0000_4000_0000;
  localparam ppn_t DescPoolBase = 44'h0000_0060_000;
  localparam longint unsigned DescPoolPages = 64'h4000;
  localparam int unsigned IdCount = 256;
  localparam int unsigned AckBound = 8;
  localparam int unsigned ItemBound = 30000;
  localparam longint unsigned WatchdogCycles = 400000;
  localparam tag_attr_t TagAttrOffTb = '{mode: TAG_OFF, granule: GRANULE_16, storage: 1'b0};

  // Change made to the tables with an operation
  typedef enum int {
    CHANGE_NONE,
    CHANGE_PAGES,
    CHANGE_REGION,
    CHANGE_DESC_RAW,
    CHANGE_SUMMARY_RAW,
    CHANGE_CTRL
  } change_e;

  typedef struct {
    inv_t op;
    change_e change;
    ppn_t page;
    int unsigned count;
    int unsigned region;
    tag_attr_t attr;
    logic [15:0] raw_desc;
    ref_word_t raw_summary;
    ctrl_t new_ctrl;
  } op_request_t;

  typedef struct {
    mem_src_id_t src;
    paddr_t addr;
    longint unsigned due;
    bit sampled;
    ref_word_t data;
  } pending_t;

  typedef enum int {
    CTL_IDLE,
    CTL_RUN,
    CTL_HOLD,
    CTL_GAP
  } ctl_e;

  logic clk;
  logic rst_n;
  ctrl_t ctrl;
  logic walk_valid;
  walk_rsp_t walk;
  logic walk_ready;
  logic fill_valid;
  walk_rsp_t fill;
  logic fill_ready;
  logic mem_req_valid;
  mem_req_t mem_req;
  logic mem_req_ready;
  logic mem_rsp_valid;
  mem_rsp_t mem_rsp;
  logic inv_valid;
  inv_t inv;
  logic inv_ack;
  epoch_t epoch;

  alp_tag_engine #(
      .Cfg(Cfg)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .ctrl_i         (ctrl),
      .walk_valid_i   (walk_valid),
      .walk_i         (walk),
      .walk_ready_o   (walk_ready),
      .fill_valid_o   (fill_valid),
      .fill_o         (fill),
      .fill_ready_i   (fill_ready),
      .mem_req_valid_o(mem_req_valid),
      .mem_req_o      (mem_req),
      .mem_req_ready_i(mem_req_ready),
      .mem_rsp_valid_i(mem_rsp_valid),
      .mem_rsp_i      (mem_rsp),
      .inv_valid_i    (inv_valid),
      .inv_i          (inv),
      .inv_ack_o      (inv_ack),
      .epoch_i        (epoch)
  );

  // Environment
  alp_mem_image mem;
  alp_page_pool pool;
  alp_tag_builder tags;
  alp_ref_model model;
  int unsigned table_regions;

  // Knobs
  int unsigned walk_gap_percent;
  int unsigned fill_ready_percent;
  int unsigned mem_ready_percent;
  int unsigned latency_min;
  int unsigned latency_max;
  int unsigned late_sample_percent;
  bit mem_stall;
  bit release_on_op;
  bit random_ops;
  int unsigned op_gap_min;
  int unsigned op_gap_max;
  int unsigned fence_percent;
  int unsigned ctrl_change_percent;
  int unsigned epoch_skew_percent;
  int unsigned reset_request;
  int unsigned reset_length;
  bit release_request;
  int release_delay;
  longint unsigned op_start_at;
  bit present_on_op;
  int present_skew;

  // Scoreboard
  tag_item send_q[$];
  tag_item presented;
  tag_item inflight[int];
  tag_item finished_items[$];
  bit id_busy[IdCount];
  tag_op ops[$];
  op_request_t op_queue[$];
  int started;
  int completed;
  pending_t pending[$];
  bit seen_tb;
  ctl_e ctl_state;
  int unsigned ctl_count;
  int unsigned random_op_wait;
  tag_op op_now;
  longint unsigned cycle;
  int unsigned errors;
  int unsigned reads_total;
  int unsigned outputs;
  int unsigned resets_done;
  bit first_after_reset;

  // Coverage counts
  int unsigned stale_arrivals;
  int unsigned refreshed_items;
  int unsigned held_stale_items;
  int unsigned fault_fills;
  int unsigned tag_faults;
  int unsigned bypass_items;
  int unsigned ops_run;
  int unsigned tag_ops_run;
  int unsigned ahead_arrivals;
  int unsigned busy_tag_ops;
  int unsigned first_cycle_answers;
  bit responding;

  string test_name;
  int unsigned items;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Report a failed check and stop, so a broken design cannot hang the run
  function automatic void fail(string text);
    errors++;
    $display("FAIL cycle %0d: %s", cycle, text);
    $fatal(1, "tag engine check failed");
  endfunction

  // Environment with an empty table
  function automatic void build_env(int unsigned regions);
    mem = new();
    pool = new(DescPoolBase, DescPoolPages);
    model = new(mem);
    table_regions = regions;
    tags = new(mem, pool, TableBase, regions);
    for (int unsigned region = 0; region < regions; region++) begin
      tags.set_region(region, alp_tag_attr(TAG_OFF, GRANULE_16, 1'b0));
    end
  endfunction

  function automatic tag_attr_t random_attr();
    return alp_tag_attr(tag_mode_e'($urandom_range(3)), tag_granule_e'($urandom_range(2)),
                        1'($urandom_range(1)));
  endfunction

  function automatic ppn_t page_in(int unsigned region, int unsigned page);
    return ppn_t'(region) * 512 + ppn_t'(page);
  endfunction

  // Tell whether the memory refuses a read
  function automatic bit refused(paddr_t addr);
    foreach (model.deny_rules[index]) begin
      if (addr >= model.deny_rules[index].first && addr <= model.deny_rules[index].last &&
          model.deny_rules[index].deny_access) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Walk result on a host page, tag attributes off as the walker sends it
  function automatic walk_rsp_t make_result(ppn_t ppn, page_size_e size);
    walk_rsp_t result = '0;
    result.vpn = {$urandom(), $urandom()};
    result.vpn[VpnWidth-1:18] = (VpnWidth - 18)'($urandom_range(2));
    result.fill.entry.regime = regime_e'($urandom_range(3));
    result.fill.entry.global_page = $urandom_range(4) == 0;
    result.fill.entry.asid = asid_t'($urandom_range(1, 3));
    result.fill.entry.vmid = vmid_t'($urandom_range(1, 2));
    result.fill.entry.vpn = result.vpn[EntryVpnWidth-1:0];
    result.fill.entry.size = size;
    result.fill.entry.leaf_size = page_size_e'($urandom_range(3, int'(size)));
    result.fill.entry.ppn = ppn;
    result.fill.entry.vs_perm = vs_perm_t'($urandom());
    result.fill.entry.g_perm = g_perm_t'($urandom());
    result.fill.entry.pbmt = pbmt_e'($urandom_range(2));
    result.fill.entry.tag_attr = TagAttrOffTb;
    result.fill.gpa_vpn = {$urandom(), $urandom()};
    if ($urandom_range(9) == 0) result.fill.store_fault.kind = fault_e'($urandom_range(1, 3));
    return result;
  endfunction

  // Turn a result into a walk fault of a random stage
  function automatic void make_fault(ref walk_rsp_t result);
    result.fill.fault.kind = fault_e'($urandom_range(1, 3));
    result.fill.fault.stage = fault_stage_e'($urandom_range(2));
    result.fill.fault.implicit = 1'($urandom_range(1));
    result.fill.fault.gpa = {$urandom(), $urandom()};
  endfunction

  // Queue a result, its epoch is taken when it is presented
  task automatic send(walk_rsp_t result, int skew = 0);
    tag_item item = new();
    int id;
    do id = $urandom_range(IdCount - 1); while (id_busy[id]);
    id_busy[id] = 1'b1;
    item.id = id;
    item.sent = result;
    item.sent.slice = slice_id_t'(id >> 6);
    item.sent.miss_id = slice_miss_id_t'(id >> 3);
    item.sent.core = core_id_t'(id);
    item.epoch_in = skew;
    send_q.push_back(item);
  endtask

  function automatic int id_of(walk_rsp_t result);
    return {result.slice, result.miss_id, result.core};
  endfunction

  // Engine count of applied operations, as the interface defines it
  function automatic int engine_done();
    return (inv_valid && seen_tb) ? started : completed;
  endfunction

  // Result of a lookup as the reference model gives it
  function automatic fill_t expected_fill(walk_rsp_t result, ctrl_t settings);
    return model.tag_join(result.fill, settings);
  endfunction

  function automatic bit outside_table(walk_rsp_t result, ctrl_t settings);
    return !settings.tag_enable || (longint'(result.fill.entry.ppn) >> 9) >=
        longint'(settings.tag_regions);
  endfunction

  // Walk port
  task automatic accept_walk();
    tag_item item = presented;
    int done_now = engine_done();
    int behind;
    if (first_after_reset) begin
      if (!(walk_valid && walk_ready)) fail("result not accepted in the first cycle after reset");
      first_after_reset = 1'b0;
    end
    if (!(walk_valid && walk_ready)) return;
    if (item == null) begin
      fail("ready handshake without a presented result");
      return;
    end
    presented = null;
    item.accepted = 1'b1;
    item.accepted_at = cycle;
    item.done_in = done_now;
    item.bypass = item.sent.fill.fault.kind != FAULT_NONE || outside_table(item.sent, ctrl);
    behind = done_now - item.epoch_in;
    item.stale_in = behind >= 5;
    if (behind >= 0 && behind < 5) begin
      foreach (ops[index]) begin
        if (ops[index].number > item.epoch_in && ops[index].first_at <= cycle && fence_hits(
                ops[index].op, item.sent
            )) begin
          item.stale_in = 1'b1;
        end
      end
    end
    if (item.stale_in) stale_arrivals++;
    if (behind < 0) ahead_arrivals++;
    if (item.bypass) bypass_items++;
    item.reads_before = reads_total;
    item.versions.push_back('{label: started, fill: expected_fill(item.sent, ctrl)});
    inflight[item.id] = item;
  endtask

  // Check each fill when it first shows
  task automatic watch_fill();
    tag_item item;
    int possible[$];
    int chosen;
    int first_allowed;
    bit found;
    if (!fill_valid) return;
    if (!inflight.exists(id_of(fill))) begin
      fail($sformatf("fill for unknown result %0d", id_of(fill)));
      return;
    end
    item = inflight[id_of(fill)];
    if (!item.visible) begin
      item.visible = 1'b1;
      item.visible_at = cycle;
      item.seen = fill;
      if (fill.vpn != item.sent.vpn) fail("fill changed the request address");
      possible_epochs(item, ops, possible);
      chosen = -1000;
      foreach (possible[index]) begin
        if (epoch_t'(possible[index]) == fill.fill.epoch) chosen = possible[index];
      end
      if (chosen == -1000) begin
        fail($sformatf(
             "result %0d left with epoch %0d, allowed %p (arrived %0d, done %0d)",
             item.id,
             fill.fill.epoch,
             possible,
             item.epoch_in,
             item.done_in
             ));
      end else begin
        if (chosen > item.done_in) refreshed_items++;
        if (chosen < engine_done()) held_stale_items++;

        // Content current at the epoch, or any later change
        first_allowed = 0;
        foreach (item.versions[index]) begin
          if (item.versions[index].label <= chosen) first_allowed = index;
        end
        found = 1'b0;
        foreach (item.versions[index]) begin
          if (index >= first_allowed && same_content(item.versions[index].fill, fill.fill)) begin
            found = 1'b1;
          end
        end
        if (!found) begin
          fail($sformatf(
               "result %0d content at epoch %0d: got %s",
               item.id,
               chosen,
               model.fill_string(
                   fill.fill
               )
               ));
          foreach (item.versions[index]) begin
            $display("  expected after operation %0d: %s", item.versions[index].label,
                     model.fill_string(item.versions[index].fill));
          end
        end
      end
      if (fill.fill.fault.kind != FAULT_NONE) fault_fills++;
      if (item.sent.fill.fault.kind == FAULT_NONE && fill.fill.fault.kind == FAULT_ACCESS) begin
        tag_faults++;
      end
    end else if (fill != item.seen) begin
      fail("fill changed while waiting");
    end
    if (fill_ready) begin
      inflight.delete(item.id);
      id_busy[item.id] = 1'b0;
      finished_items.push_back(item);
      outputs++;
      if (outputs % 500 == 0) begin
        $display("cycle %0d: %0d fills checked, %0d reads, %0d operations", cycle, outputs,
                 reads_total, ops_run);
      end
    end
  endtask

  // Memory model, out of order with random latency
  task automatic memory_step();
    pending_t entry;
    int ready_list[$];
    int pick;
    int source;
    bit owner;
    mem_rsp_valid <= 1'b0;
    if (mem_req_valid && mem_req_ready) begin
      if (mem_req.kind != MEM_TAG_READ) fail("memory request of another kind");
      source = int'(mem_req.src[MemSrcIdWidth-2:0]);
      if (!mem_req.src[MemSrcIdWidth-1] || source >= int'(Contexts)) begin
        fail($sformatf("memory request from source %0d", mem_req.src));
      end
      if (mem_req.paddr[2:0] != '0) fail("memory request not 8-byte aligned");
      foreach (pending[index]) begin
        if (pending[index].src == mem_req.src) fail("second read of one context outstanding");
      end
      owner = 1'b0;
      foreach (inflight[id]) begin
        if (!inflight[id].bypass && inflight[id].sent.core == mem_req.core) owner = 1'b1;
      end
      if (!owner) fail($sformatf("memory request for core %0d with no result", mem_req.core));
      if (!(mem_req.paddr >= TableBase && mem_req.paddr < TableBase + 64'h100000) &&
          !(mem_req.paddr >= (paddr_t'(DescPoolBase) << 12) &&
            mem_req.paddr < (paddr_t'(DescPoolBase + ppn_t'(DescPoolPages)) << 12))) begin
        fail($sformatf("memory read outside the tag tables at %h", mem_req.paddr));
      end
      entry.src = mem_req.src;
      entry.addr = mem_req.paddr;
      entry.due = cycle + longint'($urandom_range(latency_max, latency_min));
      entry.sampled = $urandom_range(99) >= late_sample_percent;
      entry.data = mem.read64(mem_req.paddr);
      pending.push_back(entry);
      reads_total++;
    end
    responding = 1'b0;
    mem_rsp <= 'x;
    if (release_request && pending.size() != 0) begin
      respond(0);
      release_request = 1'b0;
      op_start_at = cycle + longint'(release_delay);
    end else if (!mem_stall) begin
      foreach (pending[index]) if (pending[index].due <= cycle) ready_list.push_back(index);
      if (ready_list.size() != 0) begin
        pick = ready_list[$urandom_range(ready_list.size()-1)];
        respond(pick);
      end
    end
    mem_req_ready <= $urandom_range(99) < mem_ready_percent;
  endtask

  // Drive one response for the next cycle
  task automatic respond(int index);
    pending_t entry = pending[index];
    mem_rsp_t response;
    response.src   = entry.src;
    response.data  = entry.sampled ? entry.data : mem.read64(entry.addr);
    response.fault = refused(entry.addr);
    mem_rsp_valid <= 1'b1;
    mem_rsp <= response;
    pending.delete(index);
    responding = 1'b1;
  endtask

  // Present the next result, its epoch relative to the engine now
  task automatic drive_walk();
    tag_item item;
    int done_now = engine_done();
    if (walk_valid && !walk_ready) return;
    walk_valid <= 1'b0;
    walk <= 'x;
    if (send_q.size() == 0 || $urandom_range(99) < walk_gap_percent) return;
    item = send_q.pop_front();
    if (item.epoch_in == 0 && epoch_skew_percent != 0 && $urandom_range(
            99
        ) < epoch_skew_percent) begin
      item.epoch_in = ($urandom_range(4) == 0 && started > completed) ? 1 : -$urandom_range(7, 1);
    end
    item.epoch_in = done_now + item.epoch_in;
    if (item.epoch_in < 0) item.epoch_in = 0;
    item.sent.fill.epoch = epoch_t'(item.epoch_in);
    presented = item;
    walk_valid <= 1'b1;
    walk <= item.sent;
  endtask

  // Apply the table change that goes with an operation
  task automatic apply_change(op_request_t request, ref ctrl_t settings);
    case (request.change)
      CHANGE_PAGES: begin
        for (int unsigned page = 0; page < request.count; page++) begin
          tags.set_page(request.page + ppn_t'(page), request.attr);
        end
      end
      CHANGE_REGION: tags.set_region(request.region, request.attr);
      CHANGE_DESC_RAW: begin
        tags.set_page(request.page, request.attr);
        tags.write_desc_raw(request.page, request.raw_desc);
      end
      CHANGE_SUMMARY_RAW: tags.write_summary_raw(request.region, request.raw_summary);
      CHANGE_CTRL: settings = request.new_ctrl;
      default: ;
    endcase
  endtask

  function automatic op_request_t empty_request();
    op_request_t request;
    request.op = '0;
    request.change = CHANGE_NONE;
    request.page = '0;
    request.count = 0;
    request.region = 0;
    request.attr = TagAttrOffTb;
    request.raw_desc = '0;
    request.raw_summary = '0;
    request.new_ctrl = '0;
    return request;
  endfunction

  // Random operation, a fence or a tag-policy change
  function automatic op_request_t random_request();
    op_request_t request = empty_request();
    int unsigned choice = $urandom_range(99);
    int unsigned region = $urandom_range(table_regions - 1);
    request.attr = random_attr();
    if (choice < fence_percent) begin
      request.op.op = inv_op_e'($urandom_range(2));
      request.op.global_op = 1'($urandom_range(1));
      request.op.core = core_id_t'($urandom());
      request.op.addr_valid = 1'($urandom_range(1));
      request.op.vpn = {$urandom(), $urandom()};
      request.op.vpn[VpnWidth-1:18] = (VpnWidth - 18)'($urandom_range(2));
      request.op.asid_valid = 1'($urandom_range(1));
      request.op.asid = asid_t'($urandom_range(1, 3));
      request.op.vmid_valid = 1'($urandom_range(1));
      request.op.vmid = vmid_t'($urandom_range(1, 2));
      request.change = CHANGE_NONE;
      return request;
    end
    request.op.op = INV_TAG_POLICY;
    request.op.global_op = 1'b1;
    choice = $urandom_range(99);
    if (choice < ctrl_change_percent || (!ctrl.tag_enable && choice < 50)) begin
      request.change   = CHANGE_CTRL;
      request.new_ctrl = ctrl;
      if ($urandom_range(1)) request.new_ctrl.tag_enable = !ctrl.tag_enable;
      else
        request.new_ctrl.tag_regions = (ctrl.tag_regions == table_regions) ?
          table_regions - 4 : table_regions;
      request.op.hpa_first = '0;
      request.op.hpa_last  = '1;
    end else if (choice < 45) begin
      request.change = CHANGE_PAGES;
      request.page   = page_in(region, $urandom_range(511));
      request.count  = $urandom_range(3, 1);
      if (request.page + request.count > page_in(table_regions, 0)) request.count = 1;
      request.op.hpa_first = request.page;
      request.op.hpa_last  = request.page + ppn_t'(request.count - 1);
    end else if (choice < 60) begin
      request.change = CHANGE_REGION;
      request.region = region;
      request.op.hpa_first = page_in(region, 0);
      request.op.hpa_last = page_in(region, 511);
    end else if (choice < 70) begin
      request.change = CHANGE_DESC_RAW;
      request.page = page_in(region, $urandom_range(511));
      request.raw_desc = $urandom_range(1) ? 16'h0020 : 16'h000c;
      request.op.hpa_first = request.page;
      request.op.hpa_last = request.page;
    end else if (choice < 75) begin
      request.change = CHANGE_SUMMARY_RAW;
      request.region = region;
      request.raw_summary = 64'h41;
      request.op.hpa_first = page_in(region, 0);
      request.op.hpa_last = page_in(region, 511);
    end else if (choice < 85) begin
      request.change = CHANGE_PAGES;
      region = (region == table_regions - 1) ? region - 1 : region;
      request.page = page_in(region, 510);
      request.count = 4;
      request.op.hpa_first = request.page;
      request.op.hpa_last = request.page + 3;
    end else begin
      request.change = CHANGE_NONE;
      request.op.hpa_first = page_in(region, $urandom_range(511));
      request.op.hpa_last = request.op.hpa_first + ppn_t'($urandom_range(1024));
    end
    return request;
  endfunction

  // Controller model, one operation at a time
  task automatic controller_step();
    op_request_t request;
    ctrl_t settings;
    case (ctl_state)
      CTL_IDLE: begin
        if (random_ops && op_queue.size() == 0) begin
          if (random_op_wait == 0) begin
            op_queue.push_back(random_request());
            random_op_wait = $urandom_range(op_gap_max, op_gap_min);
          end else begin
            random_op_wait--;
          end
        end
        if (op_queue.size() != 0 && cycle >= op_start_at) begin
          request  = op_queue.pop_front();
          settings = ctrl;
          apply_change(request, settings);
          started++;
          op_now = new();
          op_now.op = request.op;
          op_now.op.epoch = epoch_t'(started);
          op_now.number = started;
          op_now.first_at = cycle + 1;
          ops.push_back(op_now);
          ops_run++;
          if (request.op.op == INV_TAG_POLICY) tag_ops_run++;
          if (request.op.op == INV_TAG_POLICY && (pending.size() != 0 || responding)) begin
            busy_tag_ops++;
          end
          if (request.op.op == INV_TAG_POLICY && responding) first_cycle_answers++;
          if (present_on_op && send_q.size() != 0) begin
            presented = send_q.pop_front();
            presented.epoch_in = engine_done() + present_skew;
            presented.sent.fill.epoch = epoch_t'(presented.epoch_in);
            walk_valid <= 1'b1;
            walk <= presented.sent;
            present_on_op = 1'b0;
          end
          if (request.op.op == INV_TAG_POLICY) begin
            foreach (inflight[id]) begin
              inflight[id].versions.push_back('{label: started,
                                              fill: expected_fill(inflight[id].sent, settings)});
            end
          end
          ctrl <= settings;
          inv <= op_now.op;
          inv_valid <= 1'b1;
          ctl_state = CTL_RUN;
          ctl_count = 0;
          if (release_on_op && pending.size() != 0) begin
            respond(0);
            release_on_op = 1'b0;
            if (request.op.op == INV_TAG_POLICY) first_cycle_answers++;
          end
        end
      end
      CTL_RUN: begin
        ctl_count++;
        if (ctl_count > AckBound) begin
          fail($sformatf("operation %0d not acknowledged", op_now.number));
          ctl_state = CTL_HOLD;
          ctl_count = 0;
        end
      end
      CTL_HOLD: begin
        if (ctl_count == 0) begin
          inv_valid <= 1'b0;
          inv <= 'x;
          completed++;
          epoch <= epoch_t'(completed);
          ctl_state = CTL_GAP;
          ctl_count = $urandom_range(3, 1);
        end else begin
          ctl_count--;
        end
      end
      default: begin
        ctl_count--;
        if (ctl_count == 0) ctl_state = CTL_IDLE;
      end
    endcase
  endtask

  // Acknowledgment from the engine
  task automatic sample_ack();
    if (!inv_ack) return;
    if (ctl_state != CTL_RUN || op_now.acked) begin
      fail("acknowledgment without an operation waiting for it");
      return;
    end
    op_now.acked = 1'b1;
    op_now.ack_at = cycle;
    ctl_state = CTL_HOLD;
    ctl_count = $urandom_range(6);
  endtask

  // Forget everything in flight at a reset
  task automatic clear_flight();
    foreach (inflight[id]) id_busy[id] = 1'b0;
    inflight.delete();
    if (presented != null) send_q.push_front(presented);
    presented = null;
    foreach (send_q[index]) begin
      send_q[index].epoch_in = 0;
      send_q[index].accepted = 1'b0;
    end
    pending.delete();
    ops.delete();
    op_queue.delete();
    started = 0;
    completed = 0;
    ctl_state = CTL_IDLE;
    random_op_wait = op_gap_min;
  endtask

  // Per-cycle protocol work, all on values from before the edge
  always @(posedge clk) begin
    cycle++;
    if (cycle > WatchdogCycles) begin
      $display("FAIL %s: watchdog after %0d cycles", test_name, cycle);
      $fatal(1, "watchdog");
    end
    if (!rst_n) begin
      if (walk_ready || fill_valid || mem_req_valid || inv_ack) begin
        fail("port active while in reset");
      end
      if (reset_length != 0) begin
        reset_length--;
      end else begin
        rst_n <= 1'b1;
        first_after_reset = send_q.size() != 0;
        if (first_after_reset) begin
          presented = send_q.pop_front();
          presented.epoch_in = 0;
          presented.sent.fill.epoch = '0;
          walk_valid <= 1'b1;
          walk <= presented.sent;
        end
      end
    end else if (reset_request != 0) begin
      reset_request--;
      resets_done++;
      $display("cycle %0d: reset with %0d results in flight", cycle, inflight.size());
      rst_n <= 1'b0;
      walk_valid <= 1'b0;
      fill_ready <= 1'b0;
      mem_rsp_valid <= 1'b0;
      inv_valid <= 1'b0;
      epoch <= '0;
      seen_tb <= 1'b0;
      reset_length = $urandom_range(4, 1);
      clear_flight();
    end else begin
      sample_ack();
      accept_walk();
      watch_fill();
      memory_step();
      drive_walk();
      fill_ready <= $urandom_range(99) < fill_ready_percent;
      controller_step();
      seen_tb <= inv_valid;
      foreach (inflight[id]) begin
        if (cycle - inflight[id].accepted_at > ItemBound) begin
          fail($sformatf("result %0d not filled after %0d cycles", id, ItemBound));
          inflight[id].accepted_at = cycle;
        end
      end
    end
  end

  // Wait until everything sent has filled
  task automatic drain(int unsigned limit = 200000);
    int unsigned waited = 0;
    while (send_q.size() != 0 || presented != null || inflight.size() != 0 ||
           op_queue.size() != 0 || ctl_state != CTL_IDLE) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail($sformatf("not drained: %0d queued, %0d in flight", send_q.size(), inflight.size()));
        return;
      end
    end
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  // Send one result and wait for its fill, report its reads
  task automatic one(walk_rsp_t result, string label, int unsigned reads_expected = 999);
    int unsigned reads_start = reads_total;
    tag_item item;
    send(result);
    item = send_q[$];
    drain();
    if (reads_expected != 999 && reads_total - reads_start != reads_expected) begin
      fail($sformatf("%s: %0d reads, expected %0d", label, reads_total - reads_start, reads_expected
           ));
    end
    $display("cycle %0d: %s: %s size %0d fault %0d, %0d reads", cycle, label, attr_string(
             item.seen.fill.entry.tag_attr), item.seen.fill.entry.size, item.seen.fill.fault.kind,
             reads_total - reads_start);
  endtask

  function automatic void expect_fill(tag_item item, tag_attr_t attr, page_size_e size,
                                      fault_e kind, string label);
    if (item.seen.fill.fault.kind != kind) begin
      fail($sformatf("%s: fault %0d, expected %0d", label, item.seen.fill.fault.kind, kind));
    end else if (kind == FAULT_NONE && (item.seen.fill.entry.tag_attr != attr ||
                                        item.seen.fill.entry.size != size)) begin
      fail($sformatf(
           "%s: %s size %0d, expected %s size %0d",
           label,
           attr_string(
               item.seen.fill.entry.tag_attr
           ),
           item.seen.fill.entry.size,
           attr_string(
               attr
           ),
           size
           ));
    end
    if (kind == FAULT_ACCESS && item.seen.fill.fault.stage != FAULT_AFTER_LEAF) begin
      fail($sformatf("%s: tag fault at stage %0d", label, item.seen.fill.fault.stage));
    end
  endfunction

  task automatic run_op(op_request_t request);
    int target = started + 1;
    op_queue.push_back(request);
    while (completed < target) @(negedge clk);
  endtask

  function automatic op_request_t page_change(ppn_t page, tag_attr_t attr);
    op_request_t request = empty_request();
    request.op.op = INV_TAG_POLICY;
    request.op.global_op = 1'b1;
    request.op.hpa_first = page;
    request.op.hpa_last = page;
    request.change = CHANGE_PAGES;
    request.page = page;
    request.count = 1;
    request.attr = attr;
    return request;
  endfunction

  function automatic op_request_t fence(inv_op_e kind, bit addr_valid, vpn_t vpn, bit asid_valid,
                                        asid_t asid, bit vmid_valid, vmid_t vmid);
    op_request_t request = empty_request();
    request.op.op = kind;
    request.op.addr_valid = addr_valid;
    request.op.vpn = vpn;
    request.op.asid_valid = asid_valid;
    request.op.asid = asid;
    request.op.vmid_valid = vmid_valid;
    request.op.vmid = vmid;
    request.change = CHANGE_NONE;
    return request;
  endfunction

  // Encodings, sizes, errors, bypass and cache reuse
  task automatic test_basic();
    walk_rsp_t result;
    tag_summary_t summary;
    tag_item item;
    build_env(16);
    ctrl = tags.ctrl(1'b1);
    tags.set_region(0, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1));
    tags.set_region(1, alp_tag_attr(TAG_ASYNC, GRANULE_32, 1'b0));
    tags.set_region(2, alp_tag_attr(TAG_STORE_ONLY, GRANULE_64, 1'b1));
    tags.set_region(4, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1));
    tags.set_page(page_in(4, 5), alp_tag_attr(TAG_ASYNC, GRANULE_64, 1'b1));
    tags.set_page(page_in(4, 6), alp_tag_attr(TAG_OFF, GRANULE_32, 1'b0));
    summary = '0;
    summary.uniform = 1'b1;
    summary.reserved_low = 4'h2;
    tags.write_summary_raw(5, summary);
    summary = '0;
    summary.uniform = 1'b1;
    summary.reserved_high = 8'h80;
    tags.write_summary_raw(6, summary);
    summary = '0;
    summary.uniform = 1'b1;
    summary.granule = GRANULE_RSV;
    tags.write_summary_raw(7, summary);
    tags.set_page(page_in(8, 1), alp_tag_attr(TAG_SYNC, GRANULE_32, 1'b1));
    tags.write_desc_raw(page_in(8, 3), 16'h0100);
    tags.write_desc_raw(page_in(8, 4), 16'h000c);
    tags.set_page(page_in(9, 1), alp_tag_attr(TAG_ASYNC, GRANULE_16, 1'b0));
    summary = mem.read64(tags.summary_addr(9));
    summary.granule = GRANULE_RSV;
    tags.write_summary_raw(9, summary);
    tags.set_region(10, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b0));
    model.deny(tags.summary_addr(10), tags.summary_addr(10) + 7, 1'b1, 1'b0);
    tags.set_page(page_in(11, 1), alp_tag_attr(TAG_ASYNC, GRANULE_32, 1'b0));
    model.deny(tags.desc_addr(page_in(11, 8)), tags.desc_addr(page_in(11, 8)) + 1, 1'b1, 1'b0);
    wait_cycles(3);

    $display("basic: uniform regions and the size rule");
    one(make_result(page_in(0, 3), SIZE_4K), "uniform 4 KiB", 1);
    expect_fill(finished_items[$], alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1), SIZE_4K, FAULT_NONE,
                "uniform 4 KiB");
    one(make_result(page_in(0, 4), SIZE_2M), "uniform 2 MiB from the cache", 0);
    expect_fill(finished_items[$], alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1), SIZE_2M, FAULT_NONE,
                "uniform 2 MiB");
    one(make_result(page_in(0, 9), SIZE_1G), "uniform 1 GiB as its 2 MiB piece", 0);
    expect_fill(finished_items[$], alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1), SIZE_2M, FAULT_NONE,
                "uniform 1 GiB");
    one(make_result(page_in(1, 17), SIZE_64K), "uniform 64 KiB", 1);
    expect_fill(finished_items[$], alp_tag_attr(TAG_ASYNC, GRANULE_32, 1'b0), SIZE_64K, FAULT_NONE,
                "uniform 64 KiB");
    one(make_result(page_in(2, 0), SIZE_1G), "store-only region", 1);

    $display("basic: descriptors");
    one(make_result(page_in(4, 5), SIZE_2M), "descriptor page of a 2 MiB leaf", 2);
    expect_fill(finished_items[$], alp_tag_attr(TAG_ASYNC, GRANULE_64, 1'b1), SIZE_4K, FAULT_NONE,
                "descriptor page");
    one(make_result(page_in(4, 6), SIZE_64K), "neighbour in the same descriptor word", 0);
    expect_fill(finished_items[$], alp_tag_attr(TAG_OFF, GRANULE_32, 1'b0), SIZE_4K, FAULT_NONE,
                "same word");
    one(make_result(page_in(4, 4), SIZE_4K), "copied descriptor in the same word", 0);
    one(make_result(page_in(4, 9), SIZE_1G), "next descriptor word", 1);

    $display("basic: reserved encodings and memory errors");
    one(make_result(page_in(5, 0), SIZE_4K), "summary reserved bits 9:6", 1);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_4K, FAULT_ACCESS, "reserved low");
    one(make_result(page_in(6, 0), SIZE_2M), "summary reserved bits 63:56", 1);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_2M, FAULT_ACCESS, "reserved high");
    one(make_result(page_in(7, 0), SIZE_4K), "uniform summary granule 3", 1);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_4K, FAULT_ACCESS, "granule 3");
    one(make_result(page_in(8, 3), SIZE_4K), "descriptor reserved bits", 2);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_4K, FAULT_ACCESS, "descriptor reserved");
    one(make_result(page_in(8, 4), SIZE_4K), "descriptor granule 3", 1);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_4K, FAULT_ACCESS, "descriptor granule");
    one(make_result(page_in(8, 2), SIZE_4K), "good descriptor beside bad ones", 0);
    one(make_result(page_in(9, 1), SIZE_4K), "non-uniform summary, granule field unused", 2);
    one(make_result(page_in(10, 0), SIZE_4K), "summary read error", 1);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_4K, FAULT_ACCESS, "summary error");
    one(make_result(page_in(10, 0), SIZE_4K), "summary read error again", 1);
    one(make_result(page_in(11, 8), SIZE_4K), "descriptor read error", 2);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_4K, FAULT_ACCESS, "descriptor error");
    one(make_result(page_in(11, 12), SIZE_4K), "descriptor beside the error", 1);

    $display("basic: pages outside the table and walk faults");
    one(make_result(page_in(16, 3), SIZE_4K), "outside 4 KiB", 0);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_4K, FAULT_NONE, "outside 4 KiB");
    one(make_result(page_in(40, 3), SIZE_1G), "outside 1 GiB", 0);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_2M, FAULT_NONE, "outside 1 GiB");
    one(make_result(page_in(20, 3), SIZE_64K), "outside 64 KiB", 0);
    for (int stage = 0; stage < 3; stage++) begin
      result = make_result(page_in(0, 1), SIZE_1G);
      make_fault(result);
      result.fill.fault.stage = fault_stage_e'(stage);
      one(result, $sformatf("walk fault at stage %0d", stage), 0);
      item = finished_items[$];
      if (!same_content(item.seen.fill, result.fill)) fail("walk fault changed on its way");
    end

    $display("basic: tagging off");
    ctrl.tag_enable = 1'b0;
    wait_cycles(2);
    one(make_result(page_in(0, 1), SIZE_1G), "tagging off 1 GiB", 0);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_1G, FAULT_NONE, "off 1 GiB");
    one(make_result(page_in(4, 5), SIZE_2M), "tagging off over descriptors", 0);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_2M, FAULT_NONE, "off 2 MiB");
    ctrl.tag_enable = 1'b1;
    wait_cycles(2);
    one(make_result(page_in(4, 5), SIZE_4K), "tagging on again, cached", 0);
  endtask

  // Case S1, a change of one page meets a read of its region
  task automatic test_s1();
    tag_item item;
    int unsigned reads_start;
    build_env(8);
    ctrl = tags.ctrl(1'b1);
    for (int unsigned region = 0; region < 8; region++) begin
      tags.set_region(region, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1));
    end
    late_sample_percent = 0;
    wait_cycles(3);

    $display("s1: summary read in flight across a change of another page");
    mem_stall = 1'b1;
    send(make_result(page_in(2, 100), SIZE_2M));
    item = send_q[$];
    while (pending.size() == 0) @(negedge clk);
    run_op(page_change(page_in(2, 5), alp_tag_attr(TAG_ASYNC, GRANULE_64, 1'b1)));
    reads_start = reads_total;
    mem_stall   = 1'b0;
    drain();
    expect_fill(item, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1), SIZE_4K, FAULT_NONE,
                "page read across the change");
    if (item.seen.fill.epoch != epoch_t'(started)) fail("page read across the change left stale");
    if (reads_total - reads_start != 2) fail("old summary was not read again");
    one(make_result(page_in(2, 5), SIZE_4K), "changed page", 1);
    expect_fill(finished_items[$], alp_tag_attr(TAG_ASYNC, GRANULE_64, 1'b1), SIZE_4K, FAULT_NONE,
                "changed page");

    $display("s1: finished context waiting for the output across a change");
    fill_ready_percent = 0;
    send(make_result(page_in(6, 0), SIZE_4K));
    item = send_q[$];
    while (!item.visible) @(negedge clk);
    send(make_result(page_in(3, 10), SIZE_2M));
    item = send_q[$];
    while (!(item.accepted && reads_total - item.reads_before >= 1 && pending.size() == 0)) begin
      @(negedge clk);
    end
    wait_cycles(8);
    reads_start = reads_total;
    run_op(page_change(page_in(3, 7), alp_tag_attr(TAG_OFF, GRANULE_32, 1'b0)));
    wait_cycles(100);
    if (reads_total - reads_start < 1) fail("finished context did not read again");
    fill_ready_percent = 100;
    drain();
    expect_fill(item, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1), SIZE_4K, FAULT_NONE,
                "finished context");

    $display("s1: cached summary of a changed region");
    one(make_result(page_in(4, 1), SIZE_2M), "cache the summary", 1);
    run_op(page_change(page_in(4, 2), alp_tag_attr(TAG_STORE_ONLY, GRANULE_16, 1'b0)));
    one(make_result(page_in(4, 1), SIZE_2M), "same page after the change", 2);
    expect_fill(finished_items[$], alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1), SIZE_4K, FAULT_NONE,
                "after the change");
    one(make_result(page_in(4, 2), SIZE_2M), "changed page", 0);
    expect_fill(finished_items[$], alp_tag_attr(TAG_STORE_ONLY, GRANULE_16, 1'b0), SIZE_4K,
                FAULT_NONE, "changed page");

    $display("s1: old summary answered in the first cycle of the operation");
    mem_stall = 1'b1;
    send(make_result(page_in(5, 50), SIZE_2M));
    item = send_q[$];
    while (pending.size() == 0) @(negedge clk);
    release_on_op = 1'b1;
    run_op(page_change(page_in(5, 51), alp_tag_attr(TAG_ASYNC, GRANULE_32, 1'b1)));
    mem_stall = 1'b0;
    drain();
    expect_fill(item, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1), SIZE_4K, FAULT_NONE,
                "answer in the first cycle");
    one(make_result(page_in(5, 51), SIZE_4K), "changed page in the word read again", 0);
    expect_fill(finished_items[$], alp_tag_attr(TAG_ASYNC, GRANULE_32, 1'b1), SIZE_4K, FAULT_NONE,
                "changed page");

    // Start the operation d cycles after the old summary is answered, so it
    // meets the answer, the fill pass in each stage and the finished context
    $display("s1: operation at each cycle after the old summary returns");
    for (int delay = 0; delay < 8; delay++) begin
      int unsigned region = 8 + delay;
      build_env(24);
      ctrl = tags.ctrl(1'b1);
      for (int unsigned index = 0; index < 24; index++) begin
        tags.set_region(index, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1));
      end
      mem_stall = 1'b1;
      send(make_result(page_in(region, 300), SIZE_2M));
      item = send_q[$];
      while (pending.size() == 0) @(negedge clk);
      op_start_at = '1;
      op_queue.push_back(page_change(page_in(region, 301), alp_tag_attr(TAG_ASYNC, GRANULE_32, 1'b0)
                         ));
      release_delay   = delay;
      release_request = 1'b1;
      while (release_request || op_queue.size() != 0) @(negedge clk);
      op_start_at = 0;
      mem_stall   = 1'b0;
      drain();
      // From four cycles on the result may already sit in the output register
      if (delay < 4 || item.seen.fill.epoch == epoch_t'(started)) begin
        expect_fill(item, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1), SIZE_4K, FAULT_NONE, $sformatf(
                    "operation %0d cycles after the answer", delay));
        if (item.seen.fill.epoch != epoch_t'(started)) begin
          fail($sformatf("operation %0d cycles after the answer left the result stale", delay));
        end
      end else begin
        $display("cycle %0d: operation %0d cycles after the answer met the filled result", cycle,
                 delay);
      end
      one(make_result(page_in(region, 301), SIZE_4K), $sformatf("changed page, delay %0d", delay));
      expect_fill(finished_items[$], alp_tag_attr(TAG_ASYNC, GRANULE_32, 1'b0), SIZE_4K, FAULT_NONE,
                  "changed page");
    end
  endtask

  // Case R7, a 1 GiB page across the end of the table
  task automatic test_r7();
    build_env(600);
    ctrl = tags.ctrl(1'b1);
    tags.set_region(550, alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1));
    tags.set_page(page_in(560, 3), alp_tag_attr(TAG_ASYNC, GRANULE_32, 1'b0));
    wait_cycles(3);
    one(make_result(page_in(700, 9), SIZE_1G), "1 GiB page, first access outside", 0);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_2M, FAULT_NONE, "outside piece");
    one(make_result(page_in(550, 9), SIZE_1G), "same page inside", 1);
    expect_fill(finished_items[$], alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b1), SIZE_2M, FAULT_NONE,
                "inside piece");
    one(make_result(page_in(560, 3), SIZE_1G), "same page over descriptors", 2);
    expect_fill(finished_items[$], alp_tag_attr(TAG_ASYNC, GRANULE_32, 1'b0), SIZE_4K, FAULT_NONE,
                "descriptor piece");
    one(make_result(page_in(599, 511), SIZE_1G), "last region of the table", 1);
    one(make_result(page_in(600, 0), SIZE_1G), "first region past the table", 0);
    expect_fill(finished_items[$], TagAttrOffTb, SIZE_2M, FAULT_NONE, "past the end");
  endtask

  // Receipt checks and epoch refresh
  task automatic test_epoch();
    walk_rsp_t result;
    tag_item item;
    vpn_t region_vpn;
    build_env(16);
    ctrl = tags.ctrl(1'b1);
    for (int unsigned region = 0; region < 16; region++) begin
      tags.set_region(region, random_attr());
    end
    region_vpn = vpn_t'(1) << 18;
    wait_cycles(3);
    for (int unsigned index = 0; index < 3; index++) begin
      run_op(fence(INV_HFENCE_GVMA, 1'b0, '0, 1'b0, '0, 1'b1, 14'd2));
    end

    $display("epoch: arrivals against the history");
    result = make_result(page_in(1, 0), SIZE_4K);
    result.fill.entry.regime = REGIME_SINGLE;
    result.fill.entry.global_page = 1'b0;
    result.fill.entry.asid = 16'd1;
    result.vpn = region_vpn;
    send(result, 0);
    drain();
    if (finished_items[$].seen.fill.epoch != epoch_t'(completed)) fail("current result restamped");
    run_op(fence(INV_SFENCE_VMA, 1'b1, region_vpn, 1'b1, 16'd1, 1'b0, '0));
    run_op(fence(INV_SFENCE_VMA, 1'b1, region_vpn, 1'b1, 16'd3, 1'b0, '0));
    send(result, -2);
    drain();
    if (finished_items[$].seen.fill.epoch != epoch_t'(completed - 2)) begin
      fail("result behind an overlapping fence not left stale");
    end
    send(result, -1);
    drain();
    if (finished_items[$].seen.fill.epoch != epoch_t'(completed)) begin
      fail("result behind a fence of another ASID not stamped current");
    end
    send(result, -5);
    drain();
    if (finished_items[$].seen.fill.epoch != epoch_t'(completed - 5)) fail("too old not stale");

    $display("epoch: arrival in the first cycle of an overlapping fence");
    run_op(fence(INV_SFENCE_VMA, 1'b1, region_vpn, 1'b1, 16'd3, 1'b0, '0));
    walk_gap_percent = 100;
    send(result);
    present_on_op = 1'b1;
    present_skew  = -1;
    run_op(fence(INV_SFENCE_VMA, 1'b1, region_vpn, 1'b1, 16'd1, 1'b0, '0));
    walk_gap_percent = 0;
    drain();
    if (finished_items[$].accepted_at != ops[ops.size()-1].first_at) begin
      fail("result not accepted in the first cycle of the fence");
    end
    if (finished_items[$].seen.fill.epoch != epoch_t'(completed - 2)) begin
      fail("result met in the first cycle of an overlapping fence not left stale");
    end

    $display("epoch: held in a context across fences");
    mem_stall = 1'b1;
    result = make_result(page_in(2, 0), SIZE_4K);
    result.fill.entry.regime = REGIME_TWO;
    result.fill.entry.vmid = 14'd1;
    send(result);
    item = send_q[$];
    while (pending.size() == 0) @(negedge clk);
    run_op(fence(INV_HFENCE_GVMA, 1'b0, '0, 1'b0, '0, 1'b1, 14'd2));
    run_op(fence(INV_HFENCE_VVMA, 1'b0, '0, 1'b0, '0, 1'b1, 14'd2));
    mem_stall = 1'b0;
    drain();
    if (item.seen.fill.epoch != epoch_t'(completed)) fail("held result not refreshed");
    mem_stall = 1'b1;
    result.fill.entry.ppn = page_in(6, 0);
    send(result);
    item = send_q[$];
    while (pending.size() == 0) @(negedge clk);
    run_op(fence(INV_HFENCE_GVMA, 1'b0, '0, 1'b0, '0, 1'b1, 14'd1));
    run_op(fence(INV_HFENCE_GVMA, 1'b0, '0, 1'b0, '0, 1'b1, 14'd2));
    mem_stall = 1'b0;
    drain();
    if (item.seen.fill.epoch != epoch_t'(completed - 2)) fail("overlapped held result refreshed");

    $display("epoch: queued in the bypass across tag-policy ranges");
    fill_ready_percent = 0;
    result = make_result(page_in(20, 0), SIZE_1G);
    send(result);
    send(make_result(page_in(21, 0), SIZE_4K));
    send(make_result(page_in(22, 7), SIZE_4K));
    item = send_q[$];
    while (!item.accepted) @(negedge clk);
    run_op(page_change(page_in(3, 0), alp_tag_attr(TAG_SYNC, GRANULE_16, 1'b0)));
    begin
      op_request_t request = page_change(page_in(22, 7), TagAttrOffTb);
      request.change = CHANGE_NONE;
      run_op(request);
    end
    fill_ready_percent = 100;
    drain();
    if (item.seen.fill.epoch != epoch_t'(completed - 1)) fail("overlapped queued result refreshed");

    $display("epoch: result one ahead while an operation runs");
    epoch_skew_percent = 100;
    random_ops = 1'b1;
    op_gap_min = 0;
    op_gap_max = 4;
    fence_percent = 100;
    for (int unsigned index = 0; index < 200; index++) begin
      send(make_result(page_in($urandom_range(15), $urandom_range(511)), SIZE_4K));
    end
    drain();
    random_ops = 1'b0;
    drain();
  endtask

  // Results that need no read pass contexts waiting on memory
  task automatic test_bypass();
    walk_rsp_t result;
    tag_item   item;
    build_env(32);
    ctrl = tags.ctrl(1'b1);
    wait_cycles(3);
    mem_stall = 1'b1;
    for (int unsigned index = 0; index < Contexts; index++) begin
      send(make_result(page_in(index, 1), SIZE_4K));
    end
    while (pending.size() < Contexts) @(negedge clk);
    $display("bypass: %0d contexts wait on memory", Contexts);
    for (int unsigned index = 0; index < 6; index++) begin
      result = make_result(page_in(40 + index, 1), SIZE_2M);
      if (index % 2 == 1) make_fault(result);
      send(result);
    end
    item = send_q[$];
    wait_cycles(60);
    if (!item.visible || send_q.size() != 0) fail("bypass results waited behind memory reads");
    send(make_result(page_in(31, 1), SIZE_4K));
    wait_cycles(20);
    if (walk_ready && walk_valid) fail("result accepted with every context busy");
    if (send_q.size() != 0 || presented == null) fail("lookup result not held at the port");
    mem_stall = 1'b0;
    drain();
  endtask

  // Random tables for the random tests
  task automatic random_tables(int unsigned regions);
    tag_summary_t summary;
    build_env(regions);
    for (int unsigned region = 0; region < regions; region++) begin
      int unsigned kind = $urandom_range(99);
      tags.set_region(region, random_attr());
      if (kind < 35) begin
        for (int unsigned count = 0; count < 6; count++) begin
          tags.set_page(page_in(region, $urandom_range(511)), random_attr());
        end
      end else if (kind < 40) begin
        tags.set_page(page_in(region, 8), random_attr());
        tags.write_desc_raw(page_in(region, $urandom_range(11, 8)), 16'h0010 << $urandom_range(3));
      end else if (kind < 43) begin
        summary = mem.read64(tags.summary_addr(region));
        summary.reserved_low = 4'h1;
        tags.write_summary_raw(region, summary);
      end
    end
    model.deny(tags.summary_addr(3), tags.summary_addr(3) + 7, 1'b1, 1'b0);
    tags.set_page(page_in(5, 0), random_attr());
    model.deny(tags.desc_addr(page_in(5, 64)), tags.desc_addr(page_in(5, 64)) + 31, 1'b1, 1'b0);
    ctrl = tags.ctrl(1'b1);
  endtask

  // Random results over the table and past its end
  task automatic random_traffic(int unsigned count, int unsigned fault_percent);
    walk_rsp_t result;
    for (int unsigned index = 0; index < count; index++) begin
      int unsigned region = $urandom_range(table_regions + 3);
      result = make_result(page_in(region, $urandom_range(511)), page_size_e'($urandom_range(3)));
      if ($urandom_range(99) < fault_percent) make_fault(result);
      send(result);
      while (send_q.size() > 8) @(negedge clk);
    end
  endtask

  task automatic test_random();
    random_tables(24);
    random_ops = 1'b1;
    epoch_skew_percent = 5;
    random_traffic(items, 8);
    drain(400000);
  endtask

  task automatic test_off();
    random_tables(24);
    ctrl.tag_enable = 1'b0;
    random_ops = 1'b1;
    fence_percent = 100;
    random_traffic(1500, 8);
    drain(400000);
    if (reads_total != 0) fail($sformatf("%0d reads with tagging off", reads_total));
  endtask

  task automatic test_reset();
    random_tables(24);
    random_ops = 1'b1;
    for (int unsigned round = 0; round < 4; round++) begin
      random_traffic(300, 8);
      reset_request = 1;
      while (reset_request != 0 || !rst_n) @(negedge clk);
      wait_cycles(2);
    end
    random_traffic(300, 8);
    drain(400000);
    if (resets_done != 4) fail("not every reset ran");
  endtask

  initial begin
    int unsigned value;
    if (!$value$plusargs("test=%s", test_name)) test_name = "tag_random";

    // Make a falling reset edge before the first clock, the flops start unknown
    rst_n = 1'b1;
    #0.5 rst_n = 1'b0;
    ctrl = '0;
    walk_valid = 1'b0;
    walk = '0;
    fill_ready = 1'b0;
    mem_req_ready = 1'b0;
    mem_rsp_valid = 1'b0;
    mem_rsp = '0;
    inv_valid = 1'b0;
    inv = 'x;
    epoch = '0;
    seen_tb = 1'b0;
    cycle = 0;
    walk_gap_percent = 20;
    fill_ready_percent = 70;
    mem_ready_percent = 70;
    latency_min = 1;
    latency_max = 40;
    late_sample_percent = 50;
    mem_stall = 1'b0;
    release_on_op = 1'b0;
    random_ops = 1'b0;
    op_gap_min = 10;
    op_gap_max = 120;
    fence_percent = 50;
    ctrl_change_percent = 4;
    epoch_skew_percent = 0;
    reset_request = 0;
    reset_length = 3;
    release_request = 1'b0;
    release_delay = 0;
    op_start_at = 0;
    present_on_op = 1'b0;
    present_skew = 0;
    ctl_state = CTL_IDLE;
    if ($value$plusargs("latency_max=%d", value)) latency_max = value;
    if ($value$plusargs("skew=%d", value)) epoch_skew_percent = value;
    if (!$value$plusargs("items=%d", items)) items = 10000;
    $display("test %s: %0d contexts, %0d cache entries", test_name, Contexts, CacheEntries);
    build_env(8);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    if (test_name != "tag_basic" && test_name != "tag_s1" && test_name != "tag_r7") begin
      fill_ready_percent = 70;
    end else begin
      fill_ready_percent = 100;
      walk_gap_percent   = 0;
    end
    case (test_name)
      "tag_basic": test_basic();
      "tag_s1_region_race": test_s1();
      "tag_s1": test_s1();
      "tag_r7": test_r7();
      "tag_epoch": test_epoch();
      "tag_bypass": test_bypass();
      "tag_off": test_off();
      "tag_reset": test_reset();
      "tag_random": test_random();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    drain();
    $display("%0d fills, %0d reads, %0d operations (%0d tag-policy), %0d resets", outputs,
             reads_total, ops_run, tag_ops_run, resets_done);
    $display("%0d stale arrivals, %0d refreshed, %0d left behind, %0d bypassed", stale_arrivals,
             refreshed_items, held_stale_items, bypass_items);
    $display("%0d arrivals one ahead, %0d tag-policy operations over outstanding reads",
             ahead_arrivals, busy_tag_ops);
    $display("%0d fault fills, %0d tag faults, %0d answers in a tag-policy first cycle",
             fault_fills, tag_faults, first_cycle_answers);
    if (errors == 0 && outputs != 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      $fatal(1, "test failed");
    end
    $finish;
  end

  // Reset rule of the outputs
  logic outputs_quiet;
  logic outputs_known;

  always_comb begin
    outputs_quiet = {fill_valid, mem_req_valid, inv_ack} === 3'b000;
    outputs_known = !$isunknown({walk_ready, fill_valid, mem_req_valid, inv_ack});
  end

  alp_reset_check #(
      .Name("tag-attribute engine")
  ) u_reset_check (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .quiet_i(outputs_quiet),
      .known_i(outputs_known)
  );

endmodule
