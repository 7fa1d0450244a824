// Tag engine pass-through properties
module alp_tag_pass_props
  import alp_pkg::*;
  import alp_tag_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter int unsigned BypassDepth = 2,
    localparam int unsigned Contexts = Cfg.TagContexts
) (
    input logic clk_i,
    input logic rst_ni,

    // Walk results taken from the walk scheduler
    input logic      walk_valid_i,
    input walk_rsp_t walk_i,
    input logic      walk_ready_i,

    // Fill toward the slices
    input logic      fill_valid_i,
    input walk_rsp_t fill_i
);

  // Fields that the engine must pass on as it took them
  function automatic walk_rsp_t kept(walk_rsp_t item);
    walk_rsp_t fields = item;
    fields.fill.entry.size = SIZE_4K;
    fields.fill.entry.tag_attr = '0;
    fields.fill.fault = '0;
    fields.fill.epoch = '0;
    return fields;
  endfunction

  // The fault goes through as it came, or an access fault is added to a result without one
  function automatic logic fault_kept(fault_t taken, fault_t given);
    fault_t added;
    added = '0;
    added.kind = FAULT_ACCESS;
    added.stage = FAULT_AFTER_LEAF;
    return given == taken || (taken.kind == FAULT_NONE && given == added);
  endfunction

  // Copy each result taken beside the place that holds it
  walk_rsp_t context_copy_q[Contexts];
  walk_rsp_t slot_copy_q[BypassDepth];
  walk_rsp_t out_copy_q;
  logic take;

  assign take = walk_valid_i && walk_ready_i;

  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      if (take && !alp_tag_engine.in_bypass && alp_tag_engine.free_index == index) begin
        context_copy_q[index] <= walk_i;
      end
    end
    for (int unsigned slot = 0; slot < BypassDepth; slot++) begin
      if (take && alp_tag_engine.in_bypass && 32'(alp_tag_engine.u_out.tail_q) == slot) begin
        slot_copy_q[slot] <= walk_i;
      end
    end
    if (alp_tag_engine.u_out.take_bypass) begin
      out_copy_q <= slot_copy_q[alp_tag_engine.u_out.head_q];
    end else if (alp_tag_engine.u_out.take_done) begin
      out_copy_q <= context_copy_q[alp_tag_engine.done_index];
    end
  end

  // Compare the offered fill with the result it came from
  logic fields_kept;
  logic size_kept;
  logic fault_ok;
  logic changed;

  assign fields_kept = kept(fill_i) == kept(out_copy_q);
  assign size_kept = fill_i.fill.entry.size <= out_copy_q.fill.entry.size;
  assign fault_ok = fault_kept(out_copy_q.fill.fault, fill_i.fill.fault);
  assign changed = fill_valid_i && !(fields_kept && size_kept && fault_ok);

`ifdef FORMAL
  // Held items still match their copies
  logic helper_copies;

  always_comb begin
    helper_copies = 1'b1;
    for (int unsigned index = 0; index < Contexts; index++) begin
      walk_rsp_t held;
      page_size_e taken_size;
      logic sized;
      held = alp_tag_engine.item_q[index];
      taken_size = context_copy_q[index].fill.entry.size;
      sized = held.fill.entry.size <= taken_size && (alp_tag_engine.step_q[index] != STEP_DONE ||
          alp_tag_engine.size_q[index] <= taken_size);
      if (alp_tag_engine.step_q[index] != STEP_FREE) begin
        helper_copies = helper_copies && kept(held) == kept(context_copy_q[index]) && sized &&
            held.fill.fault == context_copy_q[index].fill.fault &&
            context_copy_q[index].fill.fault.kind == FAULT_NONE;
      end
    end
    for (int unsigned slot = 0; slot < BypassDepth; slot++) begin
      walk_rsp_t   held;
      int unsigned offset;
      offset = (slot >= 32'(alp_tag_engine.u_out.head_q)) ?
          slot - 32'(alp_tag_engine.u_out.head_q) :
          slot + BypassDepth - 32'(alp_tag_engine.u_out.head_q);
      held = alp_tag_engine.u_out.slots_q[slot];
      if (offset < 32'(alp_tag_engine.u_out.count_q)) begin
        helper_copies = helper_copies && kept(held) == kept(slot_copy_q[slot]) &&
            held.fill.entry.size <= slot_copy_q[slot].fill.entry.size &&
            held.fill.fault == slot_copy_q[slot].fill.fault;
      end
    end
  end

  helper_pass_copies :
  assert property (@(posedge clk_i) !rst_ni || helper_copies);
  pass_unchanged :
  assert property (@(posedge clk_i) !rst_ni || !changed);
`else
  // A fill carries the permissions, D bits, faults and identity of the walk result it came
  // from, at the same size or smaller, with at most an access fault added
  alp_tag_pass_unchanged :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !changed);
`endif

endmodule
