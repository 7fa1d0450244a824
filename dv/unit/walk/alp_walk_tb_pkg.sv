// Walk subsystem testbench classes
package alp_walk_tb_pkg;
  import alp_pkg::*;
  import alp_ref_pkg::*;
  import alp_mem_tb_pkg::*;

  // Ways a refused range is answered. An update-only range is refused with atomic_ok = 0
  // (REFUSE_CHECK) or allow = 0 (REFUSE_DENY) at the check port, or with an error on B
  // (REFUSE_SLVERR, REFUSE_DECERR) or on R (REFUSE_SLVERR_R, REFUSE_DECERR_R).
  typedef enum int {
    REFUSE_CHECK,
    REFUSE_SLVERR,
    REFUSE_DECERR,
    REFUSE_DENY,
    REFUSE_SLVERR_R,
    REFUSE_DECERR_R
  } refuse_e;

  typedef struct {
    paddr_t first;
    paddr_t last;
    bit access;
    bit atomic;
    refuse_e how;
  } refuse_rule_t;

  // Subordinate store over the reference model's memory image
  // Hardware swaps reach the image as AtomicCompare updates, so its listeners
  // tell them from testbench writes. race() arms a software write that lands
  // just before the next AtomicCompare to that word.
  class alp_image_store extends alp_word_store;
    alp_mem_image image;
    word_t race_writes[paddr_t];
    int unsigned races_fired;

    function new(alp_mem_image image);
      this.image = image;
    endfunction

    virtual function word_t read64(paddr_t addr);
      return image.read64(addr);
    endfunction

    virtual function void write64(paddr_t addr, word_t value);
      void'(image.atomic_compare64(addr, image.read64(addr), value));
    endfunction

    function void race(paddr_t addr, word_t value);
      race_writes[{addr[PaWidth-1:3], 3'b000}] = value;
    endfunction

    virtual function void before_atomic(paddr_t addr);
      paddr_t word = {addr[PaWidth-1:3], 3'b000};
      if (!race_writes.exists(word)) return;
      image.write64(word, race_writes[word]);
      race_writes.delete(word);
      races_fired++;
    endfunction
  endclass

  // Check-port and subordinate decisions from refused ranges
  // A range refuses every access (access) or only AtomicCompares (atomic),
  // either at the check port or with an AXI error response.
  class alp_range_rules extends alp_mem_rules;
    refuse_rule_t ranges[$];

    function void add(paddr_t first, paddr_t last, bit access, bit atomic, refuse_e how);
      refuse_rule_t rule;
      rule.first = first;
      rule.last = last;
      rule.access = access;
      rule.atomic = atomic;
      rule.how = how;
      ranges.push_back(rule);
    endfunction

    function void clear();
      ranges.delete();
    endfunction

    // Tell whether an AtomicCompare of the word is refused anywhere
    function bit refuses_atomic(paddr_t addr);
      foreach (ranges[i]) begin
        if (addr >= ranges[i].first && addr <= ranges[i].last &&
            (ranges[i].access || ranges[i].atomic))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    protected function int find(paddr_t addr, bit atomic, bit at_check);
      foreach (ranges[i]) begin
        if (addr < ranges[i].first || addr > ranges[i].last) continue;
        if (!(ranges[i].access || (atomic && ranges[i].atomic))) continue;
        if ((ranges[i].how inside {REFUSE_CHECK, REFUSE_DENY}) == at_check) return i;
      end
      return -1;
    endfunction

    protected function logic [1:0] error_of(refuse_e how);
      return (how inside {REFUSE_SLVERR, REFUSE_SLVERR_R}) ? AxiRespSlverr : AxiRespDecerr;
    endfunction

    virtual function bit allow(paddr_t addr, core_id_t core, chk_kind_e kind);
      int index = find(addr, kind == CHK_PTE_UPDATE, 1'b1);
      if (index < 0) return 1'b1;
      return !ranges[index].access && ranges[index].how != REFUSE_DENY;
    endfunction

    // A denied update keeps atomic_ok set, so allow alone refuses it
    virtual function bit atomic_ok(paddr_t addr);
      int index = find(addr, 1'b1, 1'b1);
      return index < 0 || ranges[index].how == REFUSE_DENY;
    endfunction

    virtual function logic [1:0] read_resp(paddr_t addr);
      int index = find(addr, 1'b0, 1'b0);
      if (index < 0) return AxiRespOkay;
      return error_of(ranges[index].how);
    endfunction

    // An error on R for a refused read, on B for a refused update only unless asked for on R
    virtual function void atomic_resp(paddr_t addr, output logic [1:0] r_resp,
                                      output logic [1:0] b_resp);
      int index = find(addr, 1'b1, 1'b0);
      r_resp = AxiRespOkay;
      b_resp = AxiRespOkay;
      if (index < 0) return;
      if (ranges[index].access || ranges[index].how inside {REFUSE_SLVERR_R, REFUSE_DECERR_R})
        r_resp = error_of(ranges[index].how);
      else b_resp = error_of(ranges[index].how);
    endfunction
  endclass

  // Scoreboard helpers, kept out of line because they are called in loops
  class alp_walk_checks;

    // Tell whether two walks touch a word that one of them updates
    static function bit conflict(alp_walk_result a, alp_walk_result b);
      foreach (a.updates[i]) begin
        foreach (b.reads[j]) if (a.updates[i].addr == b.reads[j]) return 1'b1;
      end
      foreach (b.updates[i]) begin
        foreach (a.reads[j]) if (b.updates[i].addr == a.reads[j]) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Tell whether a walk may make this memory access
    // A refused update is still issued, although the model records none.
    static function bit accesses(alp_walk_result result, mem_req_t request,
                                 alp_range_rules refusals);
      paddr_t word = {request.paddr[PaWidth-1:3], 3'b000};
      bit read_before = 1'b0;
      foreach (result.reads[i]) begin
        if ({result.reads[i][PaWidth-1:3], 3'b000} == word) read_before = 1'b1;
      end
      if (request.kind == MEM_PTE_READ) return read_before;
      foreach (result.updates[i]) begin
        if (result.updates[i].addr == word && result.updates[i].old_pte == request.compare &&
            result.updates[i].new_pte == request.swap)
          return 1'b1;
      end
      return read_before && refusals.refuses_atomic(word);
    endfunction
  endclass

  // One walk from request to result
  class alp_walk_item;
    walk_req_t req;
    string name;
    longint unsigned accept_cycle;
    alp_walk_result expected;
    alp_walk_result changed;
    bit has_changed;
    epoch_t settle_epoch;
    bit settled;
    epoch_t min_epoch;
    bit must_restart;
    bit force_changed;
    bit keep_epoch;
    bit stale_request;
    bit check_content;
  endclass

  // Walks queued, offered and held, per slice and miss entry
  // Usage: board = new(model, slices); board.queue(...) predicts a walk and
  // queues it on the slice of its page; the testbench moves it to presented
  // and to items as the handshakes happen.
  class alp_walk_board;
    localparam int unsigned MissIds = 1 << SliceMissIdWidth;

    alp_ref_model model;
    int unsigned slices;
    alp_walk_item items[MaxSlices][MissIds];
    bit busy[MaxSlices][MissIds];
    alp_walk_item send_q[MaxSlices][$];
    alp_walk_item presented[MaxSlices];
    alp_walk_item last_queued;
    int unsigned sent;
    int unsigned model_errors;

    function new(alp_ref_model model, int unsigned slices);
      this.model  = model;
      this.slices = slices;
    endfunction

    function int unsigned free_miss_id(int unsigned slice);
      bit used[MissIds];
      foreach (send_q[slice][i]) used[send_q[slice][i].req.miss_id] = 1'b1;
      if (presented[slice] != null) used[presented[slice].req.miss_id] = 1'b1;
      for (int unsigned id = 0; id < MissIds; id++) begin
        if (!busy[slice][id] && !used[id]) return id;
      end
      return MissIds;
    endfunction

    // Tell whether a new walk may run beside every open one
    function bit fits(alp_walk_result result);
      for (int unsigned slice = 0; slice < slices; slice++) begin
        foreach (send_q[slice][i]) begin
          if (alp_walk_checks::conflict(result, send_q[slice][i].expected)) return 1'b0;
        end
        if (presented[slice] != null && alp_walk_checks::conflict(
                result, presented[slice].expected
            ))
          return 1'b0;
        for (int unsigned id = 0; id < MissIds; id++) begin
          if (busy[slice][id] && alp_walk_checks::conflict(result, items[slice][id].expected))
            return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    // Queue one walk on the slice that owns its page
    // expect_kind is the fault written by hand from the privileged
    // specification; it cross-checks the reference model before the walk runs.
    function bit queue(string name, xlate_ctx_t ctx, vaddr_t va, access_e access, int expect_kind,
                       bit hlvx, core_id_t core);
      alp_walk_item item = new();
      vpn_t vpn = va[XlenWidth-1:PageOffsetWidth];
      int unsigned slice = int'(alp_slice_of(vpn, slices));
      int unsigned miss_id = free_miss_id(slice);
      if (miss_id == MissIds) return 1'b0;
      item.name = name;
      item.req = '0;
      item.req.slice = slice_id_t'(slice);
      item.req.miss_id = slice_miss_id_t'(miss_id);
      item.req.core = core;
      item.req.vpn = vpn;
      item.req.access = access;
      item.req.hlvx = hlvx;
      item.req.ctx = ctx;
      item.expected = model.walk(item.req);
      if (!fits(item.expected)) return 1'b0;
      if (expect_kind >= 0 && int'(item.expected.fill.fault.kind) != expect_kind) begin
        $error("%0t: case %s: reference model gives fault %0d, the specification %0d", $time, name,
               item.expected.fill.fault.kind, expect_kind);
        model_errors++;
      end
      item.check_content = 1'b1;
      send_q[slice].push_back(item);
      last_queued = item;
      sent++;
      return 1'b1;
    endfunction

    function int unsigned open_count();
      int unsigned count = 0;
      for (int unsigned slice = 0; slice < slices; slice++) begin
        count += send_q[slice].size() + 32'(presented[slice] != null);
        for (int unsigned id = 0; id < MissIds; id++) count += busy[slice][id];
      end
      return count;
    endfunction

    function int unsigned held_count();
      int unsigned count = 0;
      for (int unsigned slice = 0; slice < slices; slice++) begin
        for (int unsigned id = 0; id < MissIds; id++) count += busy[slice][id];
      end
      return count;
    endfunction

    // Tell whether a V = 1 walk is in flight
    function bit guest_open();
      for (int unsigned slice = 0; slice < slices; slice++) begin
        for (int unsigned id = 0; id < MissIds; id++) begin
          if (busy[slice][id] && items[slice][id].req.ctx.virt) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // Tell whether a memory access belongs to a walk in flight
    function bit access_expected(mem_req_t request, alp_range_rules refusals);
      for (int unsigned slice = 0; slice < slices; slice++) begin
        for (int unsigned id = 0; id < MissIds; id++) begin
          if (!busy[slice][id]) continue;
          if (alp_walk_checks::accesses(items[slice][id].expected, request, refusals)) return 1;
          if (!items[slice][id].has_changed) continue;
          if (alp_walk_checks::accesses(items[slice][id].changed, request, refusals)) return 1;
        end
      end
      return 1'b0;
    endfunction

    // List the walks in flight with the accesses the model expects of them
    function void show();
      for (int unsigned slice = 0; slice < slices; slice++) begin
        for (int unsigned id = 0; id < MissIds; id++) begin
          if (busy[slice][id]) begin
            string line = "";
            foreach (items[slice][id].expected.reads[i])
            line = {line, $sformatf(" %h", items[slice][id].expected.reads[i])};
            $display("  in flight: %s va %h reads%s", items[slice][id].name, {
                     items[slice][id].req.vpn, 12'h000}, line);
          end
        end
      end
    endfunction

    // Forget every walk, return how many were open
    function int unsigned drop_all();
      int unsigned dropped = open_count();
      for (int unsigned slice = 0; slice < slices; slice++) begin
        send_q[slice].delete();
        presented[slice] = null;
        for (int unsigned id = 0; id < MissIds; id++) busy[slice][id] = 1'b0;
      end
      return dropped;
    endfunction

    // Require a restart of every held walk of an address space
    function void mark_restart(asid_t asid);
      for (int unsigned slice = 0; slice < slices; slice++) begin
        for (int unsigned id = 0; id < MissIds; id++) begin
          if (busy[slice][id] && items[slice][id].req.ctx.satp_asid == asid)
            items[slice][id].must_restart = 1'b1;
        end
      end
    endfunction

    // Recompute the prediction of every held walk after a memory change
    function void predict_changed(epoch_t settle);
      for (int unsigned slice = 0; slice < slices; slice++) begin
        for (int unsigned id = 0; id < MissIds; id++) begin
          if (!busy[slice][id]) continue;
          items[slice][id].changed = model.walk(items[slice][id].req);
          items[slice][id].has_changed = 1'b1;
          items[slice][id].settle_epoch = settle;
        end
      end
    endfunction

    // Require the operation's epoch of walks held across its acknowledgment
    function void acked(epoch_t op_epoch, longint unsigned cycle);
      for (int unsigned slice = 0; slice < slices; slice++) begin
        for (int unsigned id = 0; id < MissIds; id++) begin
          if (busy[slice][id] && items[slice][id].must_restart &&
              items[slice][id].accept_cycle < cycle)
            items[slice][id].min_epoch = op_epoch;
        end
      end
    endfunction

    // Flag walks held longer than the bound, return how many
    function int unsigned overdue(longint unsigned cycle, int unsigned bound);
      int unsigned count = 0;
      for (int unsigned slice = 0; slice < slices; slice++) begin
        for (int unsigned id = 0; id < MissIds; id++) begin
          if (busy[slice][id] && cycle - items[slice][id].accept_cycle > bound) begin
            $error("%0t: %s: no result after %0d cycles", $time, items[slice][id].name, bound);
            items[slice][id].accept_cycle = cycle;
            count++;
          end
        end
      end
      return count;
    endfunction
  endclass

endpackage
