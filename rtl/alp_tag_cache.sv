// Tag summary and descriptor cache
module alp_tag_cache
  import alp_pkg::*;
  import alp_tag_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    localparam int unsigned Entries = Cfg.TagCacheEntries,
    localparam int unsigned IndexWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Compare, answered in the next cycle
    input tag_key_t compare_key_i,

    // Answer of the last compare
    output logic      hit_o,
    output tag_word_t hit_word_o,

    // Write of the key compared in the last cycle
    input logic      write_i,
    input tag_word_t write_word_i,

    // Clear of the regions a page range touches
    input logic clear_i,
    input ppn_t clear_first_i,
    input ppn_t clear_last_i
);

  typedef logic [IndexWidth-1:0] index_t;

  logic [Entries-1:0] valid_q;
  tag_key_t key_q[Entries];
  tag_word_t word_q[Entries];
  logic [Entries-1:0] hit_q;
  index_t victim_q;
  index_t pointer_q;
  tag_key_t last_key_q;

  logic [Entries-1:0] match;
  logic [Entries-1:0] cleared;
  logic [Entries-1:0] write_vector;
  logic [Entries-1:0] hit_next;
  logic [Entries-1:0] free;
  logic forward;
  logic free_any;
  index_t free_index;
  index_t hit_index;
  index_t write_index;
  index_t pointer_next;
  index_t victim_next;

  function automatic index_t next_index(index_t index);
    return (index == index_t'(Entries - 1)) ? '0 : index + 1'b1;
  endfunction

  // Answer from the registered compare
  always_comb begin
    hit_word_o = '0;
    hit_index  = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      hit_word_o = hit_word_o | (word_q[entry] & {XlenWidth{hit_q[entry]}});
      hit_index  = hit_index | (index_t'(entry) & {IndexWidth{hit_q[entry]}});
    end
  end

  assign hit_o = hit_q != '0;

  // Write over the hit entry, else over the victim
  assign write_index = hit_o ? hit_index : victim_q;

  always_comb begin
    write_vector = '0;
    write_vector[write_index] = write_i;
  end

  // Compare against every entry
  // A write in this cycle replaces its entry, so the compare forwards the
  // written key and ignores the old one.
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      match[entry]   = valid_q[entry] && key_q[entry] == compare_key_i;
      cleared[entry] = clear_i && region_touched(key_q[entry].region, clear_first_i, clear_last_i);
    end
    forward  = write_i && last_key_q == compare_key_i;
    hit_next = (forward ? write_vector : (match & ~write_vector)) & ~cleared;
  end

  // Pick a free entry, else the pointer, never the one written now
  always_comb begin
    free = ~valid_q & ~write_vector;
    free_any = free != '0;
    free_index = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (free[entry]) free_index = index_t'(entry);
    end
    pointer_next = (write_i && !hit_o && victim_q == pointer_q) ? next_index(pointer_q) : pointer_q;
    if (free_any) begin
      victim_next = free_index;
    end else if (write_i && pointer_next == write_index) begin
      victim_next = next_index(pointer_next);
    end else begin
      victim_next = pointer_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q     <= '0;
      victim_q  <= '0;
      pointer_q <= '0;
    end else begin
      hit_q     <= hit_next;
      victim_q  <= victim_next;
      pointer_q <= pointer_next;
    end
  end

  always_ff @(posedge clk_i) begin
    last_key_q <= compare_key_i;
  end

  // Update valid flops, a write never meets a clear
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~cleared) | write_vector;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      key_q[write_index]  <= last_key_q;
      word_q[write_index] <= write_word_i;
    end
  end

`ifndef SYNTHESIS
  alp_tag_cache_hit_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit_q));

  alp_tag_cache_write_not_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_i && clear_i));

  alp_tag_cache_hit_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hit_q & ~valid_q) == '0);

  // One entry per key
  logic duplicate;

  always_comb begin
    duplicate = 1'b0;
    for (int unsigned first = 0; first < Entries; first++) begin
      for (int unsigned second = first + 1; second < Entries; second++) begin
        if (valid_q[first] && valid_q[second] && key_q[first] == key_q[second]) duplicate = 1'b1;
      end
    end
  end

  alp_tag_cache_unique_keys :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !duplicate);
`endif

endmodule
