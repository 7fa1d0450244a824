// Memory-side testbench classes
package alp_mem_tb_pkg;
  import alp_pkg::*;

  typedef logic [XlenWidth-1:0] word_t;
  typedef logic [AxiDataWidth-1:0] beat_t;

  localparam logic [1:0] AxiBurstWrap = 2'b10;
  localparam logic [2:0] AxiSizeWord = 3'd3;
  localparam logic [2:0] AxiSizeCompare = 3'd4;

  // Draw a number in [low, high]
  function automatic int unsigned urange(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  // True with the given percentage
  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // Scramble a 64-bit key
  function automatic longint unsigned mix(longint unsigned value);
    value ^= value >> 33;
    value *= 64'hff51afd7ed558ccd;
    value ^= value >> 33;
    value *= 64'hc4ceb9fe1a85ec53;
    value ^= value >> 33;
    return value;
  endfunction

  // Sparse memory behind the subordinate
  // Usage: store = new(); store.write64(addr, value); the subordinate reads
  // and swaps through read64 and write64. Extend before_atomic to change a
  // word in the window between a walker's read and its AtomicCompare.
  class alp_word_store;
    word_t words[paddr_t];

    virtual function word_t read64(paddr_t addr);
      paddr_t key = {addr[PaWidth-1:3], 3'b000};
      if (words.exists(key)) return words[key];
      return '0;
    endfunction

    virtual function void write64(paddr_t addr, word_t value);
      words[{addr[PaWidth-1:3], 3'b000}] = value;
    endfunction

    virtual function void before_atomic(paddr_t addr);
    endfunction
  endclass

  // Decisions of the check port and of the subordinate
  // Every decision is a function of the address, so a scoreboard predicts
  // each outcome from the same object. Percentages select words by hash, and
  // the forced_* maps (keyed by the 8-byte aligned address) override them.
  class alp_mem_rules;
    int unsigned deny_percent = 0;
    int unsigned no_atomic_percent = 0;
    int unsigned error_percent = 0;
    longint unsigned salt = 0;
    bit forced_deny[paddr_t];
    bit forced_no_atomic[paddr_t];
    logic [1:0] forced_read_resp[paddr_t];
    logic [3:0] forced_atomic_resp[paddr_t];

    protected function int unsigned pick(paddr_t addr, longint unsigned purpose);
      return int'(mix({8'h0, addr[PaWidth-1:3], 3'b000} ^ salt ^ (purpose << 48)) % 100);
    endfunction

    static function paddr_t word_of(paddr_t addr);
      return {addr[PaWidth-1:3], 3'b000};
    endfunction

    virtual function bit allow(paddr_t addr, core_id_t core, chk_kind_e kind);
      if (forced_deny.exists(word_of(addr))) return !forced_deny[word_of(addr)];
      return pick(addr, 64'h100 | (longint'(core) << 4) | longint'(kind)) >= deny_percent;
    endfunction

    virtual function bit atomic_ok(paddr_t addr);
      if (forced_no_atomic.exists(word_of(addr))) return !forced_no_atomic[word_of(addr)];
      return pick(addr, 2) >= no_atomic_percent;
    endfunction

    // Response of a read of the word at addr
    virtual function logic [1:0] read_resp(paddr_t addr);
      if (forced_read_resp.exists(word_of(addr))) return forced_read_resp[word_of(addr)];
      if (pick(addr, 3) >= error_percent) return AxiRespOkay;
      return pick(addr, 4) < 50 ? AxiRespSlverr : AxiRespDecerr;
    endfunction

    // Responses of an AtomicCompare on R and on B
    virtual function void atomic_resp(paddr_t addr, output logic [1:0] r_resp,
                                      output logic [1:0] b_resp);
      int unsigned where;
      logic [1:0] error;
      if (forced_atomic_resp.exists(word_of(addr))) begin
        {r_resp, b_resp} = forced_atomic_resp[word_of(addr)];
        return;
      end
      r_resp = AxiRespOkay;
      b_resp = AxiRespOkay;
      if (pick(addr, 5) >= error_percent) return;
      error = pick(addr, 6) < 50 ? AxiRespSlverr : AxiRespDecerr;
      where = pick(addr, 7);
      if (where < 40) r_resp = error;
      else if (where < 80) b_resp = error;
      else begin
        r_resp = error;
        b_resp = error;
      end
    endfunction

    // Forget every forced decision
    function void clear_forced();
      forced_deny.delete();
      forced_no_atomic.delete();
      forced_read_resp.delete();
      forced_atomic_resp.delete();
    endfunction

    // Tell whether an access ends without AXI traffic
    function bit refused(paddr_t addr, core_id_t core, mem_kind_e kind);
      chk_kind_e chk_kind;
      case (kind)
        MEM_PTE_AMO: chk_kind = CHK_PTE_UPDATE;
        MEM_TAG_READ: chk_kind = CHK_TAG_READ;
        default: chk_kind = CHK_PTE_READ;
      endcase
      if (!allow(addr, core, chk_kind)) return 1'b1;
      return kind == MEM_PTE_AMO && !atomic_ok(addr);
    endfunction

    // Tell whether an allowed access ends with an AXI error
    function bit axi_fault(paddr_t addr, mem_kind_e kind);
      logic [1:0] r_resp;
      logic [1:0] b_resp;
      if (kind != MEM_PTE_AMO) return read_resp(addr) != AxiRespOkay;
      atomic_resp(addr, r_resp, b_resp);
      return r_resp != AxiRespOkay || b_resp != AxiRespOkay;
    endfunction
  endclass

  // Subordinate timing knobs
  class alp_axi_knobs;
    int unsigned latency_min = 2;
    int unsigned latency_max = 30;
    int unsigned ar_ready_percent = 80;
    int unsigned aw_ready_percent = 80;
    int unsigned w_ready_percent = 80;
    int unsigned rsp_percent = 80;
    int unsigned b_delay_min = 0;
    int unsigned b_delay_max = 0;
    bit hold_responses = 1'b0;
  endclass

  // Check-port timing knobs
  class alp_chk_knobs;
    int unsigned latency_min   = 1;
    int unsigned latency_max   = 6;
    int unsigned ready_percent = 80;
    int unsigned max_pending   = 16;
  endclass

  // One transaction inside the subordinate
  class alp_axi_txn;
    axi_id_t id;
    paddr_t addr;
    bit atomic;
    word_t compare;
    word_t swap;
    longint unsigned due;
    longint unsigned b_due;
    bit executed;
    beat_t r_data;
    logic [1:0] r_resp;
    logic [1:0] b_resp;
    bit r_busy;
    bit r_done;
    bit b_busy;
    bit b_done;
  endclass

endpackage
