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
          else data_next[layer][index] = read_q[layer][index];
        end else if (alp_tag_engine.resolve_live && alp_tag_engine.p2_index_q == index) begin
          // The resolved word gives the attributes or the descriptor pointer
          if (alp_tag_engine.p2_outside_q) begin
            attr_next[layer][index] = 1'b0;
          end else if (!from_word) begin
            attr_next[layer][index] = 1'b0;
            if (!p2_desc) addr_next[layer][index] = 1'b0;
          end else begin
            attr_next[layer][index] = word[layer];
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
  tag_stale_not_delivered :
  assert property (@(posedge clk_i) !rst_ni || !stale_delivered);
`else
  // A fill with attributes read before an acknowledged tag-policy operation that covers it
  // carries an epoch before that operation, so every receipt check drops it
  alp_tag_stale_not_delivered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stale_delivered);
`endif

endmodule
