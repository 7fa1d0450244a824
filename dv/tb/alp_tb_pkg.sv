// Testbench shared classes
package alp_tb_pkg;
  import alp_pkg::*;

  typedef logic [XlenWidth-1:0] word_t;

  // Backing store of the memory models. The testbench hands the models an
  // adapter over the reference model's memory image.
  virtual class alp_mem_store;
    pure virtual function word_t load(paddr_t addr);
    pure virtual function void store(paddr_t addr, word_t data);

    // Compare and swap one word, return its old value
    virtual function word_t compare_swap(paddr_t addr, word_t compare, word_t swap);
      word_t old_data = load(addr);
      if (old_data == compare) store(addr, swap);
      return old_data;
    endfunction
  endclass

  // Stand-alone sparse store, for tests that run without the reference model
  class alp_sparse_store extends alp_mem_store;
    word_t words[paddr_t];

    virtual function word_t load(paddr_t addr);
      paddr_t key = {addr[PaWidth-1:3], 3'b000};
      if (words.exists(key)) return words[key];
      return '0;
    endfunction

    virtual function void store(paddr_t addr, word_t data);
      words[{addr[PaWidth-1:3], 3'b000}] = data;
    endfunction
  endclass

  // Observer of memory changes made by the models
  class alp_mem_observer;
    virtual function void sw_write(longint cycle, paddr_t addr, word_t old_data, word_t new_data);
    endfunction
    virtual function void atomic_done(longint cycle, paddr_t addr, word_t compare, word_t swap,
                                      word_t old_data, bit swapped, bit error);
    endfunction
  endclass

  // Address range with a response code and a use count (negative: unlimited)
  // kind_mask selects check kinds at the check port, and at the subordinate bit 0 reads and
  // bit 1 writes and AtomicCompares. channel_mask selects which responses of an AtomicCompare
  // carry the error, bit 0 R and bit 1 B. used counts the accesses that the rule answered.
  class alp_addr_rule;
    paddr_t first;
    paddr_t last;
    logic [1:0] resp;
    int count;
    int core_mask;
    int kind_mask;
    int channel_mask;
    int used;

    function new(paddr_t first, paddr_t last, logic [1:0] resp = AxiRespSlverr, int count = -1,
                 int core_mask = -1, int kind_mask = -1, int channel_mask = -1);
      this.first = first;
      this.last = last;
      this.resp = resp;
      this.count = count;
      this.core_mask = core_mask;
      this.kind_mask = kind_mask;
      this.channel_mask = channel_mask;
      this.used = 0;
    endfunction

    function bit covers(paddr_t addr, int core = 0, int kind = 0);
      return count != 0 && addr >= first && addr <= last && core_mask[core] && kind_mask[kind];
    endfunction
  endclass

  // Error response on the R, the B or both of the AtomicCompares in a range
  // Reads of the range are answered as usual. Plain writes would take the error
  // on B, but the block issues none. A rule on neither response would leave
  // memory unchanged behind two OKAY responses, so it is refused.
  class alp_atomic_rule extends alp_addr_rule;
    function new(paddr_t first, paddr_t last, logic [1:0] resp, bit on_r, bit on_b,
                 int count = -1);
      super.new(first, last, resp, count, -1, 2, {on_b, on_r});
      if (!on_r && !on_b) $fatal(1, "an AtomicCompare error rule names neither R nor B");
    endfunction
  endclass

  // Build an address rule
  function automatic alp_addr_rule alp_rule(paddr_t first, paddr_t last,
                                            logic [1:0] resp = AxiRespSlverr, int count = -1,
                                            int core_mask = -1, int kind_mask = -1,
                                            int channel_mask = -1);
    alp_addr_rule rule = new(first, last, resp, count, core_mask, kind_mask, channel_mask);
    return rule;
  endfunction

  // Software write racing the walker
  typedef enum int {
    RACE_AT_CYCLE,
    RACE_AFTER_READ,
    RACE_BEFORE_ATOMIC
  } race_trigger_e;

  class alp_race_write;
    race_trigger_e trigger;
    longint cycle;
    paddr_t watch;
    paddr_t addr;
    word_t data;
    bit done;

    function new(race_trigger_e trigger, longint cycle, paddr_t watch, paddr_t addr, word_t data);
      this.trigger = trigger;
      this.cycle = cycle;
      this.watch = {watch[PaWidth-1:3], 3'b000};
      this.addr = {addr[PaWidth-1:3], 3'b000};
      this.data = data;
      this.done = 0;
    endfunction
  endclass

  // Knobs of the AXI subordinate model
  // Usage: give the model its store (u_axi.store = ...) and, before reset
  // ends, a knobs object of your own (u_axi.knobs = ...). u_axi.arm_race()
  // schedules a software write against the walker, u_axi.sw_write() writes at
  // once, and u_axi.observer sees every change the model makes.
  class alp_axi_knobs;
    int read_latency_min = 1;
    int read_latency_max = 12;
    int write_latency_min = 1;
    int write_latency_max = 12;
    int response_gap_max = 3;
    int ar_ready_percent = 80;
    int aw_ready_percent = 80;
    int w_ready_percent = 80;
    int reorder = 1;
    int error_permille = 0;
    int decerr_percent = 50;
    int garbage_lanes = 1;
    int check_unique_ids = 1;
    int hold_error_reads = 0;
    alp_addr_rule error_rules[$];

    function void set_fixed_latency(int cycles);
      read_latency_min = cycles;
      read_latency_max = cycles;
      write_latency_min = cycles;
      write_latency_max = cycles;
      response_gap_max = 0;
      ar_ready_percent = 100;
      aw_ready_percent = 100;
      w_ready_percent = 100;
      reorder = 1;
    endfunction
  endclass

  // Knobs of the check-port model
  // Usage: u_chk.knobs = ...; deny_rules deny any access in their range and
  // atomic_rules answer atomic_ok = 0. decide() gives the answer a rule set
  // makes, for the reference model; random denials are not predictable.
  class alp_chk_knobs;
    int latency_min = 1;
    int latency_max = 4;
    int ready_percent = 80;
    int deny_permille = 0;
    alp_addr_rule deny_rules[$];
    alp_addr_rule atomic_rules[$];

    // Decide a check from the address rules alone
    function chk_rsp_t decide(paddr_t addr, int core, int kind);
      chk_rsp_t rsp;
      rsp.allow = 1'b1;
      rsp.atomic_ok = 1'b1;
      foreach (deny_rules[i]) if (deny_rules[i].covers(addr, core, kind)) rsp.allow = 1'b0;
      foreach (atomic_rules[i]) if (atomic_rules[i].covers(addr, core, kind)) rsp.atomic_ok = 1'b0;
      return rsp;
    endfunction
  endclass

  // One AXI transaction held by the subordinate model
  class alp_axi_txn;
    int id;
    bit is_write;
    bit is_atomic;
    paddr_t addr;
    int len;
    int size;
    logic [1:0] burst;
    longint due;
    int beat;
    logic [1:0] resp;
    int error_channels = -1;
    bit error_decided;
    bit held;
    bit executed;
    bit r_needed;
    bit b_needed;
    longint r_due;
    longint b_due;
    word_t compare;
    word_t swap;
    word_t old_data;
    logic [AxiDataWidth-1:0] wdata[$];
    logic [AxiStrbWidth-1:0] wstrb[$];
  endclass

  // Record of one check answered by the check-port model
  typedef struct packed {
    longint cycle;
    paddr_t paddr;
    core_id_t core;
    chk_kind_e kind;
    logic allow;
    logic atomic_ok;
  } chk_record_t;

  // Performance targets of the requirements, all with 80-cycle memory
  localparam real L2HitRateTarget = 3.5;
  localparam int L2HitLatencyTarget = 8;
  localparam int ShootdownTarget = 48;
  localparam int TagSweepTarget = 400;
  localparam real TagLookupShareTarget = 0.5;
  localparam real WalkFillTarget = 20.0;

  typedef enum bit {
    AT_LEAST,
    AT_MOST
  } target_bound_e;

  // Print a measured figure against its target, return the miss message or ""
  // A plusarg +target_NAME=VALUE replaces the target for one run, so that a list
  // line can show that a missed target fails its benchmark. A reading whose miss
  // stands in the known-issues list is printed with its verdict and never fails.
  function automatic string target_miss(string test, string name, string figure, real seen,
                                        real target, target_bound_e bound,
                                        bit known_miss = 1'b0);
    real limit = target;
    string source = "";
    bit met;
    if ($value$plusargs({"target_", name, "=%f"}, limit)) source = $sformatf(" (+target_%s)", name);
    met = (bound == AT_MOST) ? (seen <= limit) : (seen >= limit);
    $display("%s: %s, target %0g%s: %s%s", test, figure, limit, source, met ? "MET" : "MISSED",
             known_miss ? " (reported, not asserted)" : "");
    if (met || known_miss) return "";
    return $sformatf("target %s missed: %s, target %0g%s", name, figure, limit, source);
  endfunction

endpackage
