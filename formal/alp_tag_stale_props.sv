// Tag engine stale attribute properties
module alp_tag_stale_props
  import alp_pkg::*;
  import alp_tag_pkg::*;
#(
    parameter alp_cfg_t Cfg = alp_pkg::AlpDefaultCfg,
    parameter type inv_t = alp_pkg::inv_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    localparam int unsigned Contexts = Cfg.TagContexts,
    localparam int unsigned Entries = Cfg.TagCacheEntries
) (
    input logic clk_i,
    input logic rst_ni,

    // Start following this tag-policy operation
    input logic watch_i,

    // Invalidation channel
    input logic inv_valid_i,
    input inv_t inv_i,
    input logic inv_ack_i,

    // Fill toward the slices
    input logic      fill_valid_i,
    input walk_rsp_t fill_i
);

  // Follow the watched operation from its first cycle
  logic valid_q;
  logic first;
  logic start;
  logic tracking_q;
  logic acked_q;
  inv_t watched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= 1'b0;
      tracking_q <= 1'b0;
      acked_q    <= 1'b0;
    end else begin
      valid_q <= inv_valid_i;
      if (start) begin
        tracking_q <= 1'b1;
        acked_q    <= 1'b0;
      end else if (tracking_q && inv_ack_i && inv_valid_i && inv_i == watched_q) begin
        acked_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) watched_q <= inv_i;
  end

  assign first = inv_valid_i && !valid_q;
  assign start = first && inv_i.op == INV_TAG_POLICY && watch_i;

  // Follow table data through the engine twice: all of it, and what was read before the
  // watched operation started
  localparam int unsigned Data = 0;
  localparam int unsigned Old = 1;

  logic [Contexts-1:0] data_q    [2];
  logic [Contexts-1:0] addr_q    [2];
  logic [Contexts-1:0] attr_q    [2];
  logic [Contexts-1:0] read_q    [2];
  logic [ Entries-1:0] cache_q   [2];
  logic                out_q     [2];
  logic [Contexts-1:0] data_next [2];
  logic [Contexts-1:0] addr_next [2];
  logic [Contexts-1:0] attr_next [2];
  logic [Contexts-1:0] read_next [2];
  logic [ Entries-1:0] cache_next[2];
  logic                out_next  [2];
  logic                word      [2];

  logic                p2_desc;
  logic                from_word;
  logic [Contexts-1:0] answered;

  assign p2_desc   = alp_tag_engine.p2_desc_q;
  assign from_word = alp_tag_engine.p2_fill_q || alp_tag_engine.cache_hit;

  always_comb begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      answered[index] = alp_tag_engine.mem_rsp_valid_i &&
          alp_tag_engine.response_index == index && !alp_tag_engine.discard_q[index];
    end
  end

  for (genvar layer = 0; layer < 2; layer++) begin : gen_layer
    // Word resolved in the last stage, from a filled context or a cache hit
    assign word[layer] = alp_tag_engine.p2_fill_q ? data_q[layer][alp_tag_engine.p2_index_q] :
        cache_q[layer][alp_tag_engine.u_cache.hit_index];

    always_comb begin
      data_next[layer]  = data_q[layer];
      addr_next[layer]  = addr_q[layer];
      attr_next[layer]  = attr_q[layer];
      read_next[layer]  = read_q[layer];
      cache_next[layer] = cache_q[layer];
      out_next[layer]   = out_q[layer];

      for (int unsigned index = 0; index < Contexts; index++) begin
        // A read returns table data, from a pointer that may itself be old
        if (alp_tag_engine.issue_take && alp_tag_engine.issue_index == index) begin
          read_next[layer][index] = (layer == Data) ? 1'b1 :
              alp_tag_engine.desc_q[index] && addr_q[layer][index];
        end

        // An answer fills the data word, a fault leaves attributes off
        if (answered[index]) begin
          if (alp_tag_engine.mem_rsp_i.fault) attr_next[layer][index] = 1'b0;
          else data_next[layer][index] = (layer == Data) ? 1'b1 : read_q[layer][index];
        end else if (alp_tag_engine.resolve_live && alp_tag_engine.p2_index_q == index) begin
          // The resolved word gives the attributes or the descriptor pointer
          if (alp_tag_engine.p2_outside_q) begin
            attr_next[layer][index] = 1'b0;
          end else if (!from_word) begin
            attr_next[layer][index] = 1'b0;
            if (!p2_desc) addr_next[layer][index] = 1'b0;
          end else begin
            attr_next[layer][index] = word[layer] && alp_tag_engine.resolve_step == STEP_DONE &&
                !alp_tag_engine.resolve_fault;
            if (!p2_desc) addr_next[layer][index] = word[layer];
          end
        end
      end

      // Cache writes carry the filled word, bypassed results carry no table data
      if (alp_tag_engine.resolve_write) begin
        cache_next[layer][alp_tag_engine.u_cache.write_index] = word[layer];
      end
      if (alp_tag_engine.u_out.take_bypass) begin
        out_next[layer] = 1'b0;
      end else if (alp_tag_engine.u_out.take_done) begin
        out_next[layer] = attr_q[layer][alp_tag_engine.done_index];
      end

      // Everything held when the operation starts is old
      if (layer == Old && start) begin
        data_next[layer]  = '1;
        addr_next[layer]  = '1;
        attr_next[layer]  = attr_next[Data];
        read_next[layer]  = '1;
        cache_next[layer] = '1;
        out_next[layer]   = out_next[Data];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_q[layer]  <= '0;
        addr_q[layer]  <= '0;
        attr_q[layer]  <= '0;
        read_q[layer]  <= '0;
        cache_q[layer] <= '0;
        out_q[layer]   <= 1'b0;
      end else begin
        data_q[layer]  <= data_next[layer];
        addr_q[layer]  <= addr_next[layer];
        attr_q[layer]  <= attr_next[layer];
        read_q[layer]  <= read_next[layer];
        cache_q[layer] <= cache_next[layer];
        out_q[layer]   <= out_next[layer];
      end
    end
  end

  // After the acknowledgment, old attributes over the range leave only as stale fills
  logic stale_delivered;

  assign stale_delivered = tracking_q && acked_q && fill_valid_i && out_q[Old] &&
      fill_i.fill.fault.kind == FAULT_NONE && range_overlaps(
      fill_i.fill.entry.ppn, fill_i.fill.entry.size, watched_q.hpa_first, watched_q.hpa_last
  ) && !alp_epoch_after(
      watched_q.epoch, fill_i.fill.epoch
  );

