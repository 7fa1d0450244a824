// Walk cache
module alp_walk_cache
  import alp_pkg::*;
  import alp_walk_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter wc_kind_e Kind = WC_VS_NONLEAF,
    parameter int unsigned Entries = Cfg.VsNonLeafEntries,
    parameter type wc_key_t = alp_walk_pkg::wc_key_t,
    parameter type wc_data_t = alp_walk_pkg::wc_data_t,
    parameter type inv_t = alp_pkg::inv_t,
    localparam int unsigned SlotWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic shared_ids_i,

    // Lookup, compared in one cycle, selected in the next and answered in the third
    input  logic     lookup_valid_i,
    input  wc_key_t  lookup_key_i,
    input  level_t   probe_level_i,
    output logic     hit_o,
    output wc_key_t  hit_key_o,
    output wc_data_t hit_data_o,

    // Drop the entry of the answer, found too old to use
    input logic evict_i,

    // Install
    input logic     install_valid_i,
    input wc_key_t  install_key_i,
    input wc_data_t install_data_i,

    // First cycle of an invalidation
    input logic inv_start_i,
    input inv_t inv_i
);

  localparam int unsigned LevelCount = 1 << LevelWidth;
  localparam int unsigned RecentInstalls = 3;

  typedef logic [SlotWidth-1:0] slot_t;


  logic     [       Entries-1:0] valid_q;
  wc_key_t                       keys_q          [       Entries];
  logic     [       Entries-1:0] match;
  logic     [       Entries-1:0] match_q;
  logic     [       Entries-1:0] covered;
  logic     [       Entries-1:0] deep;
  logic     [       Entries-1:0] deep_q;
  logic     [       Entries-1:0] taken;
  slot_t                         victim_q;
  slot_t                         victim_d;
  logic     [    LevelCount-1:0] level_held;
  level_t                        deepest_held;
  logic     [       Entries-1:0] written;
  slot_t                         victim;
  logic     [       Entries-1:0] match_kept;
  logic     [    LevelCount-1:0] level_any;
  logic     [    LevelCount-1:0] level_any_q;
  level_t                        best_level;
  logic     [       Entries-1:0] winners;
  logic     [       Entries-1:0] winner;
  logic     [       Entries-1:0] same_first;
  slot_t                         same_slot;
  logic                          repeated;
  logic                          install;
  logic                          install_drop;
  logic                          install_stalled;
  logic                          install_accept;
  slot_t                         install_slot;
  logic                          install_valid_q;
  slot_t                         install_slot_q;
  wc_key_t                       install_key_q;
  wc_data_t                      install_data_q;
  logic     [RecentInstalls-1:0] recent_valid_q;
  wc_key_t                       recent_key_q    [RecentInstalls];
  wc_key_t                       answer_key;
  logic                          data_read;
  logic                          data_request;
  slot_t                         data_slot;
  logic                          data_valid;
  wc_data_t                      data_read_word;
  logic                          hit_q;
  level_t                        probe_level_q;
  logic     [       Entries-1:0] same;
  logic                          same_found_q;
  slot_t                         same_slot_q;
  slot_t                         hit_slot_q;
  wc_key_t                       hit_key_q;

  // Both functions read part of each key
  // verilator lint_off UNUSEDSIGNAL

  // Entry match, ASIDs only in the first-stage cache and cores only when IDs are private
  function automatic logic entry_matches(wc_key_t entry, wc_key_t key, logic shared_ids);
    logic asid_ok;
    logic core_ok;
    entry_vpn_t mask;
    asid_ok = Kind != WC_VS_NONLEAF || entry.global_page || entry.asid == key.asid;
    core_ok = shared_ids || entry.core == key.core;
    mask = level_mask(entry.level, entry.napot);
    return entry.regime == key.regime && asid_ok && entry.vmid == key.vmid && core_ok &&
        entry.wide == key.wide && ((entry.vpn ^ key.vpn) & ~mask) == '0;
  endfunction

  // Entries an invalidation covers; a fence with an address leaves pointers alone
  function automatic logic entry_covered(wc_key_t entry, inv_t inv);
    logic asid_hit;
    logic vmid_hit;
    asid_hit = !inv.asid_valid || (entry.asid == inv.asid && !entry.global_page);
    vmid_hit = !inv.vmid_valid || entry.vmid == inv.vmid;
    case (Kind)
      WC_VS_NONLEAF: begin
        if (inv.addr_valid) return 1'b0;
        case (inv.op)
          INV_SFENCE_VMA: return entry.regime == REGIME_SINGLE && asid_hit;
          INV_HFENCE_VVMA: return entry.regime == REGIME_TWO && vmid_hit && asid_hit;
          INV_HFENCE_GVMA: return entry.regime == REGIME_TWO && vmid_hit;
          default: return 1'b0;
        endcase
      end
      WC_G_NONLEAF: return inv.op == INV_HFENCE_GVMA && !inv.addr_valid && vmid_hit;
      default: return inv.op == INV_HFENCE_GVMA && vmid_hit;
    endcase
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Compare every entry
  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      match[entry]   = valid_q[entry] && entry_matches(keys_q[entry], lookup_key_i, shared_ids_i);
      covered[entry] = valid_q[entry] && entry_covered(keys_q[entry], inv_i);
    end
  end

  // Lowest set bit as a one-hot vector, through a prefix OR of logarithmic depth
  function automatic logic [Entries-1:0] first_hot(logic [Entries-1:0] bits);
    logic [Entries-1:0] seen;
    seen = bits;
    for (int unsigned shift = 1; shift < Entries; shift = shift * 2) seen = seen | (seen << shift);
    return bits & ~(seen << 1);
  endfunction

  function automatic slot_t encode(logic [Entries-1:0] hot);
    slot_t slot;
    slot = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (hot[entry]) slot = slot | slot_t'(entry);
    end
    return slot;
  endfunction

  // An invalid entry, else the next one of the deepest level held, so a stream of deep
  // pointers replaces its own kind and leaves the few upper levels that every walk passes
  function automatic slot_t choose(logic [Entries-1:0] free, logic [Entries-1:0] deepest,
                                   slot_t base);
    logic [Entries-1:0] after;
    after = {Entries{1'b1}} << base << 1;
    if (free != '0) return encode(first_hot(free));
    if ((deepest & after) != '0) return encode(first_hot(deepest & after));
    if (deepest != '0) return encode(first_hot(deepest));
    return base;
  endfunction

  always_comb begin
    level_held = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (valid_q[entry]) level_held[keys_q[entry].level] = 1'b1;
    end
    deepest_held = '0;
    for (int unsigned level = LevelCount; level > 0; level--) begin
      if (level_held[level-1]) deepest_held = level_t'(level - 1);
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      deep[entry] = valid_q[entry] && keys_q[entry].level == deepest_held;
    end
  end

  // The deepest entries are registered first, which leaves the choice a cycle of its own
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) deep_q <= '0;
    else deep_q <= deep;
  end

  // An install replaces an entry of the same page and level that the step found when it
  // compared, else takes the victim chosen a cycle ahead
  assign victim = same_found_q ? same_slot_q : victim_q;

  // The choice moves on every cycle whether or not an install took it, because the
  // install is known too late in the cycle to steer the next choice
  always_comb begin
    taken = '0;
    taken[victim_q] = 1'b1;
    if (install_valid_q) taken[install_slot_q] = 1'b1;
    victim_d = choose(~valid_q & ~taken, deep_q & ~taken, victim_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q <= '0;
    end else begin
      victim_q <= victim_d;
    end
  end

  // The slot of a waiting install does not match, so no entry changes under a lookup
  always_comb begin
    written = '0;
    if (install_valid_q) written[install_slot_q] = 1'b1;
    if (inv_start_i) written = written | covered;
  end

  // Register the match, and which levels it holds
  always_comb begin
    match_kept = lookup_valid_i ? (match & ~written) : '0;
    level_any  = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (match_kept[entry]) level_any[keys_q[entry].level] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      match_q     <= '0;
      level_any_q <= '0;
    end else begin
      match_q     <= match_kept;
      level_any_q <= level_any;
    end
  end

  // Register the install with its slot, so the wide write starts from flops. An install
  // waits there while the data array is read, and a newer one that finds it waiting is
  // dropped, which only costs the entry.
  assign install_accept = install_valid_i && (!install_valid_q || install || install_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) install_valid_q <= 1'b0;
    else install_valid_q <= install_accept || install_stalled;
  end

  always_ff @(posedge clk_i) begin
    if (install_accept) begin
      install_slot_q <= victim;
      install_key_q  <= install_key_i;
      install_data_q <= install_data_i;
    end
  end

  // Installs of the last three cycles, which a compare made before them could not see. The
  // list stands still while an install waits, so it keeps the cycles after that compare.
  function automatic logic same_entry(wc_key_t recent, wc_key_t key, logic shared_ids);
    return entry_matches(recent, key, shared_ids) && recent.level == key.level &&
        recent.napot == key.napot;
  endfunction

  always_comb begin
    repeated = 1'b0;
    for (int unsigned age = 0; age < RecentInstalls; age++) begin
      if (recent_valid_q[age] && same_entry(recent_key_q[age], install_key_q, shared_ids_i))
        repeated = 1'b1;
    end
  end

  // An operation that starts while an install waits cancels it, because its clear would
  // otherwise come first and leave the new entry behind
  assign install_drop = install_valid_q && (repeated || inv_start_i);
  assign install = install_valid_q && !repeated && !inv_start_i && !data_read;
  assign install_stalled = install_valid_q && !install && !install_drop;
  assign install_slot = install_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
    end else if (!install_stalled) begin
      recent_valid_q <= {recent_valid_q[RecentInstalls-2:0], install};
    end
  end

  always_ff @(posedge clk_i) begin
    if (!install_stalled) begin
      recent_key_q[0] <= install_key_q;
      for (int unsigned age = 1; age < RecentInstalls; age++) begin
        recent_key_q[age] <= recent_key_q[age-1];
      end
    end
  end

  // Valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (inv_start_i) valid_q <= valid_q & ~covered;
      if (evict_i) valid_q[hit_slot_q] <= 1'b0;
      if (install) valid_q[install_slot] <= 1'b1;
    end
  end

  // Keys in flops, read only through a valid bit
  for (genvar entry = 0; entry < Entries; entry++) begin : gen_entries
    always_ff @(posedge clk_i) begin
      if (install && install_slot == slot_t'(entry)) keys_q[entry] <= install_key_q;
    end
  end

  // Select the first entry of the deepest matching level. Every entry of the leaf cache that
  // matches is a leaf of the page, so the leaf cache takes the first match and keeps the
  // level compare off its longest path.
  always_comb begin
    best_level = '0;
    for (int unsigned level = LevelCount; level > 0; level--) begin
      if (level_any_q[level-1]) best_level = level_t'(level - 1);
    end
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      winners[entry] = match_q[entry] && (Kind == WC_G_LEAF || keys_q[entry].level == best_level);
      same[entry] = match_q[entry] && keys_q[entry].level == probe_level_q;
    end
    winner = first_hot(winners);
    same_first = first_hot(same);
    answer_key = '0;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      if (winner[entry]) answer_key = answer_key | keys_q[entry];
    end
  end

  // Read the winner's data in the select cycle, ahead of a waiting install. The data array
  // has one port, so a large cache maps onto a RAM macro.
  assign data_read = level_any_q != '0;
  assign data_slot = data_read ? encode(winner) : install_slot_q;
  assign data_request = data_read || install;

  alp_ram_sp #(
      .Depth         (Entries),
      .Width         ($bits(wc_data_t)),
      .RegisterOutput(1'b0)
  ) u_data (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (data_request),
      .we_i    (!data_read),
      .addr_i  (data_slot),
      .wdata_i (install_data_q),
      .rvalid_o(data_valid),
      .rdata_o (data_read_word)
  );

  // Register the answer, and any entry of the probed level unless an install writes that
  // slot in this cycle or the next
  assign same_slot = encode(same_first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_level_q <= '0;
      hit_q         <= 1'b0;
      hit_slot_q    <= '0;
      same_found_q  <= 1'b0;
      same_slot_q   <= '0;
    end else begin
      probe_level_q <= probe_level_i;
      hit_q <= level_any_q != '0;
      hit_slot_q <= encode(winner);
      same_found_q  <= same != '0 && !(install_valid_q && install_slot_q == same_slot) &&
          victim != same_slot;
      same_slot_q <= same_slot;
    end
  end

  always_ff @(posedge clk_i) begin
    hit_key_q <= answer_key;
  end

  assign hit_o      = hit_q;
  assign hit_key_o  = hit_key_q;
  assign hit_data_o = data_valid ? data_read_word : '0;

`ifndef SYNTHESIS
  alp_walk_cache_no_install_in_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(install_valid_i && inv_start_i));

  alp_walk_cache_same_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      install_valid_i && same_found_q |-> keys_q[same_slot_q].level == install_key_i.level);

  alp_walk_cache_evict_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_i |-> hit_o && !install_valid_i);


  alp_walk_cache_lookup_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(lookup_valid_i));

  alp_walk_cache_install_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) install_valid_i |-> !$isunknown(
      install_key_i
  ));
`endif

endmodule
