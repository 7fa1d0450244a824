// L2 TLB slice
module alp_l2_slice
  import alp_pkg::*;
  import alp_l2_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter slice_id_t SliceId = '0,
    parameter type ctrl_t = alp_pkg::ctrl_t,
    parameter type miss_req_t = alp_pkg::miss_req_t,
    parameter type l1_fill_t = alp_pkg::l1_fill_t,
    parameter type walk_req_t = alp_pkg::walk_req_t,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type inv_t = alp_pkg::inv_t,
    localparam int unsigned NumCores = Cfg.NumCores
) (
    input logic  clk_i,
    // Also gates the S1 grants, so that no link is popped in reset
    /* verilator lint_off SYNCASYNCNET */
    input logic  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // Only the shared-ID control reaches the slice
    /* verilator lint_off UNUSEDSIGNAL */
    input ctrl_t ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Request-link receive buffers
    input  logic      req_valid_i[NumCores],
    input  miss_req_t req_i      [NumCores],
    output logic      req_pop_o  [NumCores],

    // Fill-link registers
    output logic     fill_valid_o[NumCores],
    output l1_fill_t fill_o      [NumCores],
    input  logic     fill_ready_i[NumCores],

    // Walk requests
    output logic      walk_valid_o,
    output walk_req_t walk_o,
    input  logic      walk_ready_i,

    // Walk results
    input  logic      wfill_valid_i,
    input  walk_rsp_t wfill_i,
    output logic      wfill_ready_o,

    // Invalidation channel
    input  logic   inv_valid_i,
    input  inv_t   inv_i,
    output logic   inv_ack_o,
    input  epoch_t epoch_i,

    // Events
    output logic hit_o,
    output logic miss_o
);

  localparam int unsigned Ways = Cfg.L2Ways;
  localparam int unsigned SetBits = $clog2(Cfg.L2Sets);
  localparam set_index_t SetMask = set_index_t'(Cfg.L2Sets - 1);
  localparam int unsigned WayIndexWidth = $clog2(Ways);
  localparam int unsigned SuperEntries = Cfg.SuperEntries;
  localparam int unsigned SlotWidth = $clog2(SuperEntries);
  localparam int unsigned MissEntries = Cfg.SliceMissEntries;
  localparam int unsigned History = Cfg.InvHistory + 1;
  localparam int unsigned CoreIndexWidth = NumCores > 1 ? $clog2(NumCores) : 1;

  typedef logic [WayIndexWidth-1:0] way_index_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [FillQueueCountWidth-1:0] fill_count_t;
  typedef logic [ParkCountWidth-1:0] park_count_t;

  logic shared_ids;
  assign shared_ids = ctrl_i.shared_ids;

  // Stage registers

  logic s2_valid_q;
  pipe_op_e s2_op_q;
  set_index_t s2_set_q;
  miss_req_t s2_req_q;
  lookup_key_t s2_key_q;
  logic s2_retry_q;
  logic [SuperEntries-1:0] s2_match_q;

  logic s3_valid_q;
  pipe_op_e s3_op_q;
  set_index_t s3_set_q;
  miss_req_t s3_req_q;
  lookup_key_t s3_key_q;
  logic s3_retry_q;
  logic [SuperEntries-1:0] s3_match_q;
  logic s3_super_hit_q;
  slot_t s3_super_slot_q;
  entry_t s3_super_entry_q;
  logic s3_forward_valid_q;
  logic s3_forward_super_q;
  way_index_t s3_forward_way_q;
  slot_t s3_forward_slot_q;

  logic s4_valid_q;
  miss_req_t s4_req_q;
  lookup_key_t s4_key_q;
  logic s4_retry_q;
  logic [MissEntries-1:0] s4_match_q;
  logic s4_same_as_last_q;

  // Sub-unit connections

  // Invalidation control
  logic inv_flash;
  logic inv_read_valid;
  set_index_t inv_read_set;
  logic inv_read_grant;
  logic others_waiting;
  logic inv_reads_in_flight;
  // Read only by the proof harness
  /* verilator lint_off UNUSEDSIGNAL */
  logic inv_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  epoch_t applied_epoch;
  logic hist_valid[History];
  inv_t hist[History];

  // Way arrays
  logic ram_read;
  logic ram_write;
  set_index_t ram_set;
  way_index_t ram_way;
  logic way_rvalid[Ways];
  way_entry_t way_rdata[Ways];
  set_index_t way_rdata_low[Ways];
  logic way_valid[Ways];
  way_filter_t way_filter[Ways];
  way_index_t way_victim;
  logic way_clear[Ways];
  logic way_fill;
  way_index_t way_fill_way;
  logic way_touch;
  way_index_t way_touch_way;

  // Superpage array
  lookup_key_t s1_key;
  logic s1_any_asid;
  logic [SuperEntries-1:0] s1_match;
  logic s2_super_hit;
  slot_t s2_super_slot;
  entry_t s2_super_entry;
  logic [SuperEntries-1:0] super_valid;
  slot_t super_victim;
  logic [SuperEntries-1:0] super_clear;
  logic super_fill;
  slot_t super_fill_slot;
  logic super_touch;
  slot_t super_touch_slot;

  // Miss entries
  logic [MissEntries-1:0] s3_miss_match;
  park_count_t retries_in_flight;
  logic park_valid;
  miss_req_t park_req;
  logic park_pop;
  park_count_t park_count;
  logic entry_valid[MissEntries];
  lookup_key_t entry_key[MissEntries];
  l1_miss_mask_t waiters[MissEntries][NumCores];
  logic close;
  slice_miss_id_t close_index;
  logic rewalk;
  slice_miss_id_t rewalk_index;
  logic free;
  slice_miss_id_t free_index;

  // Walk fill
  logic install_req;
  logic install_grant;
  logic install_s3;
  logic install_abort;
  lookup_key_t install_key;
  logic install_global;
  set_index_t install_set;
  logic install_super;
  entry_t install_entry;
  way_entry_t install_way;
  way_filter_t install_filter;
  guest_region_t install_guest_region;
  logic send_want[NumCores];
  logic send_push[NumCores];
  l1_fill_t send_fill[NumCores];

  // Fill queues
  logic hit_push[NumCores];
  l1_fill_t hit_fill;
  fill_count_t queue_count[NumCores];
  logic queue_walk_ready[NumCores];

  // S1: reservations and operation select

  // Fill-link space, counting the lookups in S2 and S3
  logic fill_space[NumCores];

  always_comb begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      int unsigned used;
      used = 32'(queue_count[core]);
      if (s2_valid_q && s2_op_q == OP_LOOKUP && s2_req_q.core == core_id_t'(core)) used++;
      if (s3_valid_q && s3_op_q == OP_LOOKUP && s3_req_q.core == core_id_t'(core)) used++;
      if (fill_valid_o[core] && fill_ready_i[core]) used--;
      fill_space[core] = used < FillQueueDepth;
    end
  end

  // Park space, counting every lookup that may still park
  logic park_space;
  int unsigned may_park;

  always_comb begin
    may_park = 32'(park_count);
    if (s2_valid_q && s2_op_q == OP_LOOKUP) may_park++;
    if (s3_valid_q && s3_op_q == OP_LOOKUP) may_park++;
    if (s4_valid_q) may_park++;
    park_space = may_park < ParkEntries;
  end

  always_comb begin
    retries_in_flight = '0;
    if (s2_valid_q && s2_op_q == OP_LOOKUP && s2_retry_q) retries_in_flight++;
    if (s3_valid_q && s3_op_q == OP_LOOKUP && s3_retry_q) retries_in_flight++;
    if (s4_valid_q && s4_retry_q) retries_in_flight++;
  end

  // Pad the per-core flags and requests to a power of two, so that a core number of the
  // index width always names an entry, also at core counts such as one or five
  localparam int unsigned CoreSlots = 1 << CoreIndexWidth;
  logic [CoreSlots-1:0] fill_space_row;
  logic [CoreSlots-1:0] send_want_row;
  miss_req_t req_row[CoreSlots];
  logic [CoreIndexWidth-1:0] park_core;

  always_comb begin
    fill_space_row = '0;
    send_want_row  = '0;
    for (int unsigned core = 0; core < CoreSlots; core++) req_row[core] = '0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      fill_space_row[core] = fill_space[core];
      send_want_row[core] = send_want[core];
      req_row[core] = req_i[core];
    end
  end

  assign park_core = CoreIndexWidth'(park_req.core);

  // Collect S1 candidates
  logic [CoreSlots-1:0] lookup_ok;
  logic retry_ok;
  logic write_slot;

  always_comb begin
    lookup_ok = '0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      lookup_ok[core] = req_valid_i[core] && fill_space[core] && !send_want[core] && park_space;
    end
  end
  assign retry_ok   = park_valid && fill_space_row[park_core] && !send_want_row[park_core];
  assign write_slot = s3_valid_q && s3_op_q == OP_INSTALL;

  // Pick a request link round robin
  logic [NumCores-1:0] link_waiting;
  logic [NumCores-1:0] link_ready;
  logic [CoreIndexWidth-1:0] rr_q;
  logic [CoreIndexWidth-1:0] first_waiting;
  logic [CoreIndexWidth-1:0] first_ready;
  logic [CoreIndexWidth-1:0] pick;
  logic parked;

  always_comb begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      link_waiting[core] = req_valid_i[core];
      link_ready[core]   = lookup_ok[core];
    end
  end

  // Take the first link at or above the pointer, else the first below it
  function automatic logic [CoreIndexWidth-1:0] first_from(logic [NumCores-1:0] links,
                                                           logic [CoreIndexWidth-1:0] from);
    logic [NumCores-1:0] upper;
    logic [NumCores-1:0] choice;
    logic found;
    logic [CoreIndexWidth-1:0] first;
    upper  = links & ~((NumCores'(1'b1) << from) - NumCores'(1'b1));
    choice = (upper != '0) ? upper : links;
    found  = 1'b0;
    first  = '0;
    for (int unsigned core = 0; core < NumCores; core++) begin
      if (choice[core] && !found) begin
        found = 1'b1;
        first = CoreIndexWidth'(core);
      end
    end
    return first;
  endfunction

  assign first_waiting = first_from(link_waiting, rr_q);
  assign first_ready = first_from(link_ready, rr_q);

  // While a miss is parked or retried, pick the first waiting link even when its own core
  // holds it back, because the link behind it would take every park place that frees.
  // Otherwise skip to the first ready link, so that a stalled fill link stalls only its core.
  assign parked = park_count != '0 || retries_in_flight != '0;
  assign pick = parked ? first_waiting : first_ready;

  // Grant S1 to invalidation, install, parked miss, then new lookup
  logic s1_open;
  logic retry_grant;
  logic lookup_grant;
  logic s1_valid;
  pipe_op_e s1_op;
  miss_req_t s1_req;
  set_index_t s1_set;

  assign s1_open = rst_ni && !write_slot;
  assign inv_read_grant = s1_open && inv_read_valid;
  assign install_grant = s1_open && !inv_read_valid && install_req;
  assign retry_grant = s1_open && !inv_read_valid && !install_req && retry_ok;
  assign lookup_grant = s1_open && !inv_read_valid && !install_req && !retry_ok && lookup_ok[pick];
  assign park_pop = retry_grant;
  assign others_waiting = install_req || retry_ok || lookup_ok[pick];

  always_comb begin
    for (int unsigned core = 0; core < NumCores; core++) begin
      req_pop_o[core] = lookup_grant && pick == CoreIndexWidth'(core);
    end
  end

  assign s1_valid = inv_read_grant || install_grant || retry_grant || lookup_grant;
  assign s1_op = inv_read_grant ? OP_INV : (install_grant ? OP_INSTALL : OP_LOOKUP);
  // Select the request by the parked miss's readiness, which a grant to an invalidation
  // or install can only override when S1 holds no lookup
  assign s1_req = retry_ok ? park_req : req_row[pick];

  // Select the key and set by the requests rather than the grants, to keep the grants off
  // the CAM compare. Only an invalidation read can take S1 from an install request.
  always_comb begin
    if (install_req) begin
      s1_key = install_key;
      s1_any_asid = install_global;
    end else begin
      s1_key = key_of(s1_req.core, s1_req.vpn, s1_req.ctx);
      s1_any_asid = 1'b0;
    end
    if (inv_read_valid) s1_set = inv_read_set;
    else if (install_req) s1_set = install_set;
    else s1_set = set_of(s1_key.vpn, s1_key.vmid);
  end

  // Keep the index bits of the configured set count
  set_index_t s1_row;
  assign s1_row = s1_set & SetMask;

  // Rest the pointer on the first waiting link and move it past that link when it is popped,
  // so that a link keeps the pointer from its first waiting cycle to its pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) rr_q <= '0;
    else if (lookup_grant && pick == first_waiting) begin
      rr_q <= (32'(first_waiting) + 1 == NumCores) ? '0 : first_waiting + 1'b1;
    end else if (link_waiting != '0) begin
      rr_q <= first_waiting;
    end
  end

  // S3: compare, hit select and install decisions

  entry_t way_entry[Ways];
  logic way_live[Ways];
  logic super_live;

  always_comb begin
    for (int unsigned way = 0; way < Ways; way++) begin
      way_entry[way] =
          way_to_entry(way_rdata[way], way_filter[way], s3_set_q, way_rdata_low[way], SetBits);
      way_live[way] = way_valid[way] &&
          !(s3_forward_valid_q && !s3_forward_super_q && s3_forward_way_q == way_index_t'(way));
    end
    super_live = s3_super_hit_q && super_valid[s3_super_slot_q] &&
        !(s3_forward_valid_q && s3_forward_super_q && s3_forward_slot_q == s3_super_slot_q) &&
        entry_serves(s3_super_entry_q, s3_key_q);
  end

  // Select the hit
  logic s3_lookup;
  logic way_hit[Ways];
  logic forward_hit;
  logic any_way_hit;
  way_index_t hit_way;
  entry_t hit_entry;
  logic s3_hit;
  logic s3_usable;

  assign s3_lookup = s3_valid_q && s3_op_q == OP_LOOKUP;

  always_comb begin
    any_way_hit = 1'b0;
    hit_way = '0;
    for (int unsigned way = 0; way < Ways; way++) begin
      way_hit[way] = way_live[way] && entry_hits(way_entry[way], s3_key_q, 1'b0, shared_ids) &&
          entry_serves(way_entry[way], s3_key_q);
      if (way_hit[way] && !any_way_hit) begin
        any_way_hit = 1'b1;
        hit_way = way_index_t'(way);
      end
    end
    forward_hit = s3_forward_valid_q && entry_hits(install_entry, s3_key_q, 1'b0, shared_ids) &&
        entry_serves(install_entry, s3_key_q);
    if (forward_hit) hit_entry = install_entry;
    else if (super_live) hit_entry = s3_super_entry_q;
    else hit_entry = way_entry[hit_way];
    s3_hit = forward_hit || super_live || any_way_hit;
    s3_usable = s3_lookup && s3_hit && !s3_req_q.walk_required &&
        !(access_writes(s3_req_q.access) && store_needs_walk(hit_entry));
  end

  // Answer a hit
  always_comb begin
    hit_fill = '0;
    hit_fill.waiters = l1_miss_mask_t'(1) << s3_req_q.miss_id;
    hit_fill.fill.entry = answer_of(hit_entry, s3_req_q.vpn);
    hit_fill.fill.epoch = applied_epoch;
    for (int unsigned core = 0; core < NumCores; core++) begin
      hit_push[core] = s3_usable && s3_req_q.core == core_id_t'(core);
    end
  end

  // Place an install on a duplicate, else an invalid way, else the victim
  logic duplicate_way[Ways];
  logic [SuperEntries-1:0] duplicate_super;
  logic install_commit;
  way_index_t target_way;
  slot_t target_slot;

  assign install_s3 = write_slot;
  assign install_commit = write_slot && !install_abort;

  always_comb begin
    logic found;
    for (int unsigned way = 0; way < Ways; way++) begin
      duplicate_way[way] = way_valid[way] &&
          entry_hits(way_entry[way], s3_key_q, install_global, shared_ids);
    end
    duplicate_super = s3_match_q & super_valid;

    found = 1'b0;
    target_way = way_victim;
    for (int unsigned way = 0; way < Ways; way++) begin
      if (duplicate_way[way] && !found) begin
        found = 1'b1;
        target_way = way_index_t'(way);
      end
    end
    for (int unsigned way = 0; way < Ways; way++) begin
      if (!way_valid[way] && !found) begin
        found = 1'b1;
        target_way = way_index_t'(way);
      end
    end

    found = 1'b0;
    target_slot = super_victim;
    for (int unsigned slot = 0; slot < SuperEntries; slot++) begin
      if (duplicate_super[slot] && !found) begin
        found = 1'b1;
        target_slot = slot_t'(slot);
      end
    end
  end

  // Update the arrays
  always_comb begin
    logic inv_read;
    logic overwritten;
    inv_read = s3_valid_q && s3_op_q == OP_INV;
    for (int unsigned way = 0; way < Ways; way++) begin
      overwritten = ram_write && install_abort && target_way == way_index_t'(way);
      way_clear[way] = (inv_read && way_live[way] &&
                        inv_covers_entry(inv_i, way_entry[way], way_filter[way].guest_region)) ||
          (install_commit && duplicate_way[way] &&
           (install_super || target_way != way_index_t'(way))) || overwritten;
    end
    for (int unsigned slot = 0; slot < SuperEntries; slot++) begin
      super_clear[slot] = install_commit && duplicate_super[slot] &&
          (!install_super || target_slot != slot_t'(slot));
    end
    way_fill = install_commit && !install_super;
    way_fill_way = target_way;
    super_fill = install_commit && install_super;
    super_fill_slot = target_slot;

    way_touch = way_fill || (s3_usable && !forward_hit && !super_live);
    way_touch_way = way_fill ? target_way : hit_way;
    super_touch = super_fill || (s3_usable && !forward_hit && super_live);
    super_touch_slot = super_fill ? target_slot : s3_super_slot_q;
  end

  // RAM port: reads in S1, the install write in its reserved slot. The write does not wait
  // for the abort decision, and an aborted write clears the valid bit of the way it hit.
  assign ram_read  = s1_valid;
  assign ram_write = write_slot && !install_super;
  assign ram_set   = ram_write ? s3_set_q : s1_row;
  assign ram_way   = target_way;

  // Report events a cycle late, from registers. A retried parked miss was counted on its
  // first pass, so it counts neither a hit nor a miss again.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_o  <= 1'b0;
      miss_o <= 1'b0;
    end else begin
      hit_o  <= s3_usable && !s3_retry_q;
      miss_o <= s3_lookup && !s3_usable && !s3_retry_q;
    end
  end

  // Advance the stages

  // A miss right behind an allocating one merges into it in S4
  logic same_page_as_s4;
  logic s3_store;
  logic s4_store;
  logic s4_serves;
  logic same_as_s4;
  store_class_t s3_class;
  assign same_page_as_s4 = same_key(s3_key_q, s4_key_q, shared_ids);
  assign s3_store = access_writes(s3_req_q.access);
  assign s4_store = access_writes(s4_req_q.access);
  assign s3_class = alp_store_class(s3_req_q.ctx);
  assign s4_serves = s4_store && alp_store_walk_serves(alp_store_class(s4_req_q.ctx), s3_class);
  assign same_as_s4 = same_page_as_s4 && (!s3_store || s4_serves);

  logic forward_capture;
  assign forward_capture = install_commit && s2_valid_q && (install_super || s2_set_q == s3_set_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
      s3_forward_valid_q <= 1'b0;
      s4_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid;
      s3_valid_q <= s2_valid_q;
      s3_forward_valid_q <= forward_capture;
      s4_valid_q <= s3_lookup && !s3_usable;
    end
  end

  always_ff @(posedge clk_i) begin
    s2_op_q <= s1_op;
    s2_set_q <= s1_row;
    s2_req_q <= s1_req;
    s2_key_q <= s1_key;
    s2_retry_q <= retry_grant;
    // S3 ignores the CAM match of an invalidation read, so it is not cleared
    s2_match_q <= s1_match;

    s3_op_q <= s2_op_q;
    s3_set_q <= s2_set_q;
    s3_req_q <= s2_req_q;
    s3_key_q <= s2_key_q;
    s3_retry_q <= s2_retry_q;
    s3_match_q <= s2_match_q;
    s3_super_hit_q <= s2_super_hit;
    s3_super_slot_q <= s2_super_slot;
    s3_super_entry_q <= s2_super_entry;
    s3_forward_super_q <= install_super;
    s3_forward_way_q <= target_way;
    s3_forward_slot_q <= target_slot;

    s4_req_q <= s3_req_q;
    s4_key_q <= s3_key_q;
    s4_retry_q <= s3_retry_q;
    s4_match_q <= s3_miss_match;
    s4_same_as_last_q <= s4_valid_q && same_as_s4;
  end

  // Sub-units

  alp_l2_inv #(
      .Cfg  (Cfg),
      .inv_t(inv_t)
  ) u_inv (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .inv_valid_i      (inv_valid_i),
      .inv_i            (inv_i),
      .inv_ack_o        (inv_ack_o),
      .epoch_i          (epoch_i),
      .flash_o          (inv_flash),
      .start_hold_i     (write_slot),
      .read_valid_o     (inv_read_valid),
      .read_set_o       (inv_read_set),
      .read_grant_i     (inv_read_grant),
      .others_waiting_i (others_waiting),
      .reads_in_flight_i(inv_reads_in_flight),
      .busy_o           (inv_busy),
      .applied_epoch_o  (applied_epoch),
      .hist_valid_o     (hist_valid),
      .hist_o           (hist)
  );

  assign inv_reads_in_flight = (s2_valid_q && s2_op_q == OP_INV) ||
      (s3_valid_q && s3_op_q == OP_INV);

  alp_l2_ways #(
      .Cfg        (Cfg),
      .inv_t      (inv_t),
      .way_entry_t(way_entry_t)
  ) u_ways (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ram_read_i      (ram_read),
      .ram_write_i     (ram_write),
      .ram_set_i       (ram_set),
      .ram_way_i       (ram_way),
      .ram_wdata_i     (install_way),
      .ram_low_i       (install_entry.vpn[L2SetIndexWidth-1:0]),
      .rvalid_o        (way_rvalid),
      .rdata_o         (way_rdata),
      .rdata_low_o     (way_rdata_low),
      .s3_set_i        (s3_set_q),
      .s3_valid_o      (way_valid),
      .s3_filter_o     (way_filter),
      .s3_victim_o     (way_victim),
      .s3_clear_i      (way_clear),
      .s3_fill_i       (way_fill),
      .s3_fill_way_i   (way_fill_way),
      .s3_fill_filter_i(install_filter),
      .s3_touch_i      (way_touch),
      .s3_touch_way_i  (way_touch_way),
      .flash_i         (inv_flash),
      .inv_i           (inv_i),
      .leaf_clear_i    (super_fill),
      .leaf_filter_i   (install_filter),
      .leaf_vpn_i      (install_entry.vpn)
  );

  alp_l2_super #(
      .Cfg    (Cfg),
      .inv_t  (inv_t),
      .entry_t(entry_t)
  ) u_super (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .shared_ids_i          (shared_ids),
      .s1_key_i              (s1_key),
      .s1_any_asid_i         (s1_any_asid),
      .s1_match_o            (s1_match),
      .s2_match_i            (s2_match_q),
      .s2_hit_o              (s2_super_hit),
      .s2_slot_o             (s2_super_slot),
      .s2_entry_o            (s2_super_entry),
      .valid_o               (super_valid),
      .victim_o              (super_victim),
      .s3_clear_i            (super_clear),
      .s3_fill_i             (super_fill),
      .s3_fill_slot_i        (super_fill_slot),
      .s3_fill_entry_i       (install_entry),
      .s3_fill_guest_region_i(install_guest_region),
      .s3_touch_i            (super_touch),
      .s3_touch_slot_i       (super_touch_slot),
      .flash_i               (inv_flash),
      .inv_i                 (inv_i)
  );

  alp_l2_miss #(
      .Cfg       (Cfg),
      .SliceId   (SliceId),
      .miss_req_t(miss_req_t),
      .walk_req_t(walk_req_t)
  ) u_miss (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .shared_ids_i       (shared_ids),
      .s3_key_i           (s3_key_q),
      .s3_store_i         (s3_store),
      .s3_class_i         (s3_class),
      .s3_match_o         (s3_miss_match),
      .s4_valid_i         (s4_valid_q),
      .s4_req_i           (s4_req_q),
      .s4_match_i         (s4_match_q),
      .s4_same_as_last_i  (s4_same_as_last_q),
      .s4_retry_i         (s4_retry_q),
      .retries_in_flight_i(retries_in_flight),
      .park_valid_o       (park_valid),
      .park_req_o         (park_req),
      .park_pop_i         (park_pop),
      .park_count_o       (park_count),
      .entry_valid_o      (entry_valid),
      .entry_key_o        (entry_key),
      .waiters_o          (waiters),
      .close_i            (close),
      .close_index_i      (close_index),
      .rewalk_i           (rewalk),
      .rewalk_index_i     (rewalk_index),
      .free_i             (free),
      .free_index_i       (free_index),
      .walk_valid_o       (walk_valid_o),
      .walk_o             (walk_o),
      .walk_ready_i       (walk_ready_i),
      .epoch_i            (applied_epoch)
  );

  alp_l2_fill #(
      .Cfg        (Cfg),
      .inv_t      (inv_t),
      .l1_fill_t  (l1_fill_t),
      .walk_rsp_t (walk_rsp_t),
      .way_entry_t(way_entry_t)
  ) u_fill (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .wfill_valid_i         (wfill_valid_i),
      .wfill_i               (wfill_i),
      .wfill_ready_o         (wfill_ready_o),
      .entry_valid_i         (entry_valid),
      .entry_key_i           (entry_key),
      .waiters_i             (waiters),
      .close_o               (close),
      .close_index_o         (close_index),
      .rewalk_o              (rewalk),
      .rewalk_index_o        (rewalk_index),
      .free_o                (free),
      .free_index_o          (free_index),
      .inv_valid_i           (inv_valid_i),
      .inv_i                 (inv_i),
      .inv_ack_i             (inv_ack_o),
      .epoch_i               (epoch_i),
      .applied_epoch_i       (applied_epoch),
      .hist_valid_i          (hist_valid),
      .hist_i                (hist),
      .install_req_o         (install_req),
      .install_grant_i       (install_grant),
      .install_s3_i          (install_s3),
      .install_abort_o       (install_abort),
      .install_key_o         (install_key),
      .install_global_o      (install_global),
      .install_set_o         (install_set),
      .install_super_o       (install_super),
      .install_entry_o       (install_entry),
      .install_way_o         (install_way),
      .install_filter_o      (install_filter),
      .install_guest_region_o(install_guest_region),
      .send_want_o           (send_want),
      .send_push_i           (send_push),
      .send_fill_o           (send_fill)
  );

  // Fill-link queues, a walk answer waiting for an empty link register
  for (genvar core = 0; core < NumCores; core++) begin : gen_queue
    // Wait for no lookup of the core in S3 rather than for its hit decision
    logic lookup_in_s3;
    assign lookup_in_s3 = s3_lookup && s3_req_q.core == core_id_t'(core);
    assign send_push[core] = send_want[core] && fill_space[core] && queue_walk_ready[core] &&
        !lookup_in_s3;

    alp_l2_fill_queue #(
        .Cfg      (Cfg),
        .l1_fill_t(l1_fill_t)
    ) u_queue (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .hit_push_i  (hit_push[core]),
        .hit_fill_i  (hit_fill),
        .walk_push_i (send_push[core]),
        .walk_fill_i (send_fill[core]),
        .valid_o     (fill_valid_o[core]),
        .fill_o      (fill_o[core]),
        .ready_i     (fill_ready_i[core]),
        .count_o     (queue_count[core]),
        .walk_ready_o(queue_walk_ready[core])
    );
  end

  // Assertions

`ifndef SYNTHESIS
  for (genvar core = 0; core < NumCores; core++) begin : gen_link_checks
    miss_req_t req_q;
    l1_fill_t fill_q;
    logic req_held_q;
    logic fill_held_q;

    always_ff @(posedge clk_i) begin
      req_q <= req_i[core];
      fill_q <= fill_o[core];
      req_held_q <= rst_ni && req_valid_i[core] && !req_pop_o[core];
      fill_held_q <= rst_ni && fill_valid_o[core] && !fill_ready_i[core];
    end

    alp_l2_slice_req_core :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[core] |-> req_i[core].core == core_id_t'(core));

    alp_l2_slice_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_held_q |-> req_valid_i[core] && req_i[core] == req_q);

    alp_l2_slice_pop_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_pop_o[core] |-> req_valid_i[core]);

    alp_l2_slice_fill_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        fill_held_q |-> fill_valid_o[core] && fill_o[core] == fill_q);
  end

  // One operation per S1 slot
  logic [4:0] s1_users;
  assign s1_users = {inv_read_grant, install_grant, retry_grant, lookup_grant, write_slot};

  alp_l2_slice_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(s1_users));

  // A lookup can meet two entries after a page-table change that no fence has covered yet,
  // such as an old 4 KiB piece and a new superpage over it. The answer is then exactly one
  // of them, never a mix.
  logic answer_matches;
  always_comb begin
    answer_matches = (forward_hit && hit_entry == install_entry) ||
        (super_live && hit_entry == s3_super_entry_q);
    for (int unsigned way = 0; way < Ways; way++) begin
      if (way_hit[way] && hit_entry == way_entry[way]) answer_matches = 1'b1;
    end
  end

  alp_l2_slice_one_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_lookup && s3_hit |-> answer_matches);

  alp_l2_slice_walk_required :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s3_lookup && s3_req_q.walk_required |-> !s3_usable);

  logic wfill_held;
  assign wfill_held = wfill_valid_i && !wfill_ready_o;

  alp_l2_slice_wfill_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wfill_held |=> wfill_valid_i);

  alp_l2_slice_wfill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wfill_held |=> $stable(wfill_i));

  alp_l2_slice_wfill_slice :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wfill_valid_i |-> wfill_i.slice == SliceId);

  alp_l2_slice_walk_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(walk_valid_o));

  alp_l2_slice_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> way_rvalid[0]);

  // The forwarded entry is read from the fill's holding register, which keeps it a cycle
  alp_l2_slice_forward_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) forward_capture |=> $stable(
      install_entry
  ));

  alp_l2_slice_fill_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_slot |-> !s1_valid);

  // Core numbers stay below the core count, so the padded entries are never read
  alp_l2_slice_park_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      park_valid |-> 32'(park_req.core) < NumCores);

  alp_l2_slice_pick_core :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_grant |-> 32'(pick) < NumCores);
`endif

endmodule
