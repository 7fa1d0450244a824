// L2 slice fill properties
module alp_l2_slice_props
  import alp_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter int unsigned FillBound = 4096,
    parameter int unsigned EntryBound = 4096,
    parameter int unsigned RetryBound = 4096,
    parameter int unsigned LinkBound = 4096,
    parameter int unsigned HeadBound = 4096,
    localparam int unsigned NumCores = Cfg.NumCores,
    localparam int unsigned Entries = Cfg.SliceMissEntries,
    localparam int unsigned CoreWidth = NumCores > 1 ? $clog2(NumCores) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Request-link buffers and fill links
    input logic      req_valid_i [NumCores],
    input miss_req_t req_i       [NumCores],
    input logic      req_pop_i   [NumCores],
    input logic      fill_valid_i[NumCores],
    input l1_fill_t  fill_i      [NumCores],
    input logic      fill_ready_i[NumCores],

    // Walk results taken
    input logic      result_take_i,
    input walk_rsp_t result_i,

    // S4 decision of the miss entries
    input logic           shared_ids_i,
    input miss_req_t      s4_req_i,
    input logic           join_i,
    input slice_miss_id_t join_index_i,
    input logic           alloc_i,
    input slice_miss_id_t alloc_index_i,
    input logic           free_i,
    input slice_miss_id_t free_index_i,

    // Parked queue and invalidation channel
    input logic         [                      Entries-1:0] entry_valid_i,
    input logic                                             s4_retry_i,
    input logic                                             park_valid_i,
    input logic                                             park_pop_i,
    input logic         [alp_l2_pkg::ParkCountWidth-1:0] park_count_i,
    input logic                                             park_i,
    input miss_req_t                                        park_req_i,
    input logic         [alp_l2_pkg::ParkCountWidth-1:0] retries_i,
    input logic                                             inv_valid_i,

    // Walk register loads and re-walks
    input logic           load_s4_i,
    input logic           load_pending_i,
    input slice_miss_id_t pending_index_i,
    input logic           rewalk_i,
    input slice_miss_id_t rewalk_index_i,

    // Misses followed by the proofs, any values held from reset
    input logic        [CoreWidth-1:0] watch_core_i,
    input l1_miss_id_t                 watch_miss_i,
    input logic        [CoreWidth-1:0] pair_core_i,
    input l1_miss_id_t                 pair_miss_i
);

  localparam int unsigned AgeWidth = $clog2(FillBound + 1);

  typedef logic [AgeWidth-1:0] age_t;

  // Fill contents that every waiter of one walk must see alike. The epoch is left out
  // because the slice refreshes it while the fill waits.
  function automatic fill_t translation_of(fill_t fill);
    fill_t translation;
    translation = fill;
    translation.epoch = '0;
    return translation;
  endfunction

  // A translation must cover the page and context of the miss, a fault carries no entry
  function automatic logic own_page(fill_t fill, alp_l2_pkg::lookup_key_t key, logic shared_ids);
    return fill.fault.kind != FAULT_NONE ||
        alp_l2_pkg::entry_hits(fill.entry, key, 1'b0, shared_ids);
  endfunction

  // A store is answered from a fill that faults, carries a store fault, refuses the store or
  // has D set in every stage of its regime. The permission check follows the core front end.
  function automatic logic store_ready(fill_t fill, xlate_ctx_t ctx);
    logic has_vs;
    logic has_g;
    logic vs_sum;
    logic user_ok;
    logic allowed;
    has_vs = fill.entry.regime inside {REGIME_SINGLE, REGIME_TWO};
    has_g = fill.entry.regime inside {REGIME_TWO, REGIME_GONLY};
    vs_sum = fill.entry.regime == REGIME_TWO ? ctx.vs_sum : ctx.sum;
    user_ok = ctx.priv == PRIV_U ? fill.entry.vs_perm.u : (!fill.entry.vs_perm.u || vs_sum);
    allowed = (!has_vs || (user_ok && fill.entry.vs_perm.w && fill.entry.vs_perm.r)) &&
        (!has_g || (fill.entry.g_perm.w && fill.entry.g_perm.r));
    return fill.fault.kind != FAULT_NONE || fill.store_fault.kind != FAULT_NONE || !allowed ||
        !alp_l2_pkg::store_needs_walk(
        fill.entry
    );
  endfunction

  logic taken [NumCores];
  logic filled[NumCores];

  for (genvar core = 0; core < NumCores; core++) begin : gen_links
    assign taken[core]  = req_valid_i[core] && req_pop_i[core];
    assign filled[core] = fill_valid_i[core] && fill_ready_i[core];
  end

  // Last walk result of each miss entry since its allocation
  logic  [Entries-1:0] record_valid_q;
  fill_t [Entries-1:0] record_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_valid_q <= '0;
    end else begin
      if (alloc_i) record_valid_q[alloc_index_i] <= 1'b0;
      if (result_take_i) record_valid_q[result_i.miss_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result_take_i) record_q[result_i.miss_id] <= translation_of(result_i.fill);
  end

`ifdef FORMAL
  localparam int unsigned Watched = 2;

  logic        [CoreWidth-1:0] watched_core[Watched];
  l1_miss_id_t                 watched_miss[Watched];

  assign watched_core[0] = watch_core_i;
  assign watched_miss[0] = watch_miss_i;
  assign watched_core[1] = pair_core_i;
  assign watched_miss[1] = pair_miss_i;

  // Locate the watched misses on the links and in S4
  logic  watched_taken [Watched];
  logic  watched_filled[Watched];
  fill_t watched_fill  [Watched];
  logic  watched_join  [Watched];

  always_comb begin
    for (int unsigned watch = 0; watch < Watched; watch++) begin
      watched_taken[watch]  = 1'b0;
      watched_filled[watch] = 1'b0;
      watched_fill[watch]   = '0;
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (CoreWidth'(core) == watched_core[watch]) begin
          watched_taken[watch]  = taken[core] && req_i[core].miss_id == watched_miss[watch];
          watched_filled[watch] = filled[core] && fill_i[core].waiters[watched_miss[watch]];
          watched_fill[watch]   = translation_of(fill_i[core].fill);
        end
      end
      watched_join[watch] = join_i && s4_req_i.core == core_id_t'(watched_core[watch]) &&
          s4_req_i.miss_id == watched_miss[watch];
    end
  end

  // Follow each watched miss from its pop to its fill
  logic                                  watch_pending_q [Watched];
  age_t                                  watch_age_q     [Watched];
  logic                                  joined_q        [Watched];
  logic                                  sealed_q        [Watched];
  slice_miss_id_t                        joined_index_q  [Watched];
  alp_l2_pkg::lookup_key_t [Watched-1:0] joined_key_q;
  logic                                  expect_valid_q  [Watched];
  fill_t                   [Watched-1:0] expect_q;
  logic                                  received_valid_q[Watched];
  fill_t                   [Watched-1:0] received_q;
  logic                                  together_q;
  logic                                  watch_store_q   [Watched];
  xlate_ctx_t              [Watched-1:0] watch_ctx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      together_q <= 1'b0;
      for (int unsigned watch = 0; watch < Watched; watch++) begin
        watch_store_q[watch] <= 1'b0;
        watch_pending_q[watch] <= 1'b0;
        watch_age_q[watch] <= '0;
        joined_q[watch] <= 1'b0;
        sealed_q[watch] <= 1'b0;
        joined_index_q[watch] <= '0;
        expect_valid_q[watch] <= 1'b0;
        received_valid_q[watch] <= 1'b0;
      end
    end else begin
      for (int unsigned watch = 0; watch < Watched; watch++) begin
        int unsigned other;
        other = 1 - watch;

        if (watch_pending_q[watch] && watch_age_q[watch] != age_t'(FillBound)) begin
          watch_age_q[watch] <= watch_age_q[watch] + 1'b1;
        end

        // Track the result of the joined entry until it is allocated again
        if (joined_q[watch] && alloc_i && alloc_index_i == joined_index_q[watch]) begin
          sealed_q[watch] <= 1'b1;
        end
        if (joined_q[watch] && !sealed_q[watch] && result_take_i &&
            result_i.miss_id == joined_index_q[watch]) begin
          expect_valid_q[watch] <= 1'b1;
          expect_q[watch] <= translation_of(result_i.fill);
        end

        // Join an entry, with the result it already holds
        if (watched_join[watch]) begin
          joined_q[watch] <= 1'b1;
          sealed_q[watch] <= 1'b0;
          joined_index_q[watch] <= join_index_i;
          joined_key_q[watch] <= alp_l2_pkg::key_of(s4_req_i.core, s4_req_i.vpn, s4_req_i.ctx);
          if (result_take_i && result_i.miss_id == join_index_i) begin
            expect_valid_q[watch] <= 1'b1;
            expect_q[watch] <= translation_of(result_i.fill);
          end else begin
            expect_valid_q[watch] <= record_valid_q[join_index_i] && !alloc_i;
            expect_q[watch] <= record_q[join_index_i];
          end
          if (joined_q[other] && !sealed_q[other] && joined_index_q[other] == join_index_i &&
              !alloc_i) begin
            together_q <= 1'b1;
          end
        end

        if (watched_filled[watch]) begin
          watch_pending_q[watch] <= 1'b0;
          joined_q[watch] <= 1'b0;
          received_valid_q[watch] <= 1'b1;
          received_q[watch] <= watched_fill[watch];
        end

        if (watched_taken[watch]) begin
          watch_store_q[watch] <= alp_l2_pkg::access_writes(req_i[watched_core[watch]].access);
          watch_ctx_q[watch] <= req_i[watched_core[watch]].ctx;
          watch_pending_q[watch] <= 1'b1;
          watch_age_q[watch] <= '0;
          joined_q[watch] <= 1'b0;
          received_valid_q[watch] <= 1'b0;
          together_q <= 1'b0;
        end
      end
    end
  end

  // Merged misses both see the fill of the walk they waited on
  logic same_walk [Watched];
  logic same_fill;

  always_comb begin
    for (int unsigned watch = 0; watch < Watched; watch++) begin
      same_walk[watch] = !watched_filled[watch] || !joined_q[watch] ||
          (expect_valid_q[watch] && watched_fill[watch] == expect_q[watch] &&
           own_page(watched_fill[watch], joined_key_q[watch], shared_ids_i));
    end
    same_fill = !together_q ||
        (watched_filled[0] && watched_filled[1] ? watched_fill[0] == watched_fill[1] :
         watched_filled[0] && received_valid_q[1] ? watched_fill[0] == received_q[1] :
         watched_filled[1] && received_valid_q[0] ? watched_fill[1] == received_q[0] : 1'b1);
  end

  // One-expression forms for the property checker
  fill_expected :
  assert property (@(posedge clk_i) !rst_ni || !watched_filled[0] || watch_pending_q[0]);
  pair_fill_expected :
  assert property (@(posedge clk_i) !rst_ni || !watched_filled[1] || watch_pending_q[1]);
  merge_same_walk :
  assert property (@(posedge clk_i) !rst_ni || same_walk[0]);
  pair_merge_same_walk :
  assert property (@(posedge clk_i) !rst_ni || same_walk[1]);
  merge_same_fill :
  assert property (@(posedge clk_i) !rst_ni || same_fill);
  store_fill_dirty :
  assert property (@(posedge clk_i)
      !rst_ni || !watched_filled[0] || !watch_store_q[0] ||
      store_ready(
      watched_fill[0], watch_ctx_q[0]
  ));
  fill_in_time :
  assert property (@(posedge clk_i)
      !rst_ni || !watch_pending_q[0] || watch_age_q[0] < age_t'(FillBound));
`else
  logic unused_watch;
  assign unused_watch = ^{watch_core_i, watch_miss_i, pair_core_i, pair_miss_i};

  // Miss entry generations, so that waiters of one walk can be grouped
  typedef logic [3:0] generation_t;

  generation_t generation_q      [Entries];
  logic        group_valid_q     [Entries];
  generation_t group_generation_q[Entries];
  fill_t       group_fill_q      [Entries];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        generation_q[entry] <= '0;
      end
    end else if (alloc_i) begin
      generation_q[alloc_index_i] <= generation_q[alloc_index_i] + 1'b1;
    end
  end

  // Joined entry and expected fill of every miss
  logic                    joined_q           [NumCores][L1MissMaskWidth];
  logic                    sealed_q           [NumCores][L1MissMaskWidth];
  slice_miss_id_t          joined_index_q     [NumCores][L1MissMaskWidth];
  generation_t             joined_generation_q[NumCores][L1MissMaskWidth];
  alp_l2_pkg::lookup_key_t joined_key_q       [NumCores][L1MissMaskWidth];
  logic                    expect_valid_q     [NumCores][L1MissMaskWidth];
  fill_t                   expect_q           [NumCores][L1MissMaskWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned core = 0; core < NumCores; core++) begin
        for (int unsigned miss = 0; miss < L1MissMaskWidth; miss++) begin
          joined_q[core][miss] <= 1'b0;
          sealed_q[core][miss] <= 1'b0;
          expect_valid_q[core][miss] <= 1'b0;
        end
      end
      for (int unsigned entry = 0; entry < Entries; entry++) group_valid_q[entry] <= 1'b0;
    end else begin
      if (alloc_i) group_valid_q[alloc_index_i] <= 1'b0;

      for (int unsigned core = 0; core < NumCores; core++) begin
        for (int unsigned miss = 0; miss < L1MissMaskWidth; miss++) begin
          logic join_here;
          logic filled_here;
          slice_miss_id_t index;
          join_here = join_i && s4_req_i.core == core_id_t'(core) &&
              s4_req_i.miss_id == l1_miss_id_t'(miss);
          filled_here = filled[core] && fill_i[core].waiters[miss];
          index = joined_index_q[core][miss];

          // Track the result of the joined entry until it is allocated again
          if (joined_q[core][miss] && alloc_i && alloc_index_i == index) begin
            sealed_q[core][miss] <= 1'b1;
          end
          if (joined_q[core][miss] && !sealed_q[core][miss] && result_take_i &&
              result_i.miss_id == index) begin
            expect_valid_q[core][miss] <= 1'b1;
            expect_q[core][miss] <= translation_of(result_i.fill);
          end

          // Join an entry, with the result it already holds
          if (join_here) begin
            joined_q[core][miss] <= 1'b1;
            sealed_q[core][miss] <= 1'b0;
            joined_index_q[core][miss] <= join_index_i;
            joined_key_q[core][miss] <= alp_l2_pkg::key_of(
                s4_req_i.core, s4_req_i.vpn, s4_req_i.ctx
            );
            joined_generation_q[core][miss] <= generation_q[join_index_i] + generation_t'(alloc_i);
            if (result_take_i && result_i.miss_id == join_index_i) begin
              expect_valid_q[core][miss] <= 1'b1;
              expect_q[core][miss] <= translation_of(result_i.fill);
            end else begin
              expect_valid_q[core][miss] <= record_valid_q[join_index_i] && !alloc_i;
              expect_q[core][miss] <= record_q[join_index_i];
            end
          end

          // Keep the first fill of each entry generation
          if (filled_here && joined_q[core][miss] && !(alloc_i && alloc_index_i == index)) begin
            group_valid_q[index] <= 1'b1;
            group_generation_q[index] <= joined_generation_q[core][miss];
            group_fill_q[index] <= translation_of(fill_i[core].fill);
          end

          if (filled_here || (taken[core] && req_i[core].miss_id == l1_miss_id_t'(miss))) begin
            joined_q[core][miss] <= 1'b0;
          end
        end
      end
    end
  end

  for (genvar core = 0; core < NumCores; core++) begin : gen_checks
    // Misses popped and not yet filled, and which of them are stores
    l1_miss_mask_t owed_q;
    l1_miss_mask_t store_q;
    xlate_ctx_t    ctx_q   [L1MissMaskWidth];
    logic          ready   [L1MissMaskWidth];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q  <= '0;
        store_q <= '0;
      end else begin
        owed_q <= (owed_q & ~(filled[core] ? fill_i[core].waiters : '0)) |
            (taken[core] ? l1_miss_mask_t'(1) << req_i[core].miss_id : '0);
        if (taken[core]) begin
          store_q[req_i[core].miss_id] <= alp_l2_pkg::access_writes(req_i[core].access);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (taken[core]) ctx_q[req_i[core].miss_id] <= req_i[core].ctx;
    end

    // A fill that names a store miss lets the store finish
    always_comb begin
      for (int unsigned miss = 0; miss < L1MissMaskWidth; miss++) begin
        ready[miss] = !(fill_i[core].waiters[miss] && owed_q[miss] && store_q[miss]) ||
            store_ready(fill_i[core].fill, ctx_q[miss]);
      end
    end

    alp_l2_slice_store_dirty :
    assert property (@(posedge clk_i) disable iff (!rst_ni) filled[core] |-> ready.and());

    // A fill names only misses that are owed one
    alp_l2_slice_fill_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        filled[core] |-> (fill_i[core].waiters & ~owed_q) == '0);

    // Every popped miss is filled within the bound
    property filled_in_time;
      l1_miss_id_t miss;
      (taken[core],
      miss = req_i[core].miss_id
      ) |-> ##[1:FillBound] filled[core] && fill_i[core].waiters[miss];
    endproperty
    alp_l2_slice_fill_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) filled_in_time);

    for (genvar miss = 0; miss < L1MissMaskWidth; miss++) begin : gen_miss
      logic filled_joined;
      logic grouped;
      slice_miss_id_t index;
      assign filled_joined = filled[core] && fill_i[core].waiters[miss] && joined_q[core][miss];
      assign index = joined_index_q[core][miss];
      assign grouped = filled_joined && group_valid_q[index] &&
          group_generation_q[index] == joined_generation_q[core][miss];

      // A merged miss is filled with the result of the walk of its entry
      alp_l2_slice_merge_same_walk :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          filled_joined |-> expect_valid_q[core][miss] &&
          translation_of(
          fill_i[core].fill
      ) == expect_q[core][miss] && own_page(
          fill_i[core].fill, joined_key_q[core][miss], shared_ids_i
      ));

      // Every waiter of one entry generation receives the same fill
      alp_l2_slice_merge_same_fill :
      assert property (@(posedge clk_i) disable iff (!rst_ni) grouped |-> translation_of(
          fill_i[core].fill
      ) == group_fill_q[index]);
    end
  end

  // A parked miss offered for retry is popped within the bound
  logic retry_waiting;
  assign retry_waiting = park_valid_i && !park_pop_i;

  alp_l2_slice_retry_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      retry_waiting |-> ##[1:RetryBound-1] !retry_waiting);

  // Every retry in flight has a free entry held for it
  int unsigned free_entries;
  assign free_entries = Entries - $countones(entry_valid_i);

  alp_l2_slice_retry_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_entries >= 32'(retries_i));

  // A new miss takes an entry only while no miss is parked or retried
  alp_l2_slice_park_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_i && !s4_retry_i |-> park_count_i == '0 && retries_i == '0);

  // The head of the parked queue is retried within the bound
  logic [15:0] head_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) head_wait_q <= '0;
    else if (park_count_i == '0 || park_pop_i) head_wait_q <= '0;
    else if (head_wait_q != '1) head_wait_q <= head_wait_q + 1'b1;
  end

  alp_l2_slice_head_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      park_count_i != '0 |-> 32'(head_wait_q) < HeadBound);

  // No miss popped after a parked miss takes an entry before it
  logic [31:0] pop_count_q;
  logic [31:0] pop_stamp_q[NumCores][L1MissMaskWidth];
  logic        parked_q   [NumCores][L1MissMaskWidth];
  logic [31:0] alloc_stamp;
  logic        passed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_count_q <= '0;
      for (int unsigned core = 0; core < NumCores; core++) begin
        for (int unsigned miss = 0; miss < L1MissMaskWidth; miss++) parked_q[core][miss] <= 1'b0;
      end
    end else begin
      for (int unsigned core = 0; core < NumCores; core++) begin
        if (taken[core]) begin
          pop_count_q <= pop_count_q + 1'b1;
          pop_stamp_q[core][req_i[core].miss_id] <= pop_count_q;
          parked_q[core][req_i[core].miss_id] <= 1'b0;
        end
      end
      if (park_pop_i) parked_q[park_req_i.core][park_req_i.miss_id] <= 1'b0;
      if (park_i) parked_q[s4_req_i.core][s4_req_i.miss_id] <= 1'b1;
      if (join_i) parked_q[s4_req_i.core][s4_req_i.miss_id] <= 1'b0;
      for (int unsigned core = 0; core < NumCores; core++) begin
        for (int unsigned miss = 0; miss < L1MissMaskWidth; miss++) begin
          if (filled[core] && fill_i[core].waiters[miss]) parked_q[core][miss] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    alloc_stamp = pop_stamp_q[s4_req_i.core][s4_req_i.miss_id];
    passed = 1'b0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      for (int unsigned miss = 0; miss < L1MissMaskWidth; miss++) begin
        if (parked_q[core][miss] && pop_stamp_q[core][miss] < alloc_stamp) passed = 1'b1;
      end
    end
  end

  alp_l2_slice_park_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_i |-> !passed);

  // A miss on a link is popped in time while nothing is parked and no operation is on
  for (genvar core = 0; core < NumCores; core++) begin : gen_link_checks
    logic waiting;
    assign waiting = req_valid_i[core] && !req_pop_i[core] && park_count_i == '0 &&
        retries_i == '0 && !inv_valid_i;

    alp_l2_slice_link_pop_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        waiting |-> ##[1:LinkBound-1] !waiting);
  end

  // A walk loaded while no operation is on the channel is never sent again, and every
  // entry is freed within the bound of its allocation, the last operation or its re-walk
  logic [Entries-1:0] fresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '0;
    end else if (inv_valid_i) begin
      fresh_q <= '0;
    end else begin
      if (alloc_i) fresh_q[alloc_index_i] <= load_s4_i;
      if (load_pending_i) fresh_q[pending_index_i] <= 1'b1;
    end
  end

  for (genvar entry = 0; entry < Entries; entry++) begin : gen_restart_checks
    logic rewalked;
    logic restart;
    logic [15:0] age_q;

    assign rewalked = rewalk_i && rewalk_index_i == slice_miss_id_t'(entry);
    assign restart = inv_valid_i || rewalked || (alloc_i && alloc_index_i == slice_miss_id_t'(entry));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni || restart) age_q <= '0;
      else if (entry_valid_i[entry] && age_q != '1) age_q <= age_q + 1'b1;
    end

    alp_l2_slice_fresh_not_rewalked :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !inv_valid_i && fresh_q[entry] && entry_valid_i[entry] |-> !rewalked);

    alp_l2_slice_entry_restart_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        entry_valid_i[entry] |-> 32'(age_q) < EntryBound);
  end

  // Every miss entry is freed within the bound of its allocation
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entry_checks
    logic allocated;
    logic freed;
    assign allocated = alloc_i && alloc_index_i == slice_miss_id_t'(entry);
    assign freed = free_i && free_index_i == slice_miss_id_t'(entry);

    alp_l2_slice_entry_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni) allocated |-> ##[1:EntryBound] freed);
  end
`endif

endmodule
