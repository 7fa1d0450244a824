// Tag engine bypass queue and fill output
module alp_tag_out
  import alp_pkg::*;
  import alp_tag_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter int unsigned BypassDepth = 2,
    localparam int unsigned Contexts = Cfg.TagContexts,
    localparam int unsigned ContextWidth = (Contexts > 1) ? $clog2(Contexts) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Results that need no table read
    input  logic      bypass_push_i,
    input  walk_rsp_t bypass_i,
    output logic      bypass_space_o,

    // Finished contexts
    input  logic      [    Contexts-1:0] done_i,
    output logic                         done_pop_o,
    output logic      [ContextWidth-1:0] done_index_o,
    input  walk_rsp_t                    done_item_i,

    // Operation applied to held items
    input logic          apply_i,
    input fence_record_t record_i,
    input ppn_t          hpa_first_i,
    input ppn_t          hpa_last_i,

    // Fill toward the slices
    output logic      fill_valid_o,
    output walk_rsp_t fill_o,
    input  logic      fill_ready_i
);

  localparam int unsigned SlotWidth = (BypassDepth > 1) ? $clog2(BypassDepth) : 1;
  localparam int unsigned CountWidth = $clog2(BypassDepth + 1);

  typedef logic [SlotWidth-1:0] slot_t;

  walk_rsp_t slots_q[BypassDepth];
  slot_t head_q;
  slot_t tail_q;
  logic [CountWidth-1:0] count_q;
  logic bypass_valid;
  logic bypass_pop;
  logic out_valid_q;
  walk_rsp_t out_q;
  logic out_free;
  logic prefer_bypass_q;
  logic take_bypass;
  logic take_done;
  logic done_any;
  walk_rsp_t moving;

  function automatic slot_t next_slot(slot_t slot);
    return (slot == slot_t'(BypassDepth - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Epoch of a queued item once the operation is applied
  // Items here hold their final attributes, so a tag-policy range that
  // overlaps them leaves them stale.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic epoch_t held_epoch(walk_rsp_t item);
    item_key_t key;
    logic overlap;
    key.regime = item.fill.entry.regime;
    key.global_page = item.fill.entry.global_page;
    key.asid = item.fill.entry.asid;
    key.vmid = item.fill.entry.vmid;
    key.wide_leaf = item.fill.entry.leaf_size == SIZE_512G;
    key.region = item.vpn[VpnWidth-1:FenceRegionShift];
    overlap = fence_overlaps(record_i, key) ||
        (record_i.op == INV_TAG_POLICY &&
         range_overlaps(item.fill.entry.ppn, item.fill.entry.size, hpa_first_i, hpa_last_i));
    if (apply_i && !overlap && item.fill.epoch == record_i.epoch - 1'b1) begin
      return record_i.epoch;
    end
    return item.fill.epoch;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Bypass queue
  assign bypass_valid   = count_q != '0;
  assign bypass_space_o = int'(count_q) < int'(BypassDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      if (bypass_push_i) tail_q <= next_slot(tail_q);
      if (bypass_pop) head_q <= next_slot(head_q);
      count_q <= count_q + CountWidth'(bypass_push_i) - CountWidth'(bypass_pop);
    end
  end

  // Refresh held slots, a push takes its own epoch
  // Write each slot in its own block so that synthesis sees the enable of the
  // whole slot apart from the epoch refresh, and can gate its clock.
  for (genvar slot = 0; slot < BypassDepth; slot++) begin : gen_slot
    logic write;
    assign write = bypass_push_i && tail_q == slot_t'(slot);

    always_ff @(posedge clk_i) begin
      if (write) begin
        slots_q[slot] <= bypass_i;
      end else begin
        slots_q[slot].fill.epoch <= held_epoch(slots_q[slot]);
      end
    end
  end

  // Alternate between bypass and contexts when both wait
  assign out_free = !out_valid_q || fill_ready_i;
  assign take_bypass = out_free && bypass_valid && (prefer_bypass_q || !done_any);
  assign take_done = out_free && done_any && !take_bypass;
  assign bypass_pop = take_bypass;
  assign done_pop_o = take_done;

  alp_tag_arb #(
      .Cfg  (Cfg),
      .Width(Contexts)
  ) u_done_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(done_i),
      .take_i   (take_done),
      .valid_o  (done_any),
      .index_o  (done_index_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefer_bypass_q <= 1'b1;
    end else if (bypass_valid && done_any && out_free) begin
      prefer_bypass_q <= !prefer_bypass_q;
    end
  end

  // Output register
  always_comb begin
    moving = take_bypass ? slots_q[head_q] : done_item_i;
    moving.fill.epoch = held_epoch(moving);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (out_free) begin
      out_valid_q <= take_bypass || take_done;
    end
  end

  // Keep a presented fill as it is, the slice checks its epoch itself
  always_ff @(posedge clk_i) begin
    if (take_bypass || take_done) out_q <= moving;
  end

  assign fill_valid_o = out_valid_q;
  assign fill_o = out_q;

`ifndef SYNTHESIS
  alp_tag_out_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bypass_push_i |-> int'(count_q) < int'(BypassDepth));

  alp_tag_out_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(
      fill_o
  ));
`endif

endmodule
