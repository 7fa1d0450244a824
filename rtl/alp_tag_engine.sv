// Tag-attribute engine
module alp_tag_engine
  import alp_pkg::*;
  import alp_tag_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type ctrl_t = alp_pkg::ctrl_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type mem_rsp_t = alp_pkg::mem_rsp_t,
    parameter type inv_t = alp_pkg::inv_t,
    localparam int unsigned Contexts = Cfg.TagContexts,
    localparam int unsigned ContextWidth = (Contexts > 1) ? $clog2(Contexts) : 1
) (
    input logic clk_i,
    // Ready is held low while in reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input ctrl_t ctrl_i,

    // Walk results from the walk scheduler
    input  logic      walk_valid_i,
    input  walk_rsp_t walk_i,
    output logic      walk_ready_o,

    // Joined fills toward the slices
    output logic      fill_valid_o,
    output walk_rsp_t fill_o,
    input  logic      fill_ready_i,

    // Tag-table reads through the memory port
    output logic     mem_req_valid_o,
    output mem_req_t mem_req_o,
    input  logic     mem_req_ready_i,
    input  logic     mem_rsp_valid_i,
    input  mem_rsp_t mem_rsp_i,

    // Invalidation channel
    input  logic   inv_valid_i,
    input  inv_t   inv_i,
    output logic   inv_ack_o,
    input  epoch_t epoch_i
);

  typedef logic [ContextWidth-1:0] context_t;

  // Context state
  tag_step_e step_q[Contexts];
  logic desc_q[Contexts];
  logic in_pipe_q[Contexts];
  logic discard_q[Contexts];
  walk_rsp_t item_q[Contexts];
  tag_word_t data_q[Contexts];
  word_addr_t addr_q[Contexts];
  tag_attr_t attr_q[Contexts];
  page_size_e size_q[Contexts];
  logic fault_q[Contexts];

  // Operation state
  logic inv_first;
  logic inv_apply;
  fence_record_t inv_record;
  epoch_t done;
  logic flush;
  logic in_current;

  // Arrival
  item_key_t in_key;
  logic in_outside;
  logic in_bypass;
  logic in_accept;
  logic bypass_space;
  logic bypass_push;
  walk_rsp_t bypass_item;
  walk_rsp_t stamped;
  logic [Contexts-1:0] free;
  logic free_any;
  context_t free_index;

  // Lookup pipeline
  logic [Contexts-1:0] want_pass;
  logic pick_valid;
  context_t pick_index;
  logic pick_take;
  logic p1_valid_q;
  context_t p1_index_q;
  logic p1_desc_q;
  logic p1_fill_q;
  tag_key_t p1_key_q;
  logic p1_outside;
  word_addr_t table_word;
  word_addr_t p1_summary_addr;
  logic p2_valid_q;
  logic p2_killed_q;
  context_t p2_index_q;
  logic p2_desc_q;
  logic p2_fill_q;
  logic p2_outside_q;
  logic p2_tag_enable_q;
  word_addr_t p2_summary_addr_q;
  logic cache_hit;
  tag_word_t cache_word;
  logic resolve_live;
  logic [RegionShift-1:0] resolve_page;
  page_size_e resolve_page_size;
  tag_word_t resolve_word;
  tag_desc_t resolve_desc;
  logic resolve_write;
  tag_step_e resolve_step;
  logic resolve_desc_next;
  logic resolve_fault;
  tag_attr_t resolve_attr;
  page_size_e resolve_size;
  word_addr_t resolve_addr;

  // Memory reads
  logic [Contexts-1:0] want_read;
  logic issue_valid;
  context_t issue_index;
  logic issue_take;
  logic mem_valid_q;
  mem_req_t mem_req_q;
  context_t response_index;

  // Output
  logic [Contexts-1:0] finished;
  logic done_pop;
  context_t done_index;
  walk_rsp_t done_item;

  // Item fields a fence compares
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic item_key_t key_of(walk_rsp_t item);
    item_key_t key;
    key.regime = item.fill.entry.regime;
    key.global_page = item.fill.entry.global_page;
    key.asid = item.fill.entry.asid;
    key.vmid = item.fill.entry.vmid;
    key.wide_leaf = item.fill.entry.leaf_size == SIZE_512G;
    key.region = item.vpn[VpnWidth-1:FenceRegionShift];
    return key;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Invalidation target
  alp_tag_epoch #(
      .Cfg  (Cfg),
      .inv_t(inv_t)
  ) u_epoch (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .inv_valid_i    (inv_valid_i),
      .inv_i          (inv_i),
      .inv_ack_o      (inv_ack_o),
      .epoch_i        (epoch_i),
      .first_o        (inv_first),
      .apply_o        (inv_apply),
      .record_o       (inv_record),
      .done_o         (done),
      .check_key_i    (in_key),
      .check_epoch_i  (walk_i.fill.epoch),
      .check_current_o(in_current)
  );

  // Tag-policy operations clear the cache and restart the contexts they touch
  // in their first cycle, and every pass in the pipeline is dropped then.
  assign flush = inv_first && inv_i.op == INV_TAG_POLICY;

  // Sort arrivals, faults and pages outside the table need no read
  assign in_key = key_of(walk_i);
  assign in_outside = !ctrl_i.tag_enable || region_of(
      walk_i.fill.entry.ppn
  ) >= region_t'(ctrl_i.tag_regions);
  assign in_bypass = walk_i.fill.fault.kind != FAULT_NONE || in_outside;

  always_comb begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      free[index] = step_q[index] == STEP_FREE;
    end
    free_any   = free != '0;
    free_index = '0;
    for (int index = Contexts - 1; index >= 0; index--) begin
      if (free[index]) free_index = context_t'(index);
    end
  end

  // Gate with valid so that an idle payload never makes ready unknown
  assign walk_ready_o = rst_ni && walk_valid_i && (in_bypass ? bypass_space : free_any);
  assign in_accept = walk_valid_i && walk_ready_o;
  assign bypass_push = in_accept && in_bypass;

  // Stamp an accepted item, a failed receipt check keeps its epoch
  always_comb begin
    stamped = walk_i;
    stamped.fill.epoch = in_current ? done : walk_i.fill.epoch;
    bypass_item = stamped;
    bypass_item.fill.entry.tag_attr = TagAttrOff;
    if (walk_i.fill.fault.kind == FAULT_NONE && ctrl_i.tag_enable) begin
      bypass_item.fill.entry.size = size_cap(walk_i.fill.entry.size, SIZE_2M);
    end
  end

  // Pick one context for a cache pass
  always_comb begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      want_pass[index] = (step_q[index] == STEP_LOOKUP || step_q[index] == STEP_FILL) &&
          !in_pipe_q[index];
    end
  end

  assign pick_take = pick_valid && !flush;

  alp_tag_arb #(
      .Cfg  (Cfg),
      .Width(Contexts)
  ) u_pass_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(want_pass),
      .take_i   (pick_take),
      .valid_o  (pick_valid),
      .index_o  (pick_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      p1_valid_q  <= 1'b0;
      p2_valid_q  <= 1'b0;
      p2_killed_q <= 1'b0;
    end else begin
      p1_valid_q  <= pick_take;
      p2_valid_q  <= p1_valid_q;
      p2_killed_q <= flush;
    end
  end

  always_ff @(posedge clk_i) begin
    p1_index_q <= pick_index;
    p1_desc_q <= desc_q[pick_index];
    p1_fill_q <= step_q[pick_index] == STEP_FILL;
    p1_key_q.desc <= desc_q[pick_index];
    p1_key_q.region <= region_of(item_q[pick_index].fill.entry.ppn);
    p1_key_q.word <= desc_q[pick_index] ?
        item_q[pick_index].fill.entry.ppn[RegionShift-1:DescSelectWidth] : '0;
    p2_index_q <= p1_index_q;
    p2_desc_q <= p1_desc_q;
    p2_fill_q <= p1_fill_q;
    p2_outside_q <= p1_outside;
    p2_tag_enable_q <= ctrl_i.tag_enable;
    p2_summary_addr_q <= p1_summary_addr;
  end

  // Compare stage, with the table bounds and the summary address beside it
  assign p1_outside = !ctrl_i.tag_enable || p1_key_q.region >= region_t'(ctrl_i.tag_regions);
  assign table_word = ctrl_i.tag_base[PaWidth-1:WordOffsetWidth];
  assign p1_summary_addr = table_word + word_addr_t'(p1_key_q.region);

  alp_tag_cache #(
      .Cfg(Cfg)
  ) u_cache (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .compare_key_i(p1_key_q),
      .hit_o        (cache_hit),
      .hit_word_o   (cache_word),
      .write_i      (resolve_write),
      .write_word_i (resolve_word),
      .clear_i      (flush),
      .clear_first_i(inv_i.hpa_first),
      .clear_last_i (inv_i.hpa_last)
  );

  // Resolve stage
  assign resolve_live = p2_valid_q && !p2_killed_q && !flush;
  assign resolve_page = item_q[p2_index_q].fill.entry.ppn[RegionShift-1:0];
  assign resolve_page_size = item_q[p2_index_q].fill.entry.size;
  assign resolve_word = p2_fill_q ? data_q[p2_index_q] : cache_word;
  assign resolve_desc = desc_of(resolve_word, resolve_page[DescSelectWidth-1:0]);
  assign resolve_write = resolve_live && p2_fill_q && !p2_outside_q;

  always_comb begin
    resolve_step = STEP_DONE;
    resolve_desc_next = p2_desc_q;
    resolve_fault = 1'b0;
    resolve_attr = TagAttrOff;
    resolve_size = resolve_page_size;
    resolve_addr = addr_q[p2_index_q];
    if (p2_outside_q) begin
      if (p2_tag_enable_q) resolve_size = size_cap(resolve_page_size, SIZE_2M);
    end else if (!p2_fill_q && !cache_hit) begin
      resolve_step = STEP_READ;
      if (!p2_desc_q) resolve_addr = p2_summary_addr_q;
    end else if (!p2_desc_q) begin
      if (summary_bad(resolve_word)) begin
        resolve_fault = 1'b1;
      end else if (summary_uniform(resolve_word)) begin
        resolve_attr = summary_attr(resolve_word);
        resolve_size = size_cap(resolve_page_size, SIZE_2M);
      end else begin
        resolve_step = STEP_LOOKUP;
        resolve_desc_next = 1'b1;
        resolve_addr = {
          summary_desc_base(resolve_word), resolve_page[RegionShift-1:DescSelectWidth]
        };
      end
    end else if (desc_bad(resolve_desc)) begin
      resolve_fault = 1'b1;
    end else begin
      resolve_attr = desc_attr(resolve_desc);
      resolve_size = SIZE_4K;
    end
  end

  // Pick one context for a memory read
  always_comb begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      want_read[index] = step_q[index] == STEP_READ;
    end
  end

  assign issue_take = issue_valid && (!mem_valid_q || mem_req_ready_i) && !flush;

  alp_tag_arb #(
      .Cfg  (Cfg),
      .Width(Contexts)
  ) u_read_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(want_read),
      .take_i   (issue_take),
      .valid_o  (issue_valid),
      .index_o  (issue_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_valid_q <= 1'b0;
    end else if (issue_take) begin
      mem_valid_q <= 1'b1;
    end else if (mem_req_ready_i) begin
      mem_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_take) begin
      mem_req_q.src <= mem_src_id_t'({1'b1, (MemSrcIdWidth - 1)'(issue_index)});
      mem_req_q.core <= item_q[issue_index].core;
      mem_req_q.kind <= MEM_TAG_READ;
      mem_req_q.paddr <= {addr_q[issue_index], {WordOffsetWidth{1'b0}}};
      mem_req_q.compare <= '0;
      mem_req_q.swap <= '0;
    end
  end

  assign mem_req_valid_o = mem_valid_q;
  assign mem_req_o = mem_req_q;
  assign response_index = context_t'(mem_rsp_i.src[ContextWidth-1:0]);

  // Context steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Contexts; index++) begin
        step_q[index] <= STEP_FREE;
        desc_q[index] <= 1'b0;
        in_pipe_q[index] <= 1'b0;
        discard_q[index] <= 1'b0;
      end
    end else begin
      for (int unsigned index = 0; index < Contexts; index++) begin
        logic restart;
        logic responded;
        restart = flush && step_q[index] != STEP_FREE && region_touched(
            region_of(item_q[index].fill.entry.ppn), inv_i.hpa_first, inv_i.hpa_last);
        responded = mem_rsp_valid_i && response_index == context_t'(index);

        // Track the pass in flight
        if (pick_take && pick_index == context_t'(index)) in_pipe_q[index] <= 1'b1;
        if (p2_valid_q && p2_index_q == context_t'(index)) in_pipe_q[index] <= 1'b0;

        // Free, restart or take one step
        if (done_pop && done_index == context_t'(index)) begin
          step_q[index] <= STEP_FREE;
        end else if (restart) begin
          // A read already sent is dropped when it returns
          if (step_q[index] == STEP_WAIT && !responded) begin
            discard_q[index] <= 1'b1;
          end else begin
            step_q[index] <= STEP_LOOKUP;
            desc_q[index] <= 1'b0;
            discard_q[index] <= 1'b0;
          end
        end else if (responded) begin
          discard_q[index] <= 1'b0;
          if (discard_q[index]) begin
            step_q[index] <= STEP_LOOKUP;
            desc_q[index] <= 1'b0;
          end else begin
            step_q[index] <= mem_rsp_i.fault ? STEP_DONE : STEP_FILL;
          end
        end else if (resolve_live && p2_index_q == context_t'(index)) begin
          step_q[index] <= resolve_step;
          desc_q[index] <= resolve_desc_next;
        end else if (issue_take && issue_index == context_t'(index)) begin
          step_q[index] <= STEP_WAIT;
        end else if (in_accept && !in_bypass && free_index == context_t'(index)) begin
          step_q[index] <= STEP_LOOKUP;
          desc_q[index] <= 1'b0;
          discard_q[index] <= 1'b0;
        end
      end
    end
  end

  // Context contents
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      logic responded;
      responded = mem_rsp_valid_i && response_index == context_t'(index) && !discard_q[index];

      // Refresh held items, a tag-policy operation never leaves them stale
      if (inv_apply && step_q[index] != STEP_FREE &&
          item_q[index].fill.epoch == inv_record.epoch - 1'b1 &&
          !fence_overlaps(
              inv_record, key_of(item_q[index])
          )) begin
        item_q[index].fill.epoch <= inv_record.epoch;
      end

      if (in_accept && !in_bypass && free_index == context_t'(index)) begin
        item_q[index] <= stamped;
      end

      if (responded && !mem_rsp_i.fault) data_q[index] <= mem_rsp_i.data;

      if (responded && mem_rsp_i.fault) begin
        fault_q[index] <= 1'b1;
        attr_q[index]  <= TagAttrOff;
        size_q[index]  <= item_q[index].fill.entry.size;
      end else if (resolve_live && p2_index_q == context_t'(index)) begin
        fault_q[index] <= resolve_fault;
        attr_q[index]  <= resolve_attr;
        size_q[index]  <= resolve_size;
        addr_q[index]  <= resolve_addr;
      end
    end
  end

  // Join the attributes of a finished context
  always_comb begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      finished[index] = step_q[index] == STEP_DONE;
    end
    done_item = item_q[done_index];
    done_item.fill.entry.tag_attr = attr_q[done_index];
    done_item.fill.entry.size = size_q[done_index];
    if (fault_q[done_index]) begin
      done_item.fill.fault = '0;
      done_item.fill.fault.kind = FAULT_ACCESS;
      done_item.fill.fault.stage = FAULT_AFTER_LEAF;
    end
  end

  // Bypass queue and output register
  alp_tag_out #(
      .Cfg       (Cfg),
      .walk_rsp_t(walk_rsp_t)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .bypass_push_i (bypass_push),
      .bypass_i      (bypass_item),
      .bypass_space_o(bypass_space),
      .done_i        (finished),
      .done_pop_o    (done_pop),
      .done_index_o  (done_index),
      .done_item_i   (done_item),
      .apply_i       (inv_apply),
      .record_i      (inv_record),
      .hpa_first_i   (inv_i.hpa_first),
      .hpa_last_i    (inv_i.hpa_last),
      .fill_valid_o  (fill_valid_o),
      .fill_o        (fill_o),
      .fill_ready_i  (fill_ready_i)
  );

  // Fields the engine has no use for
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.shared_ids, ctrl_i.tag_base[WordOffsetWidth-1:0],
                           mem_rsp_i.src[MemSrcIdWidth-1:ContextWidth]};

`ifndef SYNTHESIS
  logic [Contexts-1:0] outstanding_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      for (int unsigned index = 0; index < Contexts; index++) begin
        if (issue_take && issue_index == context_t'(index)) outstanding_q[index] <= 1'b1;
        if (mem_rsp_valid_i && response_index == context_t'(index)) outstanding_q[index] <= 1'b0;
      end
    end
  end

  initial begin
    assert (Contexts >= 1 && Contexts <= (1 << (MemSrcIdWidth - 1)))
    else $fatal(1, "alp_tag_engine: context count outside the source ID range");
  end

  // Contexts
  alp_tag_engine_load_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_accept && !in_bypass |-> step_q[free_index] == STEP_FREE);

  alp_tag_engine_pass_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_take |-> !in_pipe_q[pick_index]);

  alp_tag_engine_pass_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p2_valid_q |-> in_pipe_q[p2_index_q]);

  alp_tag_engine_pass_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resolve_live |-> step_q[p2_index_q] == STEP_LOOKUP || step_q[p2_index_q] == STEP_FILL);

  alp_tag_engine_pop_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_pop |-> step_q[done_index] == STEP_DONE);

  // Memory reads
  alp_tag_engine_read_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_take |-> !outstanding_q[issue_index]);

  alp_tag_engine_response_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rsp_valid_i |-> mem_rsp_i.src[MemSrcIdWidth-1] && int'(response_index) < int'(Contexts) &&
      outstanding_q[response_index] && step_q[response_index] == STEP_WAIT);

  alp_tag_engine_wait_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_rsp_valid_i |-> !(issue_take && issue_index == response_index));

  // Handshakes
  alp_tag_engine_mem_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_valid_o && !mem_req_ready_i |=> mem_req_valid_o && $stable(
      mem_req_o
  ));

  alp_tag_engine_walk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_valid_i && !walk_ready_o |=> walk_valid_i && $stable(
      walk_i
  ));

  alp_tag_engine_fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fill_valid_o && !fill_ready_i |=> fill_valid_o && $stable(
      fill_o
  ));

  alp_tag_engine_outputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {walk_ready_o, fill_valid_o, mem_req_valid_o, inv_ack_o}
  ));
`endif

endmodule
