// L2 superpage array
module alp_l2_super
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type entry_t = alp_pkg::entry_t,
    localparam int unsigned Entries = Cfg.SuperEntries,
    localparam int unsigned SlotWidth = $clog2(Entries)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic shared_ids_i,

    // Compare in S1
    input  lookup_key_t               s1_key_i,
    input  logic                      s1_any_asid_i,
    output logic        [Entries-1:0] s1_match_o,

    // Select in S2
    input  logic   [  Entries-1:0] s2_match_i,
    output logic                   s2_hit_o,
    output logic   [SlotWidth-1:0] s2_slot_o,
    output entry_t                 s2_entry_o,

    // Valid bits now, and updates in S3
    output logic          [  Entries-1:0] valid_o,
    output logic          [SlotWidth-1:0] victim_o,
    input  logic          [  Entries-1:0] s3_clear_i,
    input  logic                          s3_fill_i,
    input  logic          [SlotWidth-1:0] s3_fill_slot_i,
    input  entry_t                        s3_fill_entry_i,
    input  guest_region_t                 s3_fill_guest_region_i,
    input  logic                          s3_touch_i,
    input  logic          [SlotWidth-1:0] s3_touch_slot_i,

    // Flash clear
    input logic flash_i,
    input inv_t inv_i
);

  localparam int unsigned TreeNodes = Entries - 1;

  if (Entries != (1 << SlotWidth) || Entries > MaxSuperEntries) begin : gen_shape_check
    $error("alp_l2_super needs a power of two up to %0d entries", MaxSuperEntries);
  end

  logic [Entries-1:0] valid_q;
  entry_t entry_q[Entries];
  guest_region_t guest_region_q[Entries];
  logic [TreeNodes-1:0] tree_q;

  // Compare every entry
  for (genvar slot = 0; slot < Entries; slot++) begin : gen_compare
    logic hits;
    assign hits = entry_hits(entry_q[slot], s1_key_i, s1_any_asid_i, shared_ids_i);
    assign s1_match_o[slot] = valid_q[slot] && hits;
  end

  // Select the first match
  always_comb begin
    s2_hit_o  = 1'b0;
    s2_slot_o = '0;
    for (int unsigned slot = 0; slot < Entries; slot++) begin
      if (s2_match_i[slot] && !s2_hit_o) begin
        s2_hit_o  = 1'b1;
        s2_slot_o = SlotWidth'(slot);
      end
    end
  end

  assign s2_entry_o = entry_q[s2_slot_o];
  assign valid_o = valid_q;

  // Pick the victim, an invalid slot first
  always_comb begin
    int unsigned node;
    logic found;
    node = 0;
    for (int unsigned level = 0; level < SlotWidth; level++) begin
      node = 2 * node + 1 + 32'(tree_q[node]);
    end
    victim_o = SlotWidth'(node - TreeNodes);
    found = 1'b0;
    for (int unsigned slot = 0; slot < Entries; slot++) begin
      if (!valid_q[slot] && !found) begin
        victim_o = SlotWidth'(slot);
        found = 1'b1;
      end
    end
  end

  // Update valid bits, a fill winning over clears decided on older data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Entries; slot++) begin
        if (flash_i && inv_covers_entry(inv_i, entry_q[slot], guest_region_q[slot])) begin
          valid_q[slot] <= 1'b0;
        end
        if (s3_clear_i[slot]) valid_q[slot] <= 1'b0;
      end
      if (s3_fill_i) valid_q[s3_fill_slot_i] <= 1'b1;
    end
  end

  // Clear the page bits below 2 MiB, which no compare of a superpage entry reads
  entry_t fill_entry;

  always_comb begin
    fill_entry = s3_fill_entry_i;
    fill_entry.vpn[Shift2M-1:0] = '0;
    fill_entry.ppn[Shift2M-1:0] = '0;
  end

  // Store entries, reset so that they stay flops rather than a memory
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < Entries; slot++) begin
        entry_q[slot] <= '0;
        guest_region_q[slot] <= '0;
      end
    end else if (s3_fill_i) begin
      entry_q[s3_fill_slot_i] <= fill_entry;
      guest_region_q[s3_fill_slot_i] <= s3_fill_guest_region_i;
    end
  end

  // Update the tree PLRU, each node pointing away from the last touched half
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_q <= '0;
    end else if (s3_touch_i) begin
      int unsigned node;
      node = 0;
      for (int unsigned level = 0; level < SlotWidth; level++) begin
        tree_q[node] <= !s3_touch_slot_i[SlotWidth-1-level];
        node = 2 * node + 1 + 32'(s3_touch_slot_i[SlotWidth-1-level]);
      end
    end
  end

`ifndef SYNTHESIS
  alp_l2_super_fill_not_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_fill_i |-> !s3_clear_i[s3_fill_slot_i]);

  alp_l2_super_fill_size :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_fill_i |-> s3_fill_entry_i.size inside {SIZE_2M, SIZE_1G});
`endif

endmodule
