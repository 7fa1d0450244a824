// Sparse memory image

// Notified of every write to an alp_mem_image
// Extend it and pass the object to alp_mem_image::add_listener. by_hardware
// is set for AtomicCompare updates, clear for testbench writes.
virtual class alp_mem_listener;
  pure virtual function void on_write(paddr_t addr, ref_word_t old_value, ref_word_t new_value,
                                      bit by_hardware);
endclass

// Usage: mem = new(); mem.write64(addr, value); value = mem.read64(addr).
// Words are 8 bytes, little endian, keyed by addr >> 3; a word never written
// reads as zero. An AXI subordinate model uses read_beat and
// atomic_compare_beat as its backing store, so its AtomicCompare updates the
// same words the reference model walks.
class alp_mem_image;
  ref_word_t words[paddr_t];
  alp_mem_listener listeners[$];

  // Read the 8-byte word that holds addr
  function ref_word_t read64(paddr_t addr);
    paddr_t key = addr >> 3;
    if (words.exists(key)) return words[key];
    return '0;
  endfunction

  // Write the 8-byte word that holds addr
  function void write64(paddr_t addr, ref_word_t value);
    store(addr, value, 1'b0);
  endfunction

  // Replace width bits at lsb of the word that holds addr
  function void write_field(paddr_t addr, int unsigned lsb, int unsigned width, ref_word_t value);
    ref_word_t mask = (width >= XlenWidth) ? '1 : ((ref_word_t'(1) << width) - 1);
    ref_word_t word = read64(addr);
    word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
    store(addr, word, 1'b0);
  endfunction

  // Read the 16-bit halfword at addr
  function logic [15:0] read16(paddr_t addr);
    ref_word_t word = read64(addr);
    return word[{addr[2:1], 4'b0}+:16];
  endfunction

  // Write the 16-bit halfword at addr
  function void write16(paddr_t addr, logic [15:0] value);
    write_field(addr, int'({addr[2:1], 4'b0}), 16, ref_word_t'(value));
  endfunction

  // Tell whether the word that holds addr was ever written
  function bit exists(paddr_t addr);
    return words.exists(addr >> 3);
  endfunction

  // Forget the 4 KiB page that holds addr, without notifying anyone
  function void clear_page(paddr_t addr);
    paddr_t first = paddr_t'({addr[PaWidth-1:PageOffsetWidth], 9'b0});
    for (int unsigned i = 0; i < 512; i++) words.delete(first + paddr_t'(i));
  endfunction

  // Register a write observer
  function void add_listener(alp_mem_listener listener);
    listeners.push_back(listener);
  endfunction

  // Compare and swap one word, return its old value
  function ref_word_t atomic_compare64(paddr_t addr, ref_word_t compare, ref_word_t swap);
    ref_word_t old_value = read64(addr);
    if (old_value == compare) store(addr, swap, 1'b1);
    return old_value;
  endfunction

  // Read one 128-bit AXI beat, the word placed on the byte lanes of addr
  function logic [AxiDataWidth-1:0] read_beat(paddr_t addr);
    paddr_t base = {addr[PaWidth-1:4], 4'b0};
    return {read64(base + 8), read64(base)};
  endfunction

  // Perform an AXI5 AtomicCompare and return the R beat
  // The compare value sits on the lanes that addr selects and the swap value
  // on the other half of the outbound data (AMBA AXI protocol specification,
  // atomic transactions, AtomicCompare). Only the 16-byte form (size 4) with
  // an 8-byte aligned addr is used by this block.
  function logic [AxiDataWidth-1:0] atomic_compare_beat(paddr_t addr, logic [2:0] size,
                                                        logic [AxiDataWidth-1:0] wdata);
    localparam int unsigned HalfWidth = AxiDataWidth / 2;
    ref_word_t compare;
    ref_word_t swap;
    ref_word_t old_value;
    logic [AxiDataWidth-1:0] beat;
    if (size != 3'd4) $fatal(1, "alp_mem_image: AtomicCompare of size %0d is not modelled", size);
    if (addr[3] == 1'b0) begin
      compare = wdata[HalfWidth-1:0];
      swap = wdata[AxiDataWidth-1:HalfWidth];
    end else begin
      compare = wdata[AxiDataWidth-1:HalfWidth];
      swap = wdata[HalfWidth-1:0];
    end
    old_value = atomic_compare64({addr[PaWidth-1:3], 3'b0}, compare, swap);
    beat = '0;
    if (addr[3] == 1'b0) beat[HalfWidth-1:0] = old_value;
    else beat[AxiDataWidth-1:HalfWidth] = old_value;
    return beat;
  endfunction

  // Store a word and notify the listeners
  protected function void store(paddr_t addr, ref_word_t value, bit by_hardware);
    ref_word_t old_value = read64(addr);
    words[addr>>3] = value;
    foreach (listeners[i]) begin
      listeners[i].on_write({addr[PaWidth-1:3], 3'b0}, old_value, value, by_hardware);
    end
  endfunction
endclass
