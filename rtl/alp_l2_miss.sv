// L2 miss entries, parked misses and walk requests
module alp_l2_miss
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter slice_id_t SliceId = '0,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    localparam int unsigned Entries = Cfg.SliceMissEntries,
    localparam int unsigned NumCores = Cfg.NumCores
) (
    input logic clk_i,
    input logic rst_ni,
    input logic shared_ids_i,

    // Compare in S3
    input  lookup_key_t                s3_key_i,
    input  logic                       s3_store_i,
    input  store_class_t               s3_class_i,
    output logic         [Entries-1:0] s3_match_o,

    // Merge, allocate or park in S4
    input logic                           s4_valid_i,
    input miss_req_t                      s4_req_i,
    input logic      [       Entries-1:0] s4_match_i,
    input logic                           s4_same_as_last_i,
    input logic                           s4_retry_i,
    input logic      [ParkCountWidth-1:0] retries_in_flight_i,

    // Parked misses back to S1
    output logic                           park_valid_o,
    output miss_req_t                      park_req_o,
    input  logic                           park_pop_i,
    output logic      [ParkCountWidth-1:0] park_count_o,

    // Entries for the walk fill
    output logic           entry_valid_o [Entries],
    output lookup_key_t    entry_key_o   [Entries],
    output l1_miss_mask_t  waiters_o     [Entries][NumCores],
    input  logic           close_i,
    input  slice_miss_id_t close_index_i,
    input  logic           rewalk_i,
    input  slice_miss_id_t rewalk_index_i,
    input  logic           free_i,
    input  slice_miss_id_t free_index_i,

    // Walk request
    output logic      walk_valid_o,
    output walk_req_t walk_o,
    input  logic      walk_ready_i,
    input  epoch_t    epoch_i
);

  localparam int unsigned EntryCountWidth = $clog2(Entries + 1);
  localparam int unsigned ParkIndexWidth = $clog2(ParkEntries);

  typedef logic [EntryCountWidth-1:0] entry_count_t;
  typedef logic [ParkCountWidth-1:0] park_count_t;
  typedef logic [ParkIndexWidth-1:0] park_index_t;

  if (Entries > (1 << SliceMissIdWidth)) begin : gen_shape_check
    $error("alp_l2_miss holds at most %0d entries", 1 << SliceMissIdWidth);
  end

  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] open_q;
  logic [Entries-1:0] pending_q;
  logic [Entries-1:0] store_q;
  miss_req_t req_q[Entries];
  l1_miss_mask_t waiters_q[Entries][NumCores];

  logic last_alloc_q;
  slice_miss_id_t last_index_q;

  // Parked ring, oldest at the head
  miss_req_t park_q[ParkEntries];
  park_index_t park_head_q;
  park_index_t park_tail_q;
  park_count_t park_count_q;

  logic walk_valid_q;
  slice_miss_id_t walk_index_q;
  epoch_t walk_epoch_q;

  // Form each entry's key and store class from its stored miss
  lookup_key_t key[Entries];
  store_class_t class_bits[Entries];

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_key
    assign key[entry] = key_of(req_q[entry].core, req_q[entry].vpn, req_q[entry].ctx);
    assign class_bits[entry] = alp_store_class(req_q[entry].ctx);
  end

  // Compare against open entries, a store only against store walks that serve it
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_compare
    logic key_match;
    logic store_match;
    assign key_match = same_key(key[entry], s3_key_i, shared_ids_i);
    assign store_match = store_q[entry] && alp_store_walk_serves(class_bits[entry], s3_class_i);
    assign s3_match_o[entry] = valid_q[entry] && open_q[entry] && key_match &&
        (!s3_store_i || store_match);
  end

  // Count free entries
  entry_count_t free_count;
  logic free_found;
  slice_miss_id_t free_index;

  always_comb begin
    free_count = '0;
    free_found = 1'b0;
    free_index = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (!valid_q[entry]) begin
        free_count = free_count + 1'b1;
        if (!free_found) free_index = slice_miss_id_t'(entry);
        free_found = 1'b1;
      end
    end
  end

  // Decide the S4 miss
  logic merge;
  slice_miss_id_t merge_index;
  logic alloc;
  logic park;
  logic can_alloc;
  park_count_t reserved;

  assign reserved  = park_count_q + retries_in_flight_i;
  assign can_alloc = free_found && (s4_retry_i || reserved == '0);

  always_comb begin
    merge = 1'b0;
    merge_index = '0;
    if (s4_same_as_last_i && last_alloc_q) begin
      merge = 1'b1;
      merge_index = last_index_q;
    end else begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (s4_match_i[entry] && !merge) begin
          merge = 1'b1;
          merge_index = slice_miss_id_t'(entry);
        end
      end
    end
    merge = merge && s4_valid_i;
    alloc = s4_valid_i && !merge && can_alloc;
    park  = s4_valid_i && !merge && !can_alloc;
  end

  // Walk register, loaded from a pending entry or straight from S4
  logic walk_free;
  logic pending_found;
  slice_miss_id_t pending_index;
  logic load_pending;
  logic load_s4;

  // Take pending entries round robin after the last one loaded. A lowest-first pick let entries
  // that freed and allocated again pass a pending entry for as long as the walk side refused.
  logic [Entries-1:0] pending_after;
  logic [Entries-1:0] pending_pick_from;

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      pending_after[entry] = pending_q[entry] && entry > int'(walk_index_q);
    end
    pending_pick_from = (pending_after != '0) ? pending_after : pending_q;
  end

  always_comb begin
    pending_found = 1'b0;
    pending_index = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (pending_pick_from[entry] && !pending_found) begin
        pending_found = 1'b1;
        pending_index = slice_miss_id_t'(entry);
      end
    end
  end

  assign walk_free = !walk_valid_q || walk_ready_i;
  assign load_pending = walk_free && pending_found;
  assign load_s4 = walk_free && !pending_found && alloc;

  // A walk needs neither the miss id nor the walk-required flag
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic walk_req_t walk_of(miss_req_t req, slice_miss_id_t index, epoch_t epoch);
    walk_req_t walk;
    walk.slice = SliceId;
    walk.miss_id = index;
    walk.core = req.core;
    walk.vpn = req.vpn;
    walk.access = req.access;
    walk.hlvx = req.hlvx;
    walk.ctx = req.ctx;
    walk.epoch = epoch;
    return walk;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Update entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      open_q <= '0;
      pending_q <= '0;
      store_q <= '0;
      last_alloc_q <= 1'b0;
      last_index_q <= '0;
    end else begin
      if (alloc) begin
        valid_q[free_index] <= 1'b1;
        open_q[free_index] <= 1'b1;
        pending_q[free_index] <= !load_s4;
        store_q[free_index] <= access_writes(s4_req_i.access);
      end
      if (load_pending) pending_q[pending_index] <= 1'b0;
      if (rewalk_i) pending_q[rewalk_index_i] <= 1'b1;
      if (close_i) open_q[close_index_i] <= 1'b0;
      if (free_i) valid_q[free_index_i] <= 1'b0;
      last_alloc_q <= alloc;
      last_index_q <= free_index;
    end
  end

  // Capture entry contents
  always_ff @(posedge clk_i) begin
    if (alloc) begin
      req_q[free_index] <= s4_req_i;
    end
  end

  // Link index of the S4 miss
  localparam int unsigned CoreIndexWidth = NumCores > 1 ? $clog2(NumCores) : 1;
  logic [CoreIndexWidth-1:0] s4_core;
  assign s4_core = CoreIndexWidth'(s4_req_i.core);

  // Set waiter masks
  // Write each entry under one enable so that synthesis can gate its clock.
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_waiters
    logic alloc_here;
    logic merge_here;
    l1_miss_mask_t next_mask[NumCores];

    assign alloc_here = alloc && free_index == slice_miss_id_t'(entry);
    assign merge_here = merge && merge_index == slice_miss_id_t'(entry);

    always_comb begin
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (alloc_here) begin
          next_mask[core] = (core_id_t'(core) == s4_req_i.core) ?
              l1_miss_mask_t'(1) << s4_req_i.miss_id : '0;
        end else begin
          next_mask[core] = waiters_q[entry][core];
        end
        if (merge_here && s4_core == CoreIndexWidth'(core)) begin
          next_mask[core] = next_mask[core] | (l1_miss_mask_t'(1) << s4_req_i.miss_id);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned core = 0; core < NumCores; core++) waiters_q[entry][core] <= '0;
      end else if (alloc_here || merge_here) begin
        for (int unsigned core = 0; core < NumCores; core++) begin
          waiters_q[entry][core] <= next_mask[core];
        end
      end
    end
  end

  // Retry the head only while an entry is free for it, so that a retry never parks again. A
  // new miss takes no entry while a miss is parked or retried, which keeps entries in pop order.
  logic park_retry;
  assign park_retry = park_count_q != '0 && 32'(free_count) > 32'(retries_in_flight_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_head_q  <= '0;
      park_tail_q  <= '0;
      park_count_q <= '0;
    end else begin
      if (park) park_tail_q <= park_tail_q + 1'b1;
      if (park_pop_i) park_head_q <= park_head_q + 1'b1;
      park_count_q <= park_count_q + park_count_t'(park) - park_count_t'(park_pop_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (park) park_q[park_tail_q] <= s4_req_i;
  end

  assign park_valid_o = park_retry;
  assign park_req_o   = park_q[park_head_q];
  assign park_count_o = park_count_q;

  // Hold the walk request as an entry index, the entry keeping the miss meanwhile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_valid_q <= 1'b0;
      walk_index_q <= '0;
    end else if (walk_free) begin
      walk_valid_q <= load_pending || load_s4;
      if (load_pending) walk_index_q <= pending_index;
      else if (load_s4) walk_index_q <= free_index;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_pending || load_s4) walk_epoch_q <= epoch_i;
  end

  assign walk_valid_o = walk_valid_q;
  assign walk_o = walk_of(req_q[walk_index_q], walk_index_q, walk_epoch_q);

  // Expose entries to the walk fill
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry_out
    assign entry_valid_o[entry] = valid_q[entry];
    assign entry_key_o[entry]   = key[entry];
    for (genvar core = 0; core < NumCores; core++) begin : gen_core
      assign waiters_o[entry][core] = waiters_q[entry][core];
    end
  end

`ifndef SYNTHESIS
  for (genvar first = 0; first < Entries; first++) begin : gen_unique
    for (genvar second = first + 1; second < Entries; second++) begin : gen_pair
      logic both_open;
      logic same_page;
      logic first_serves;
      logic second_serves;
      logic same;
      assign both_open = valid_q[first] && open_q[first] && valid_q[second] && open_q[second];
      assign same_page = same_key(key[first], key[second], shared_ids_i);
      assign first_serves = alp_store_walk_serves(class_bits[first], class_bits[second]);
      assign second_serves = alp_store_walk_serves(class_bits[second], class_bits[first]);
      assign same = same_page && store_q[first] == store_q[second] &&
          (!store_q[first] || (first_serves && second_serves));

      alp_l2_miss_open_unique :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(both_open && same));
    end
  end

  alp_l2_miss_merge_new_waiter :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge |-> valid_q[merge_index] && !waiters_q[merge_index][s4_core][s4_req_i.miss_id]);

  logic merge_store;
  logic merge_serves;
  assign merge_store = merge && access_writes(s4_req_i.access);
  assign merge_serves = alp_store_walk_serves(
      class_bits[merge_index], alp_store_class(s4_req_i.ctx)
  );

  alp_l2_miss_merge_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge_store && !(s4_same_as_last_i && last_alloc_q) |-> store_q[merge_index] && merge_serves);

  alp_l2_miss_merge_not_freed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      merge && free_i |-> merge_index != free_index_i);

  alp_l2_miss_close_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      close_i |-> valid_q[close_index_i] && open_q[close_index_i]);

  alp_l2_miss_free_closed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_i |-> valid_q[free_index_i] && !open_q[free_index_i] && !pending_q[free_index_i]);

  alp_l2_miss_rewalk_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rewalk_i |-> valid_q[rewalk_index_i] && open_q[rewalk_index_i] && !pending_q[rewalk_index_i]);

  // Every retry finds its entry held, so it merges or allocates
  alp_l2_miss_retry_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_count) >= 32'(retries_in_flight_i));

  alp_l2_miss_retry_placed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s4_valid_i && s4_retry_i |-> !park);

  alp_l2_miss_park_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(park_count_q) + 32'(park) <= ParkEntries && !(park_pop_i && park_count_q == '0));

  logic walk_held;
  assign walk_held = walk_valid_o && !walk_ready_i;

  alp_l2_miss_walk_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_held |=> walk_valid_o);

  alp_l2_miss_walk_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) walk_held |=> $stable(walk_o));

  alp_l2_miss_walk_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_valid_o |-> valid_q[walk_o.miss_id] && open_q[walk_o.miss_id]);

  // Count the loads of other entries while each entry is pending
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_pending_wait
    int unsigned passed_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q <= 0;
      end else if (!pending_q[entry] || (load_pending && pending_index == slice_miss_id_t'(entry))) begin
        passed_q <= 0;
      end else if (load_pending) begin
        passed_q <= passed_q + 1;
      end
    end

    alp_l2_miss_pending_fair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_q <= Entries - 1);
  end
`endif

endmodule
