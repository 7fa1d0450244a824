// AXI5 subordinate memory model
module alp_axi_mem_model
  import alp_pkg::*;
  import alp_tb_pkg::*;
#(
    parameter type axi_aw_t = alp_pkg::axi_aw_t,
    parameter type axi_w_t  = alp_pkg::axi_w_t,
    parameter type axi_b_t  = alp_pkg::axi_b_t,
    parameter type axi_ar_t = alp_pkg::axi_ar_t,
    parameter type axi_r_t  = alp_pkg::axi_r_t
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    aw_valid_i,
    input  axi_aw_t aw_i,
    output logic    aw_ready_o,
    input  logic    w_valid_i,
    input  axi_w_t  w_i,
    output logic    w_ready_o,
    output logic    b_valid_o,
    output axi_b_t  b_o,
    input  logic    b_ready_i,
    input  logic    ar_valid_i,
    input  axi_ar_t ar_i,
    output logic    ar_ready_o,
    output logic    r_valid_o,
    output axi_r_t  r_o,
    input  logic    r_ready_i
);

  localparam int unsigned LaneBytes = AxiStrbWidth;
  localparam logic [2:0] WordSize = 3'd3;
  localparam logic [2:0] AtomicSize = 3'd4;
  localparam logic [1:0] BurstWrap = 2'b10;
  localparam int KindRead = 0;
  localparam int KindWrite = 1;

  // Handles set by the testbench
  alp_mem_store store;
  alp_axi_knobs knobs;
  alp_mem_observer observer;
  alp_race_write races[$];

  // Transaction state
  alp_axi_txn read_list[$];
  alp_axi_txn write_list[$];
  alp_axi_txn aw_queue[$];
  logic [AxiDataWidth-1:0] w_data_queue[$];
  logic [AxiStrbWidth-1:0] w_strb_queue[$];
  logic w_last_queue[$];
  alp_axi_txn r_current;
  alp_axi_txn b_current;
  int reads_out[int];
  int writes_out[int];
  longint cycle;

  // Statistics
  int read_count;
  int atomic_count;
  int atomic_swaps;
  int error_count;
  int write_count;

  initial begin
    if (knobs == null) knobs = new();
    read_count = 0;
    atomic_count = 0;
    atomic_swaps = 0;
    error_count = 0;
    write_count = 0;
  end

  // Pick a latency from a range
  function automatic int pick(int low, int high);
    if (high <= low) return low;
    return int'($urandom_range(high, low));
  endfunction

  // Read and write the backing store
  function automatic word_t load_word(paddr_t addr);
    if (store == null) return '0;
    return store.load({addr[PaWidth-1:3], 3'b000});
  endfunction

  // Apply a software write and tell the observer
  function automatic void sw_write(paddr_t addr, word_t data);
    word_t old_data;
    paddr_t word_addr = {addr[PaWidth-1:3], 3'b000};
    old_data = load_word(word_addr);
    if (store != null) store.store(word_addr, data);
    $display("[%0t] axi model: software write %h: %h -> %h", $time, word_addr, old_data, data);
    if (observer != null) observer.sw_write(cycle, word_addr, old_data, data);
  endfunction

  // Arm a software write racing the walker
  function automatic void arm_race(race_trigger_e trigger, longint at_cycle, paddr_t watch,
                                   paddr_t addr, word_t data);
    alp_race_write race = new(trigger, at_cycle, watch, addr, data);
    races.push_back(race);
  endfunction

  // Fire armed races of one trigger
  function automatic void fire_races(race_trigger_e trigger, paddr_t watch);
    paddr_t word_addr = {watch[PaWidth-1:3], 3'b000};
    foreach (races[i]) begin
      if (races[i].done || races[i].trigger != trigger) continue;
      if (trigger == RACE_AT_CYCLE && races[i].cycle > cycle) continue;
      if (trigger != RACE_AT_CYCLE && races[i].watch != word_addr) continue;
      races[i].done = 1;
      sw_write(races[i].addr, races[i].data);
    end
  endfunction

  // Error response by rule or at random, with the AtomicCompare responses that carry it
  function automatic logic [1:0] decide_error(paddr_t addr, int kind, output int channels);
    channels = -1;
    foreach (knobs.error_rules[i]) begin
      if (knobs.error_rules[i].covers(addr, 0, kind)) begin
        if (knobs.error_rules[i].count > 0) knobs.error_rules[i].count--;
        knobs.error_rules[i].used++;
        channels = knobs.error_rules[i].channel_mask;
        return knobs.error_rules[i].resp;
      end
    end
    if (knobs.error_permille > 0 && $urandom_range(999, 0) < knobs.error_permille) begin
      return ($urandom_range(99, 0) < knobs.decerr_percent) ? AxiRespDecerr : AxiRespSlverr;
    end
    return AxiRespOkay;
  endfunction

  // Address of one beat of an incrementing burst
  function automatic paddr_t beat_addr(alp_axi_txn txn, int beat);
    paddr_t aligned;
    aligned = txn.addr & ~((paddr_t'(1) << txn.size) - 1);
    if (beat == 0) return txn.addr;
    return aligned + (paddr_t'(beat) << txn.size);
  endfunction

  // Read data of one beat, with garbage outside the active lanes
  function automatic logic [AxiDataWidth-1:0] read_lanes(paddr_t addr, int size);
    logic [AxiDataWidth-1:0] data;
    paddr_t line = {addr[PaWidth-1:4], 4'b0000};
    int first = int'(addr[3:0]) & ~((1 << size) - 1);
    data = {load_word(line + 8), load_word(line)};
    if (knobs.garbage_lanes != 0) begin
      for (int lane = 0; lane < LaneBytes; lane++) begin
        if (lane < first || lane >= first + (1 << size)) data[lane*8+:8] = 8'($urandom);
      end
    end
    return data;
  endfunction

  // Apply a plain write with byte strobes
  function automatic void write_lanes(paddr_t addr, logic [AxiDataWidth-1:0] data,
                                      logic [AxiStrbWidth-1:0] strb);
    paddr_t line = {addr[PaWidth-1:4], 4'b0000};
    for (int half = 0; half < 2; half++) begin
      word_t word = load_word(line + 8 * half);
      for (int lane = 0; lane < 8; lane++) begin
        if (strb[half*8+lane]) word[lane*8+:8] = data[(half*8+lane)*8+:8];
      end
      if (strb[half*8+:8] != '0 && store != null) store.store(line + 8 * half, word);
    end
  endfunction

  // Check the fixed form of an AtomicCompare
  function automatic void check_atomic_form(alp_axi_txn txn);
    if (txn.len != 0 || txn.size != AtomicSize) begin
      $error("axi model: AtomicCompare id %0d with len %0d size %0d, expected one 16-byte beat",
             txn.id, txn.len, txn.size);
    end
    if (txn.addr[2:0] != 3'b000) begin
      $error("axi model: AtomicCompare address %h not aligned to 8 bytes", txn.addr);
    end
    if (txn.burst != (txn.addr[3] ? BurstWrap : AxiBurstIncr)) begin
      $error("axi model: AtomicCompare address %h with burst %b", txn.addr, txn.burst);
    end
    if (txn.wstrb[0] != '1) begin
      $error("axi model: AtomicCompare id %0d with strobes %h", txn.id, txn.wstrb[0]);
    end
  endfunction

  // Execute a write or an AtomicCompare
  function automatic void execute_write(alp_axi_txn txn);
    txn.executed = 1;
    if (!txn.is_atomic) begin
      txn.resp = decide_error(txn.addr, KindWrite, txn.error_channels);
      if (txn.resp == AxiRespOkay) begin
        foreach (txn.wdata[beat]) write_lanes(beat_addr(txn, beat), txn.wdata[beat], txn.wstrb[beat]);
      end
      write_count++;
      return;
    end
    check_atomic_form(txn);
    fire_races(RACE_BEFORE_ATOMIC, txn.addr);
    txn.compare = txn.addr[3] ? txn.wdata[0][127:64] : txn.wdata[0][63:0];
    txn.swap = txn.addr[3] ? txn.wdata[0][63:0] : txn.wdata[0][127:64];
    txn.resp = decide_error(txn.addr, KindWrite, txn.error_channels);
    if (txn.resp == AxiRespOkay && store != null) begin
      txn.old_data = store.compare_swap({txn.addr[PaWidth-1:3], 3'b000}, txn.compare, txn.swap);
    end else begin
      txn.old_data = load_word(txn.addr);
    end
    atomic_count++;
    if (txn.resp == AxiRespOkay && txn.old_data == txn.compare) atomic_swaps++;
    if (txn.resp != AxiRespOkay) error_count++;
    if (observer != null) begin
      observer.atomic_done(cycle, txn.addr, txn.compare, txn.swap, txn.old_data,
                           txn.resp == AxiRespOkay && txn.old_data == txn.compare,
                           txn.resp != AxiRespOkay);
    end
  endfunction

  // Oldest pending transaction of an ID on one list
  function automatic bit first_of_id(alp_axi_txn list[$], int index);
    for (int i = 0; i < index; i++) if (list[i].id == list[index].id) return 0;
    return 1;
  endfunction

  // Tell whether an error rule covers a read
  function automatic bit error_read(alp_axi_txn txn);
    if (txn.is_atomic) return 0;
    foreach (knobs.error_rules[i]) if (knobs.error_rules[i].covers(txn.addr, 0, KindRead)) return 1;
    return 0;
  endfunction

  // Choose the next R transaction among those due
  // While hold_error_reads is set, reads that a rule fails wait, and once it
  // clears they answer at once, ahead of every other read and whatever their
  // latency, so a test can place an error response in a chosen window.
  function automatic alp_axi_txn choose_read();
    int candidates[$];
    alp_axi_txn txn;
    foreach (read_list[i]) begin
      if (!read_list[i].error_decided && error_read(read_list[i]) && first_of_id(read_list, i)) begin
        if (knobs.hold_error_reads != 0) begin
          read_list[i].held = 1;
          continue;
        end
        if (read_list[i].held) return read_list[i];
      end
      if (read_list[i].r_due > cycle + 1) continue;
      if (read_list[i].is_atomic && !read_list[i].executed) continue;
      if (!first_of_id(read_list, i)) continue;
      candidates.push_back(i);
      if (knobs.reorder == 0) break;
    end
    if (candidates.size() == 0) return null;
    txn = read_list[candidates[pick(0, candidates.size() - 1)]];
    return txn;
  endfunction

  // Choose the next B transaction among those executed
  function automatic alp_axi_txn choose_write();
    int candidates[$];
    foreach (write_list[i]) begin
      if (!write_list[i].executed || write_list[i].b_due > cycle + 1) continue;
      if (!first_of_id(write_list, i)) continue;
      candidates.push_back(i);
      if (knobs.reorder == 0) break;
    end
    if (candidates.size() == 0) return null;
    return write_list[candidates[pick(0, candidates.size() - 1)]];
  endfunction

  // Drive one R beat
  function automatic axi_r_t make_beat(alp_axi_txn txn);
    axi_r_t beat;
    paddr_t addr = beat_addr(txn, txn.beat);
    beat = '0;
    beat.id = axi_id_t'(txn.id);
    beat.last = (txn.beat == txn.len);
    if (txn.is_atomic) begin
      beat.resp = txn.error_channels[0] ? txn.resp : AxiRespOkay;
      beat.data = read_lanes(txn.addr, WordSize);
      beat.data[txn.addr[3]*64+:64] = (beat.resp == AxiRespOkay) ? txn.old_data : word_t'({
        $urandom, $urandom
      });
      return beat;
    end
    if (!txn.error_decided) begin
      txn.resp = decide_error(txn.addr, KindRead, txn.error_channels);
      txn.error_decided = 1;
      read_count++;
      if (txn.resp != AxiRespOkay) error_count++;
    end
    beat.resp = txn.resp;
    beat.data = read_lanes(addr, txn.size);
    if (txn.resp != AxiRespOkay) beat.data = {4{$urandom}};
    fire_races(RACE_AFTER_READ, addr);
    return beat;
  endfunction

  // Drive one B response
  function automatic axi_b_t make_b(alp_axi_txn txn);
    axi_b_t rsp;
    rsp = '0;
    rsp.id = axi_id_t'(txn.id);
    rsp.resp = (!txn.is_atomic || txn.error_channels[1]) ? txn.resp : AxiRespOkay;
    return rsp;
  endfunction

  // Remove a transaction from a list
  function automatic void drop(ref alp_axi_txn list[$], alp_axi_txn txn);
    foreach (list[i]) begin
      if (list[i] == txn) begin
        list.delete(i);
        return;
      end
    end
  endfunction

  // Outstanding transactions, for end-of-test checks
  function automatic int outstanding();
    return read_list.size() + write_list.size() + aw_queue.size();
  endfunction

  // Clear every transaction
  function automatic void clear_state();
    read_list.delete();
    write_list.delete();
    aw_queue.delete();
    w_data_queue.delete();
    w_strb_queue.delete();
    w_last_queue.delete();
    reads_out.delete();
    writes_out.delete();
    r_current = null;
    b_current = null;
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_state();
      cycle <= 0;
      aw_ready_o <= 1'b0;
      w_ready_o <= 1'b0;
      ar_ready_o <= 1'b0;
      r_valid_o <= 1'b0;
      r_o <= '0;
      b_valid_o <= 1'b0;
      b_o <= '0;
    end else begin
      alp_axi_txn txn;
      cycle <= cycle + 1;
      fire_races(RACE_AT_CYCLE, '0);

      // Take read addresses
      if (ar_valid_i && ar_ready_o) begin
        txn = new();
        txn.id = int'(ar_i.id);
        txn.addr = paddr_t'(ar_i.addr);
        txn.len = int'(ar_i.len);
        txn.size = int'(ar_i.size);
        txn.burst = ar_i.burst;
        txn.r_needed = 1;
        txn.r_due = cycle + pick(knobs.read_latency_min, knobs.read_latency_max);
        if (knobs.check_unique_ids != 0 && (reads_out.exists(txn.id) || writes_out.exists(txn.id))) begin
          $error("axi model: AR id %0d reused while outstanding", txn.id);
        end
        if (ar_i.burst != AxiBurstIncr || ar_i.size > AtomicSize) begin
          $error("axi model: AR id %0d with burst %b size %0d", txn.id, ar_i.burst, ar_i.size);
        end
        reads_out[txn.id] = reads_out.exists(txn.id) ? reads_out[txn.id] + 1 : 1;
        read_list.push_back(txn);
      end

      // Take write addresses and data
      if (aw_valid_i && aw_ready_o) begin
        txn = new();
        txn.id = int'(aw_i.id);
        txn.is_write = 1;
        txn.is_atomic = (aw_i.atop == AxiAtopCompare);
        txn.addr = paddr_t'(aw_i.addr);
        txn.len = int'(aw_i.len);
        txn.size = int'(aw_i.size);
        txn.burst = aw_i.burst;
        txn.b_needed = 1;
        txn.r_needed = txn.is_atomic;
        if (aw_i.atop != '0 && !txn.is_atomic) begin
          $error("axi model: AW id %0d with unsupported atop %b", txn.id, aw_i.atop);
        end
        if ((txn.is_atomic || knobs.check_unique_ids != 0) &&
            (reads_out.exists(txn.id) || writes_out.exists(txn.id))) begin
          $error("axi model: AW id %0d reused while outstanding", txn.id);
        end
        writes_out[txn.id] = writes_out.exists(txn.id) ? writes_out[txn.id] + 1 : 1;
        aw_queue.push_back(txn);
      end
      if (w_valid_i && w_ready_o) begin
        w_data_queue.push_back(w_i.data);
        w_strb_queue.push_back(w_i.strb);
        w_last_queue.push_back(w_i.last);
      end

      // Join write addresses with their data
      while (aw_queue.size() > 0 && w_data_queue.size() > aw_queue[0].len) begin
        txn = aw_queue.pop_front();
        for (int beat = 0; beat <= txn.len; beat++) begin
          if (w_last_queue[0] != (beat == txn.len)) begin
            $error("axi model: W last %0b on beat %0d of %0d for id %0d", w_last_queue[0], beat,
                   txn.len, txn.id);
          end
          txn.wdata.push_back(w_data_queue.pop_front());
          txn.wstrb.push_back(w_strb_queue.pop_front());
          void'(w_last_queue.pop_front());
        end
        txn.due = cycle + pick(knobs.write_latency_min, knobs.write_latency_max);
        write_list.push_back(txn);
        if (txn.is_atomic) read_list.push_back(txn);
      end

      // Retire R beats and B responses
      if (r_valid_o && r_ready_i) begin
        if (r_current.beat == r_current.len) begin
          r_current.r_needed = 0;
          drop(read_list, r_current);
          if (r_current.is_atomic) begin
            if (!r_current.b_needed) writes_out.delete(r_current.id);
          end else begin
            reads_out[r_current.id] = reads_out[r_current.id] - 1;
            if (reads_out[r_current.id] == 0) reads_out.delete(r_current.id);
          end
          r_current = null;
        end else begin
          r_current.beat++;
        end
      end
      if (b_valid_o && b_ready_i) begin
        b_current.b_needed = 0;
        drop(write_list, b_current);
        if (!b_current.r_needed) begin
          writes_out[b_current.id] = writes_out[b_current.id] - 1;
          if (writes_out[b_current.id] == 0) writes_out.delete(b_current.id);
        end
        b_current = null;
      end

      // Execute writes and atomics in arrival order
      foreach (write_list[i]) begin
        if (!write_list[i].executed && write_list[i].due <= cycle + 1) begin
          execute_write(write_list[i]);
          write_list[i].b_due = cycle + 1 + pick(0, knobs.response_gap_max);
          write_list[i].r_due = cycle + 1 + pick(0, knobs.response_gap_max);
        end
      end

      // Present the next R beat
      if (r_current == null) r_current = choose_read();
      if (r_current != null) begin
        r_valid_o <= 1'b1;
        if (!(r_valid_o && !r_ready_i)) r_o <= make_beat(r_current);
      end else begin
        r_valid_o <= 1'b0;
      end

      // Present the next B response
      if (b_current == null) b_current = choose_write();
      if (b_current != null) begin
        b_valid_o <= 1'b1;
        b_o <= make_b(b_current);
      end else begin
        b_valid_o <= 1'b0;
      end

      // Draw the ready signals
      ar_ready_o <= ($urandom_range(99, 0) < knobs.ar_ready_percent);
      aw_ready_o <= ($urandom_range(99, 0) < knobs.aw_ready_percent);
      w_ready_o <= ($urandom_range(99, 0) < knobs.w_ready_percent);
    end
  end

`ifndef SYNTHESIS
  // Track responses independently of the model state
  int ar_pending[int];
  int aw_pending[int];
  int atomic_r_seen[int];
  int atomic_b_seen[int];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_pending.delete();
      aw_pending.delete();
      atomic_r_seen.delete();
      atomic_b_seen.delete();
    end else begin
      if (ar_valid_i && ar_ready_o) begin
        ar_pending[int'(ar_i.id)] = ar_pending.exists(int'(ar_i.id)) ? ar_pending[int'(ar_i.id)] + 1 : 1;
      end
      if (aw_valid_i && aw_ready_o) begin
        aw_pending[int'(aw_i.id)] = aw_pending.exists(int'(aw_i.id)) ? aw_pending[int'(aw_i.id)] + 1 : 1;
        if (aw_i.atop == AxiAtopCompare) begin
          atomic_r_seen[int'(aw_i.id)] = 0;
          atomic_b_seen[int'(aw_i.id)] = 0;
        end
      end
      if (r_valid_o && r_ready_i && r_o.last) begin
        if (atomic_r_seen.exists(int'(r_o.id))) begin
          assert (atomic_r_seen[int'(r_o.id)] == 0)
          else $error("axi model: second R for atomic id %0d", r_o.id);
          atomic_r_seen[int'(r_o.id)]++;
          if (atomic_b_seen[int'(r_o.id)] != 0) begin
            atomic_r_seen.delete(int'(r_o.id));
            atomic_b_seen.delete(int'(r_o.id));
            aw_pending.delete(int'(r_o.id));
          end
        end else begin
          assert (ar_pending.exists(int'(r_o.id)))
          else $error("axi model: R for unknown id %0d", r_o.id);
          if (ar_pending.exists(int'(r_o.id))) begin
            ar_pending[int'(r_o.id)] = ar_pending[int'(r_o.id)] - 1;
            if (ar_pending[int'(r_o.id)] == 0) ar_pending.delete(int'(r_o.id));
          end
        end
      end
      if (b_valid_o && b_ready_i) begin
        if (atomic_b_seen.exists(int'(b_o.id))) begin
          assert (atomic_b_seen[int'(b_o.id)] == 0)
          else $error("axi model: second B for atomic id %0d", b_o.id);
          atomic_b_seen[int'(b_o.id)]++;
          if (atomic_r_seen[int'(b_o.id)] != 0) begin
            atomic_r_seen.delete(int'(b_o.id));
            atomic_b_seen.delete(int'(b_o.id));
            aw_pending.delete(int'(b_o.id));
          end
        end else begin
          assert (aw_pending.exists(int'(b_o.id)))
          else $error("axi model: B for unknown id %0d", b_o.id);
          if (aw_pending.exists(int'(b_o.id))) begin
            aw_pending[int'(b_o.id)] = aw_pending[int'(b_o.id)] - 1;
            if (aw_pending[int'(b_o.id)] == 0) aw_pending.delete(int'(b_o.id));
          end
        end
      end
    end
  end

  // Manager side holds its requests
  ar_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ar_valid_i && !ar_ready_o |=> ar_valid_i && $stable(ar_i))
  else $error("axi model: AR dropped or changed before ready");
  aw_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_i && !aw_ready_o |=> aw_valid_i && $stable(aw_i))
  else $error("axi model: AW dropped or changed before ready");
  w_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_i && !w_ready_o |=> w_valid_i && $stable(w_i))
  else $error("axi model: W dropped or changed before ready");

  // Subordinate side holds its responses
  r_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    r_valid_o && !r_ready_i |=> r_valid_o && $stable(r_o))
  else $error("axi model: R changed before ready");
  b_hold : assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_o && !b_ready_i |=> b_valid_o && $stable(b_o))
  else $error("axi model: B changed before ready");

  // Known values on valid channels
  ar_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(ar_valid_i) && !(ar_valid_i && $isunknown(ar_i)))
  else $error("axi model: unknown AR");
  aw_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(aw_valid_i) && !(aw_valid_i && $isunknown(aw_i)))
  else $error("axi model: unknown AW");
  w_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(w_valid_i) && !(w_valid_i && $isunknown(w_i)))
  else $error("axi model: unknown W");
  ready_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown(r_ready_i) && !$isunknown(b_ready_i))
  else $error("axi model: unknown R or B ready");
`endif

endmodule