`ifdef FORMAL
  // Helper invariants for induction
  function automatic logic touched(ppn_t ppn);
    return region_touched(region_of(ppn), watched_q.hpa_first, watched_q.hpa_last);
  endfunction

  // The output queue of the engine holds two bypassed results
  localparam int unsigned BypassDepth = 2;

  function automatic logic queued_slot(int unsigned slot);
    return int'(1'(slot - alp_tag_engine.u_out.head_q)) < int'(alp_tag_engine.u_out.count_q);
  endfunction

  epoch_t now;
  logic   ahead_allowed;
  assign now = alp_tag_engine.epoch_i + 1'b1;
  assign ahead_allowed = alp_tag_engine.inv_valid_i && alp_tag_engine.u_epoch.seen_q;

  logic helper_pipe;
  logic [BypassDepth-1:0] slot_ok;
  logic helper_cache;
  logic helper_contexts;
  logic helper_out;

  // Passes in flight belong to a context that waits for them, in the step they were taken in
  always_comb begin
    helper_pipe = !(alp_tag_engine.p1_valid_q && alp_tag_engine.p2_valid_q &&
        alp_tag_engine.p1_index_q == alp_tag_engine.p2_index_q);
    if (alp_tag_engine.p1_valid_q) begin
      helper_pipe = helper_pipe && alp_tag_engine.in_pipe_q[alp_tag_engine.p1_index_q] &&
          alp_tag_engine.p1_fill_q ==
          (alp_tag_engine.step_q[alp_tag_engine.p1_index_q] == STEP_FILL) &&
          (alp_tag_engine.step_q[alp_tag_engine.p1_index_q] == STEP_FILL ||
           alp_tag_engine.step_q[alp_tag_engine.p1_index_q] == STEP_LOOKUP) &&
          alp_tag_engine.p1_desc_q == alp_tag_engine.desc_q[alp_tag_engine.p1_index_q] &&
          alp_tag_engine.p1_key_q.region ==
          region_of(alp_tag_engine.item_q[alp_tag_engine.p1_index_q].fill.entry.ppn);
    end
    if (alp_tag_engine.p2_valid_q) begin
      helper_pipe = helper_pipe && alp_tag_engine.in_pipe_q[alp_tag_engine.p2_index_q];
    end
    if (alp_tag_engine.p2_valid_q && !alp_tag_engine.p2_killed_q) begin
      helper_pipe = helper_pipe && alp_tag_engine.p2_fill_q ==
          (alp_tag_engine.step_q[alp_tag_engine.p2_index_q] == STEP_FILL) &&
          (alp_tag_engine.step_q[alp_tag_engine.p2_index_q] == STEP_FILL ||
           alp_tag_engine.step_q[alp_tag_engine.p2_index_q] == STEP_LOOKUP) &&
          alp_tag_engine.p2_desc_q == alp_tag_engine.desc_q[alp_tag_engine.p2_index_q];
    end
    for (int unsigned index = 0; index < Contexts; index++) begin
      helper_pipe = helper_pipe && (!alp_tag_engine.in_pipe_q[index] ||
          (alp_tag_engine.p1_valid_q && alp_tag_engine.p1_index_q == index) ||
          (alp_tag_engine.p2_valid_q && alp_tag_engine.p2_index_q == index));
    end
    helper_pipe = helper_pipe && int'(alp_tag_engine.u_out.count_q) <= BypassDepth &&
        alp_tag_engine.u_out.tail_q == 1'(alp_tag_engine.u_out.head_q +
        alp_tag_engine.u_out.count_q);


    // The operation on the channel is the next one, and the harness follows it
    helper_pipe = helper_pipe && (!(alp_tag_engine.inv_valid_i && alp_tag_engine.u_epoch.seen_q) ||
        alp_tag_engine.inv_i.epoch == now) &&
        alp_tag_engine_fv.valid_q == alp_tag_engine.u_epoch.seen_q &&
        alp_tag_engine_fv.acked_q == (alp_tag_engine.u_epoch.seen_q && !alp_tag_engine.u_epoch.ack_q);


    // Recorded operations are the last ones, newest first
    for (int unsigned entry = 0; entry < Cfg.InvHistory + 1; entry++) begin
      helper_pipe = helper_pipe && (!alp_tag_engine.u_epoch.history_valid_q[entry] ||
          epoch_t'(alp_tag_engine.u_epoch.done_o -
          alp_tag_engine.u_epoch.history_q[entry].epoch) <= epoch_t'(entry));
    end


    // Queued bypass results are stamped like the contexts
    for (int unsigned slot = 0; slot < BypassDepth; slot++) begin
      slot_ok[slot] = !queued_slot(slot) || alp_tag_engine.u_out.slots_q[slot].fill.epoch != now ||
          ahead_allowed;
    end
    helper_pipe = helper_pipe && slot_ok == '1;


    // Reads in flight belong to a waiting context, once each
    for (int unsigned index = 0; index < Contexts; index++) begin
      logic queued;
      queued = alp_tag_engine.mem_valid_q &&
          alp_tag_engine.mem_req_q.src[MemSrcIdWidth-2:0] == index;
      helper_pipe = helper_pipe && alp_tag_engine.mem_req_q.src[MemSrcIdWidth-1] &&
          (!alp_tag_engine_fv.owed_q[index] || alp_tag_engine.step_q[index] == STEP_WAIT) &&
          (!queued || (alp_tag_engine.step_q[index] == STEP_WAIT &&
           !alp_tag_engine_fv.owed_q[index])) &&
          (alp_tag_engine.step_q[index] != STEP_WAIT || queued ||
           alp_tag_engine_fv.owed_q[index]);
    end
  end

  // Valid cache entries hold table data, and old ones lie outside the watched range
  always_comb begin
    helper_cache = $countones(alp_tag_engine.u_cache.hit_q) <= 1 &&
        (alp_tag_engine.u_cache.hit_q & ~alp_tag_engine.u_cache.valid_q) == '0;
    for (int unsigned first = 0; first < Entries; first++) begin
      for (int unsigned second = first + 1; second < Entries; second++) begin
        helper_cache = helper_cache && !(alp_tag_engine.u_cache.valid_q[first] &&
            alp_tag_engine.u_cache.valid_q[second] &&
            alp_tag_engine.u_cache.key_q[first] == alp_tag_engine.u_cache.key_q[second]);
      end
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      helper_cache = helper_cache && (!alp_tag_engine.u_cache.valid_q[entry] ||
          cache_q[Data][entry]) && (!tracking_q || !alp_tag_engine.u_cache.valid_q[entry] ||
          !cache_q[Old][entry] || !region_touched(alp_tag_engine.u_cache.key_q[entry].region,
                                                  watched_q.hpa_first, watched_q.hpa_last));
      if (alp_tag_engine.u_cache.hit_q[entry] && alp_tag_engine.p2_valid_q) begin
        helper_cache = helper_cache && alp_tag_engine.u_cache.key_q[entry].region ==
            region_of(alp_tag_engine.item_q[alp_tag_engine.p2_index_q].fill.entry.ppn);
      end
    end
  end

  // Old table data in a context belongs to a region the watched operation does not touch
  logic [Contexts-1:0] context_old;
  logic [Contexts-1:0] context_sized;
  logic [Contexts-1:0] context_layers;
  logic [Contexts-1:0] context_apart;

  always_comb begin
    for (int unsigned index = 0; index < Contexts; index++) begin
      tag_step_e step;
      step = alp_tag_engine.step_q[index];
      context_old[index] = (step == STEP_DONE && attr_q[Old][index]) ||
          (step == STEP_FILL && data_q[Old][index]) ||
          (alp_tag_engine.desc_q[index] && addr_q[Old][index] &&
           (step == STEP_LOOKUP || step == STEP_READ ||
            (step == STEP_WAIT && !alp_tag_engine.discard_q[index]))) ||
          (step == STEP_WAIT && !alp_tag_engine.discard_q[index] && read_q[Old][index]);
      context_sized[index] = !attr_q[Data][index] || alp_tag_engine.size_q[index] <= SIZE_2M;
      context_layers[index] = (!attr_q[Old][index] || attr_q[Data][index]) &&
          (step != STEP_FILL || data_q[Data][index]);
      context_apart[index] = !tracking_q || step == STEP_FREE || !context_old[index] ||
          !touched(alp_tag_engine.item_q[index].fill.entry.ppn);
    end
    helper_contexts = &{context_sized, context_layers, context_apart};

    // Only an operation past its first cycle stamps items one ahead of the counter
    for (int unsigned index = 0; index < Contexts; index++) begin
      helper_contexts = helper_contexts && (alp_tag_engine.step_q[index] == STEP_FREE ||
          alp_tag_engine.item_q[index].fill.epoch != now || ahead_allowed);
    end
  end

  // Held items stay inside the modulo window, as the design relies on
  logic held_in_window;

  always_comb begin
    held_in_window = 1'b1;
    for (int unsigned index = 0; index < Contexts; index++) begin
      held_in_window = held_in_window && (alp_tag_engine.step_q[index] == STEP_FREE ||
          epoch_t'(now - alp_tag_engine.item_q[index].fill.epoch) <= epoch_t'(127));
    end
    for (int unsigned slot = 0; slot < BypassDepth; slot++) begin
      held_in_window = held_in_window &&
          (!queued_slot(slot) ||
           epoch_t'(now - alp_tag_engine.u_out.slots_q[slot].fill.epoch) <= epoch_t'(127));
    end
  end

  // An old fill at the output lies outside the range or is older than the operation
  logic out_overlaps;
  assign out_overlaps = range_overlaps(
      fill_i.fill.entry.ppn, fill_i.fill.entry.size, watched_q.hpa_first, watched_q.hpa_last
  );
  assign helper_out = !fill_valid_i || (fill_i.fill.epoch != now || ahead_allowed) &&
      (!out_q[Old] || out_q[Data]) &&
      (!out_q[Data] || fill_i.fill.fault.kind != FAULT_NONE || fill_i.fill.entry.size <= SIZE_2M) &&
      (!tracking_q || !out_q[Old] || fill_i.fill.fault.kind != FAULT_NONE || !out_overlaps ||
       (now - fill_i.fill.epoch) > (now - watched_q.epoch));

  assume_held_in_window :
  assume property (@(posedge clk_i) !rst_ni || held_in_window);
  helper_tag_pipe :
  assert property (@(posedge clk_i) !rst_ni || helper_pipe);
  helper_tag_cache :
  assert property (@(posedge clk_i) !rst_ni || helper_cache);
  helper_tag_contexts :
  assert property (@(posedge clk_i) !rst_ni || helper_contexts);
  helper_tag_out :
  assert property (@(posedge clk_i) !rst_ni || helper_out);
`endif

`ifdef FORMAL
  tag_stale_not_delivered :
  assert property (@(posedge clk_i) !rst_ni || !stale_delivered);
`else
  // A fill with attributes read before an acknowledged tag-policy operation that covers it
  // carries an epoch before that operation, so every receipt check drops it
  alp_tag_stale_not_delivered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stale_delivered);
`endif

endmodule
