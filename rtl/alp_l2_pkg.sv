// L2 slice definitions
package alp_l2_pkg;
  import alp_pkg::*;

  // Slice sizes
  localparam int unsigned FilterHashWidth = 4;
  localparam int unsigned FillQueueDepth = 3;
  localparam int unsigned FillQueueCountWidth = $clog2(FillQueueDepth + 1);
  localparam int unsigned ParkEntries = 8;
  localparam int unsigned ParkCountWidth = $clog2(ParkEntries + 1);
  localparam int unsigned SweepWindow = 5;
  localparam int unsigned SweepSlotsPerWindow = 2;
  localparam int unsigned MaxL2Ways = 4;
  localparam int unsigned MaxSuperEntries = 32;

  // Page-number bit positions
  localparam int unsigned Shift64K = 4;
  localparam int unsigned Shift2M = 9;
  localparam int unsigned Shift1G = 18;
  localparam int unsigned Shift512G = 27;
  localparam int unsigned RegionLow = Shift1G;
  localparam int unsigned WayVpnLow = L2SetIndexWidth;

  typedef logic [L2SetIndexWidth-1:0] set_index_t;
  typedef logic [FilterHashWidth-1:0] filter_hash_t;

  // Guest-physical region that the G-stage leaf of an entry spans
  typedef struct packed {
    logic wide;
    filter_hash_t hash;
  } guest_region_t;

  // Operations in the slice pipeline
  typedef enum logic [1:0] {
    OP_LOOKUP  = 2'd0,
    OP_INV     = 2'd1,
    OP_INSTALL = 2'd2
  } pipe_op_e;

  // Set reads an invalidation needs
  typedef enum logic [1:0] {
    INV_READ_NONE  = 2'd0,
    INV_READ_SET   = 2'd1,
    INV_READ_SWEEP = 2'd2
  } inv_read_e;

  // Svadu and Svpbmt enables of the first stage (VS or single) and of the G stage, zero for a
  // stage that the regime does not have
  typedef struct packed {
    logic vs_adue;
    logic vs_pbmte;
    logic g_adue;
    logic g_pbmte;
  } stage_enables_t;

  // Key of a lookup
  typedef struct packed {
    regime_e regime;
    asid_t asid;
    vmid_t vmid;
    core_id_t core;
    stage_enables_t enables;
    vpn_t vpn;
  } lookup_key_t;

  // Translation in transit, before or after its leaf is known
  typedef struct packed {
    lookup_key_t key;
    logic global_page;
    logic has_leaf;
    ppn_t ppn;
    page_size_e size;
    page_size_e leaf_size;
  } transit_item_t;

  // Way attributes kept in flops beside the valid bit, a way holding 4 KiB or 64 KiB
  typedef struct packed {
    regime_e regime;
    logic size_64k;
    page_size_e leaf_size;
    filter_hash_t leaf_hash;
    filter_hash_t vmid_hash;
    guest_region_t guest_region;
  } way_filter_t;

  // Functions below read only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */

  // Regime classes
  function automatic logic regime_has_asid(regime_e regime);
    return regime == REGIME_SINGLE || regime == REGIME_TWO;
  endfunction

  function automatic logic regime_virtual(regime_e regime);
    return regime == REGIME_TWO || regime == REGIME_GONLY;
  endfunction

  // Enables that govern the stages of a regime
  function automatic stage_enables_t stage_enables_of(xlate_ctx_t ctx);
    stage_enables_t enables;
    regime_e regime;
    regime  = alp_regime(ctx);
    enables = '0;
    if (regime == REGIME_SINGLE) begin
      enables.vs_adue  = ctx.adue;
      enables.vs_pbmte = ctx.pbmte;
    end
    if (regime == REGIME_TWO) begin
      enables.vs_adue  = ctx.vs_adue;
      enables.vs_pbmte = ctx.vs_pbmte;
    end
    if (regime_virtual(regime)) begin
      enables.g_adue  = ctx.adue;
      enables.g_pbmte = ctx.pbmte;
    end
    return enables;
  endfunction

  // Key of a miss from its context
  function automatic lookup_key_t key_of(core_id_t core, vpn_t vpn, xlate_ctx_t ctx);
    lookup_key_t key;
    key.regime = alp_regime(ctx);
    key.asid = alp_asid(ctx);
    key.vmid = ctx.virt ? ctx.hgatp_vmid : '0;
    key.core = core;
    key.enables = stage_enables_of(ctx);
    key.vpn = vpn;
    return key;
  endfunction

  // Set of a 4 KiB page at 128 sets, a smaller array using the low bits
  function automatic set_index_t set_of(vpn_t vpn, vmid_t vmid);
    return vpn[L2SetIndexWidth-1:0] ^ vmid[L2SetIndexWidth-1:0];
  endfunction

  // Host page-number bits compared at a page size
  function automatic ppn_t ppn_size_mask(page_size_e size);
    case (size)
      SIZE_64K:  return ~ppn_t'((1 << Shift64K) - 1);
      SIZE_2M:   return ~ppn_t'((1 << Shift2M) - 1);
      SIZE_1G:   return ~ppn_t'((1 << Shift1G) - 1);
      SIZE_512G: return ~ppn_t'((1 << Shift512G) - 1);
      SIZE_4K:   return '1;
      default:   return '1;
    endcase
  endfunction

  // XOR fold into a filter hash
  function automatic filter_hash_t fold_hash(entry_vpn_t value);
    filter_hash_t hash;
    hash = '0;
    for (int unsigned bit_index = 0; bit_index < EntryVpnWidth; bit_index++) begin
      hash[bit_index%FilterHashWidth] ^= value[bit_index];
    end
    return hash;
  endfunction

  // Hash of the leaf region that holds a page
  function automatic filter_hash_t leaf_hash_of(entry_vpn_t vpn, page_size_e leaf_size);
    case (leaf_size)
      SIZE_64K:  return fold_hash(vpn >> Shift64K);
      SIZE_2M:   return fold_hash(vpn >> Shift2M);
      SIZE_1G:   return fold_hash(vpn >> Shift1G);
      SIZE_512G: return fold_hash(vpn >> Shift512G);
      SIZE_4K:   return fold_hash(vpn);
      default:   return fold_hash(vpn);
    endcase
  endfunction

  function automatic filter_hash_t vmid_hash_of(vmid_t vmid);
    return fold_hash(entry_vpn_t'(vmid));
  endfunction

  // Guest region of a page, 512 GiB when the G-stage leaf is that wide and 1 GiB otherwise
  function automatic guest_region_t guest_region_of(vpn_t gpa_vpn, logic wide);
    guest_region_t region;
    region.wide = wide;
    region.hash = wide ? fold_hash(entry_vpn_t'(gpa_vpn[EntryVpnWidth-1:Shift512G])) :
        fold_hash(entry_vpn_t'(gpa_vpn[EntryVpnWidth-1:RegionLow]));
    return region;
  endfunction

  // GVMA address against an entry's guest region, at the entry's own width
  function automatic logic guest_region_hit(guest_region_t region, vpn_t op_vpn);
    return region.hash == guest_region_of(op_vpn, region.wide).hash;
  endfunction

  // Lookup compare, any_asid widens the ASID match for duplicate removal
  function automatic logic entry_hits(entry_t entry, lookup_key_t key, logic any_asid,
                                      logic shared_ids);
    logic page_match;
    logic asid_match;
    logic vmid_match;
    logic core_match;
    if (entry.regime == REGIME_BARE) begin
      page_match = ((entry.ppn ^ key.vpn[PpnWidth-1:0]) & ppn_size_mask(entry.size)) == '0;
    end else begin
      page_match = ((entry.vpn ^ key.vpn[EntryVpnWidth-1:0]) & alp_size_mask(entry.size)) == '0;
    end
    asid_match = !regime_has_asid(key.regime) || entry.global_page || any_asid ||
        entry.asid == key.asid;
    vmid_match = !regime_virtual(key.regime) || entry.vmid == key.vmid;
    core_match = shared_ids || key.regime == REGIME_BARE || entry.core == key.core;
    return entry.regime == key.regime && asid_match && vmid_match && core_match && page_match;
  endfunction

  // Same page, context and stage enables, for merging misses. A walk's result depends on the
  // enables, so misses of cores whose menvcfg or henvcfg differ never share one.
  function automatic logic same_key(lookup_key_t a, lookup_key_t b, logic shared_ids);
    return a.regime == b.regime && (!regime_has_asid(a.regime) || a.asid == b.asid) &&
        (!regime_virtual(a.regime) || a.vmid == b.vmid) &&
        (shared_ids || a.regime == REGIME_BARE || a.core == b.core) && a.enables == b.enables &&
        a.vpn == b.vpn;
  endfunction

  // A cached memory type other than PMA answers only a lookup whose stages all allow Svpbmt,
  // because the entry does not say which stage gave it. A lookup with the VS-stage PBMTE
  // clear and the G-stage one set therefore walks for such a page. Cached entries do not
  // depend on ADUE, because the A and D bits that they hold are those of memory.
  function automatic logic entry_serves(entry_t entry, lookup_key_t key);
    logic allowed;
    case (key.regime)
      REGIME_SINGLE: allowed = key.enables.vs_pbmte;
      REGIME_TWO: allowed = key.enables.vs_pbmte && key.enables.g_pbmte;
      REGIME_GONLY: allowed = key.enables.g_pbmte;
      default: allowed = 1'b1;
    endcase
    return entry.pbmt == PBMT_PMA || allowed;
  endfunction

  // Stores and AMOs need D set in every stage of the regime
  function automatic logic store_needs_walk(entry_t entry);
    case (entry.regime)
      REGIME_SINGLE: return !entry.vs_perm.d;
      REGIME_TWO: return !entry.vs_perm.d || !entry.g_perm.d;
      REGIME_GONLY: return !entry.g_perm.d;
      REGIME_BARE: return 1'b0;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic access_writes(access_e access);
    return access == ACC_STORE || access == ACC_AMO;
  endfunction

  // Host-physical range of an entry against an inclusive page range
  function automatic logic range_overlaps(ppn_t ppn, page_size_e size, ppn_t first, ppn_t last);
    ppn_t low;
    ppn_t high;
    low  = ppn & ppn_size_mask(size);
    high = ppn | ~ppn_size_mask(size);
    return low <= last && high >= first;
  endfunction

  function automatic logic inv_full_range(inv_t op);
    return op.op == INV_TAG_POLICY && op.hpa_first == '0 && op.hpa_last == '1;
  endfunction

  // Exact cover of a cached entry, GVMA by guest region hash
  function automatic logic inv_covers_entry(inv_t op, entry_t entry, guest_region_t guest_region);
    logic asid_match;
    logic addr_match;
    logic vmid_match;
    logic guest_match;
    asid_match = !op.asid_valid || (!entry.global_page && entry.asid == op.asid);
    addr_match = !op.addr_valid ||
        ((entry.vpn ^ op.vpn[EntryVpnWidth-1:0]) & alp_size_mask(entry.leaf_size)) == '0;
    vmid_match = !op.vmid_valid || entry.vmid == op.vmid;
    guest_match = !op.addr_valid || guest_region_hit(guest_region, op.vpn) ||
        (entry.regime == REGIME_GONLY && addr_match);
    case (op.op)
      INV_SFENCE_VMA: return entry.regime == REGIME_SINGLE && asid_match && addr_match;
      INV_HFENCE_VVMA: return entry.regime == REGIME_TWO && vmid_match && asid_match && addr_match;
      INV_HFENCE_GVMA: return regime_virtual(entry.regime) && vmid_match && guest_match;
      INV_TAG_POLICY: return range_overlaps(entry.ppn, entry.size, op.hpa_first, op.hpa_last);
      default: return 1'b1;
    endcase
  endfunction

  // Way entry from a leaf larger than 4 KiB whose region holds a page
  function automatic logic leaf_region_match(way_filter_t filter, entry_vpn_t vpn);
    return filter.leaf_size != SIZE_4K && filter.leaf_hash == leaf_hash_of(vpn, filter.leaf_size);
  endfunction

  // Flash clear of a way entry by its filter bits alone, given the entry's leaf-region and
  // VMID-hash compares against the operation
  function automatic logic inv_flash_way(inv_t op, way_filter_t filter, logic region_match,
                                         logic vmid_hash_match);
    logic by_address;
    logic vmid_match;
    logic guest_match;
    by_address = op.addr_valid ? region_match : !op.asid_valid;
    vmid_match = !op.vmid_valid || vmid_hash_match;
    guest_match = !op.addr_valid || guest_region_hit(filter.guest_region, op.vpn) ||
        (filter.regime == REGIME_GONLY && region_match);
    case (op.op)
      INV_SFENCE_VMA: return filter.regime == REGIME_SINGLE && by_address;
      INV_HFENCE_VVMA: return filter.regime == REGIME_TWO && vmid_match && by_address;
      INV_HFENCE_GVMA: return regime_virtual(filter.regime) && vmid_match && guest_match;
      INV_TAG_POLICY: return inv_full_range(op);
      default: return 1'b1;
    endcase
  endfunction

  // Piece of a larger leaf that a superpage install overlaps, given the same compares
  // against the install
  function automatic logic leaf_piece_of(way_filter_t piece, way_filter_t leaf, logic region_match,
                                         logic vmid_hash_match);
    return region_match && piece.regime == leaf.regime &&
        (!regime_virtual(leaf.regime) || vmid_hash_match);
  endfunction

  // Set reads that the flash clear leaves to do
  function automatic inv_read_e inv_read_of(inv_t op);
    case (op.op)
      INV_SFENCE_VMA:
      return op.addr_valid ? INV_READ_SET : (op.asid_valid ? INV_READ_SWEEP : INV_READ_NONE);
      INV_HFENCE_VVMA: begin
        if (op.addr_valid) return op.vmid_valid ? INV_READ_SET : INV_READ_SWEEP;
        return op.asid_valid ? INV_READ_SWEEP : INV_READ_NONE;
      end
      INV_HFENCE_GVMA: return INV_READ_NONE;
      INV_TAG_POLICY: return inv_full_range(op) ? INV_READ_NONE : INV_READ_SWEEP;
      default: return INV_READ_SWEEP;
    endcase
  endfunction

  function automatic set_index_t inv_set_of(inv_t op);
    return set_of(op.vpn, op.op == INV_HFENCE_VVMA ? op.vmid : '0);
  endfunction

  // Conservative overlap of an item in transit, before or after its leaf is known. The
  // address region is 1 GiB, or 512 GiB for a 512 GiB leaf or a leaf not yet known.
  function automatic logic inv_overlaps_item(inv_t op, transit_item_t item);
    logic asid_match;
    logic region_match;
    logic vmid_match;
    logic wide_region;
    asid_match = !op.asid_valid || item.global_page || item.key.asid == op.asid;
    wide_region = !item.has_leaf || item.leaf_size == SIZE_512G;
    region_match = !op.addr_valid || (wide_region ?
        item.key.vpn[VpnWidth-1:Shift512G] == op.vpn[VpnWidth-1:Shift512G] :
        item.key.vpn[VpnWidth-1:RegionLow] == op.vpn[VpnWidth-1:RegionLow]);
    vmid_match = !op.vmid_valid || item.key.vmid == op.vmid;
    case (op.op)
      INV_SFENCE_VMA: return item.key.regime == REGIME_SINGLE && asid_match && region_match;
      INV_HFENCE_VVMA:
      return item.key.regime == REGIME_TWO && vmid_match && asid_match && region_match;
      INV_HFENCE_GVMA: return regime_virtual(item.key.regime) && vmid_match;
      INV_TAG_POLICY:
      return !item.has_leaf || range_overlaps(item.ppn, item.size, op.hpa_first, op.hpa_last);
      default: return 1'b1;
    endcase
  endfunction

  // Entry of a way, with the page bits that the set index implies. Below 128 sets the
  // low page bits above the index are stored beside the way entry.
  function automatic entry_t way_to_entry(way_entry_t way, way_filter_t filter, set_index_t set,
                                          set_index_t stored_low, int unsigned set_bits);
    entry_t entry;
    set_index_t index_vmid;
    set_index_t mask;
    mask = set_index_t'((1 << set_bits) - 1);
    index_vmid = regime_virtual(filter.regime) ? way.vmid[L2SetIndexWidth-1:0] : '0;
    entry.regime = filter.regime;
    entry.global_page = way.global_page;
    entry.asid = way.asid;
    entry.vmid = way.vmid;
    entry.core = way.core;
    entry.vpn = {way.vpn_high, ((set ^ index_vmid) & mask) | (stored_low & ~mask)};
    entry.size = filter.size_64k ? SIZE_64K : SIZE_4K;
    entry.leaf_size = filter.leaf_size;
    entry.ppn = way.ppn;
    entry.vs_perm = way.vs_perm;
    entry.g_perm = way.g_perm;
    entry.pbmt = way.pbmt;
    entry.tag_attr = way.tag_attr;
    return entry;
  endfunction

  function automatic way_entry_t way_of(entry_t entry);
    way_entry_t way;
    way.global_page = entry.global_page;
    way.asid = entry.asid;
    way.vmid = entry.vmid;
    way.core = entry.core;
    way.vpn_high = entry.vpn[EntryVpnWidth-1:WayVpnLow];
    way.ppn = entry.ppn;
    way.vs_perm = entry.vs_perm;
    way.g_perm = entry.g_perm;
    way.pbmt = entry.pbmt;
    way.tag_attr = entry.tag_attr;
    return way;
  endfunction

  function automatic way_filter_t filter_of(entry_t entry, vpn_t gpa_vpn, logic g_leaf_512g);
    way_filter_t filter;
    filter.regime = entry.regime;
    filter.size_64k = entry.size == SIZE_64K;
    filter.leaf_size = entry.leaf_size;
    filter.leaf_hash = leaf_hash_of(entry.vpn, entry.leaf_size);
    filter.vmid_hash = vmid_hash_of(entry.vmid);
    filter.guest_region = guest_region_of(gpa_vpn, g_leaf_512g);
    return filter;
  endfunction

  // Answer for the looked-up page, low page bits taken from the request
  function automatic entry_t answer_of(entry_t entry, vpn_t vpn);
    entry_t answer;
    answer = entry;
    answer.vpn = vpn[EntryVpnWidth-1:0];
    answer.ppn = (entry.ppn & ppn_size_mask(entry.size)) |
        (vpn[PpnWidth-1:0] & ~ppn_size_mask(entry.size));
    return answer;
  endfunction

  // Epoch receipt window, an item one ahead comes from a holder that finished first
  function automatic logic epoch_too_old(epoch_t current, epoch_t item, int unsigned history);
    epoch_t behind;
    behind = current - item;
    return behind > epoch_t'(history) && behind != '1;
  endfunction

  // Four-way tree PLRU
  function automatic logic [1:0] plru4_victim(logic [2:0] bits);
    return bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
  endfunction

  function automatic logic [2:0] plru4_touch(logic [2:0] bits, logic [1:0] way);
    logic [2:0] next;
    next = bits;
    next[0] = !way[1];
    if (way[1]) next[2] = !way[0];
    else next[1] = !way[0];
    return next;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
