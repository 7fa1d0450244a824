// L2 slice testbench reference
package slice_tb_pkg;
  import alp_pkg::*;

  // Contexts the cores use
  localparam int CtxSingleA = 0;
  localparam int CtxSingleB = 1;
  localparam int CtxTwoA = 2;
  localparam int CtxTwoB = 3;
  localparam int CtxGOnly = 4;
  localparam int CtxBare = 5;
  localparam int NumCtx = 6;

  localparam vmid_t VmidA = 14'd3;
  localparam vmid_t VmidB = 14'h45;
  localparam int EpochWindow = 4;
  localparam int SpreadLeaves = 16;

  // Leaf pools, each seen by a set of contexts
  localparam int PoolGlobal = 0;
  localparam int PoolAsid1 = 1;
  localparam int PoolAsid2 = 2;
  localparam int PoolVmA = 3;
  localparam int PoolVmB = 4;
  localparam int PoolGuest = 5;
  localparam int PoolBare = 6;
  localparam int NumPools = 7;

  function automatic int pages_of(page_size_e size);
    case (size)
      SIZE_64K:  return 16;
      SIZE_2M:   return 512;
      SIZE_1G:   return 1 << 18;
      SIZE_512G: return 1 << 27;
      default:   return 1;
    endcase
  endfunction

  function automatic vpn_t align(vpn_t vpn, page_size_e size);
    return vpn & ~(vpn_t'(pages_of(size)) - 1'b1);
  endfunction

  function automatic bit writes(access_e access);
    return access == ACC_STORE || access == ACC_AMO;
  endfunction

  function automatic bit is_virtual(regime_e regime);
    return regime == REGIME_TWO || regime == REGIME_GONLY;
  endfunction

  function automatic bit has_asid(regime_e regime);
    return regime == REGIME_SINGLE || regime == REGIME_TWO;
  endfunction

  // Translation state of a context
  function automatic xlate_ctx_t make_ctx(int kind, bit adue);
    xlate_ctx_t ctx;
    ctx = '0;
    ctx.priv = PRIV_S;
    ctx.adue = adue;
    ctx.vs_adue = adue;
    ctx.satp_mode = AtpSv39;
    ctx.satp_ppn = 44'h123;
    case (kind)
      CtxSingleA: ctx.satp_asid = 16'd1;
      CtxSingleB: ctx.satp_asid = 16'd2;
      CtxTwoA, CtxTwoB, CtxGOnly: begin
        ctx.virt = 1'b1;
        ctx.satp_asid = 16'd7;
        ctx.vsatp_mode = (kind == CtxGOnly) ? AtpBare : AtpSv39;
        ctx.vsatp_asid = 16'd1;
        ctx.vsatp_ppn = 44'h456;
        ctx.hgatp_mode = AtpSv39;
        ctx.hgatp_vmid = (kind == CtxTwoB) ? VmidB : VmidA;
        ctx.hgatp_ppn = 44'h789;
      end
      default: ctx.priv = PRIV_M;
    endcase
    return ctx;
  endfunction

  function automatic bit pool_visible(int pool, int kind);
    case (pool)
      PoolGlobal: return kind == CtxSingleA || kind == CtxSingleB;
      PoolAsid1: return kind == CtxSingleA;
      PoolAsid2: return kind == CtxSingleB;
      PoolVmA: return kind == CtxTwoA;
      PoolVmB: return kind == CtxTwoB;
      PoolGuest: return kind == CtxGOnly;
      default: return kind == CtxBare;
    endcase
  endfunction

  // One leaf PTE and its history
  class tb_leaf;
    int id;
    int pool;
    regime_e regime;
    bit global_page;
    asid_t asid;
    vmid_t vmid;
    vpn_t base;
    page_size_e leaf_size;
    vpn_t gpa_base;
    bit fault;
    int version;
    bit vs_d;
    bit g_d;
    bit user;
    longint revoked_at[int];

    function int pages();
      return pages_of(leaf_size);
    endfunction

    function bit holds(vpn_t vpn);
      return vpn >= base && vpn < base + vpn_t'(pages());
    endfunction

    function bit holds_gpa(vpn_t gpa);
      return gpa >= gpa_base && gpa < gpa_base + vpn_t'(pages());
    endfunction

    // Size of the cached piece, smaller than the leaf in some versions
    function page_size_e piece(int ver);
      case (leaf_size)
        SIZE_64K:  return ((ver + id) % 2 == 0) ? SIZE_64K : SIZE_4K;
        SIZE_2M:   return ((ver + id) % 3 == 0) ? SIZE_4K : SIZE_2M;
        SIZE_1G:   return ((ver + id) % 2 == 0) ? SIZE_1G : SIZE_2M;
        SIZE_512G: return ((ver + id) % 2 == 0) ? SIZE_1G : SIZE_4K;
        default:   return SIZE_4K;
      endcase
    endfunction

    function ppn_t ppn_of(vpn_t vpn, int ver);
      if (regime == REGIME_BARE) return vpn[PpnWidth-1:0];
      if (leaf_size == SIZE_512G) begin
        return (ppn_t'(1) << 43) | (ppn_t'(id[9:0]) << 32) | (ppn_t'(ver[4:0]) << 27) |
            ppn_t'(vpn - base);
      end
      return (ppn_t'(1) << 40) | (ppn_t'(id) << 24) | (ppn_t'(ver[5:0]) << 18) | ppn_t'(vpn - base);
    endfunction

    function tag_attr_t tag_of(int ver);
      tag_attr_t attr;
      attr.mode = tag_mode_e'((id + ver) % 4);
      attr.granule = tag_granule_e'((id + ver) % 3);
      attr.storage = ver[0];
      return attr;
    endfunction

    function vpn_t gpa_of(vpn_t vpn);
      return gpa_base + (vpn - base);
    endfunction

    function bit allowed(int ver, longint now);
      if (ver == version) return 1'b1;
      if (ver > version || ver < 0) return 1'b0;
      return !revoked_at.exists(ver) || revoked_at[ver] > now;
    endfunction

    // Host range of the piece that holds a page
    function void piece_range(vpn_t vpn, int ver, output ppn_t first, output ppn_t last);
      vpn_t start;
      start = align(vpn, piece(ver));
      if (align(vpn, piece(ver)) < base) start = base;
      first = ppn_of(start, ver);
      last  = first + ppn_t'(pages_of(piece(ver))) - 1'b1;
    endfunction
  endclass

  // The page tables of every context
  class tb_world;
    tb_leaf leaves[$];
    int hot[$];

    function void add(int pool, vpn_t base, page_size_e size, bit fault);
      tb_leaf leaf;
      leaf = new();
      leaf.id = leaves.size();
      leaf.pool = pool;
      leaf.leaf_size = size;
      leaf.base = align(base, size);
      leaf.fault = fault;
      leaf.version = 0;
      leaf.vs_d = $urandom_range(1) != 0;
      leaf.g_d = $urandom_range(3) != 0;
      leaf.global_page = pool == PoolGlobal;
      leaf.asid = (pool == PoolAsid2) ? 16'd2 : 16'd1;
      leaf.vmid = (pool == PoolVmB) ? VmidB : ((pool == PoolVmA || pool == PoolGuest) ? VmidA : '0);
      case (pool)
        PoolGlobal, PoolAsid1, PoolAsid2: leaf.regime = REGIME_SINGLE;
        PoolVmA, PoolVmB: leaf.regime = REGIME_TWO;
        PoolGuest: leaf.regime = REGIME_GONLY;
        default: leaf.regime = REGIME_BARE;
      endcase
      leaf.gpa_base = (leaf.regime == REGIME_GONLY) ? leaf.base :
          align(leaf.base + 52'h20_0000 + 52'(leaf.id) * 52'h4_0000, size);
      leaves.push_back(leaf);
    endfunction

    // Leaves in a few windows, so that sets, regions and pools collide
    function void build();
      vpn_t window;
      vpn_t region2;
      leaves.delete();
      window  = 52'h4_0000;
      region2 = 52'h8_0000;
      for (int pool = PoolAsid1; pool <= PoolGuest; pool++) begin
        add(pool, window + 0, SIZE_4K, 0);
        add(pool, window + 1, SIZE_4K, 0);
        add(pool, window + 128, SIZE_4K, 0);
        add(pool, window + 256, SIZE_4K, 0);
        add(pool, window + 130, SIZE_4K, 1);
        add(pool, window + 'h400, SIZE_64K, 0);
        add(pool, window + 'h490, SIZE_64K, 0);
        add(pool, window + 'h1000, SIZE_2M, 0);
        add(pool, window + 'h1200, SIZE_2M, 0);
        add(pool, region2, SIZE_1G, 0);
      end
      for (int nth = 0; nth < SpreadLeaves; nth++) begin
        add(PoolAsid1, window + 'h8000 + vpn_t'(nth * 17), SIZE_4K, 0);
        add(PoolAsid2, window + 'h8000 + vpn_t'(nth * 17), SIZE_4K, 0);
        add(PoolVmA, window + 'h8000 + vpn_t'(nth * 17), SIZE_4K, 0);
      end
      add(PoolGlobal, window + 'h3000, SIZE_4K, 0);
      add(PoolGlobal, window + 'h3080, SIZE_4K, 0);
      add(PoolGlobal, window + 'h3400, SIZE_64K, 0);
      add(PoolGlobal, window + 'h3800, SIZE_2M, 0);
      add(PoolBare, 52'h10_0000, SIZE_4K, 0);
      add(PoolBare, 52'h10_0080, SIZE_4K, 0);
      add(PoolBare, 52'h10_0200, SIZE_2M, 0);
      add(PoolBare, 52'h10_0400, SIZE_2M, 0);
      hot.delete();
    endfunction

    function tb_leaf find(int kind, vpn_t vpn);
      foreach (leaves[index]) begin
        if (pool_visible(leaves[index].pool, kind) && leaves[index].holds(vpn))
          return leaves[index];
      end
      return null;
    endfunction

    function tb_leaf pick_leaf(int kind);
      tb_leaf choice[$];
      foreach (leaves[index]) begin
        if (pool_visible(leaves[index].pool, kind)) choice.push_back(leaves[index]);
      end
      return choice[$urandom_range(choice.size()-1)];
    endfunction

    // Pages near the start of a leaf, so that pieces are shared
    function vpn_t pick_page(tb_leaf leaf);
      int span;
      span = leaf.pages() > 40 ? 40 : leaf.pages();
      if (leaf.leaf_size == SIZE_1G && $urandom_range(3) == 0) return leaf.base + 52'h201;
      if (leaf.leaf_size == SIZE_512G) begin
        return leaf.base + (vpn_t'($urandom_range(3)) << 18) + vpn_t'($urandom_range(span - 1));
      end
      return leaf.base + vpn_t'($urandom_range(span - 1));
    endfunction
  endclass

  // Tree PLRU of one fully associative array or set, places numbered left to right.
  // A free place is taken lowest first.
  class tb_plru;
    int places;
    int levels;
    bit upper_last[];
    int owner[];

    function new(int count);
      places = count;
      levels = $clog2(count);
      upper_last = new[count];
      owner = new[count];
      foreach (owner[place]) owner[place] = -1;
    endfunction

    // Mark every node on the path as last used towards this place
    function void touch(int place);
      int node;
      node = 1;
      for (int level = levels - 1; level >= 0; level--) begin
        bit upper;
        upper = place[level];
        upper_last[node] = upper;
        node = 2 * node + int'(upper);
      end
    endfunction

    // Follow every node away from its last used half
    function int victim();
      int node;
      int place;
      node  = 1;
      place = 0;
      for (int level = 0; level < levels; level++) begin
        bit upper;
        upper = !upper_last[node];
        place = 2 * place + int'(upper);
        node  = 2 * node + int'(upper);
      end
      return place;
    endfunction

    // Look up a key, installing it on a miss, and tell whether it hit
    function bit lookup(int key);
      int place;
      place = -1;
      foreach (owner[index]) if (owner[index] == key) place = index;
      if (place >= 0) begin
        touch(place);
        return 1'b1;
      end
      foreach (owner[index]) if (owner[index] < 0 && place < 0) place = index;
      if (place < 0) place = victim();
      owner[place] = key;
      touch(place);
      return 1'b0;
    endfunction
  endclass

  // A translation that the slice may hold
  typedef struct {
    int leaf_id;
    int version;
    vpn_t piece_base;
    page_size_e piece;
    regime_e regime;
    bit global_page;
    asid_t asid;
    vmid_t vmid;
    core_id_t core;
    epoch_t epoch;
  } held_t;

  // Exact cover of a held translation, as the invalidation rules define it
  function automatic bit covers(inv_t op, held_t held, tb_leaf leaf);
    ppn_t first;
    ppn_t last;
    bit   asid_match;
    bit   vmid_match;
    bit   addr_match;
    bit   gpa_match;
    asid_match = !op.asid_valid || (!held.global_page && held.asid == op.asid);
    vmid_match = !op.vmid_valid || held.vmid == op.vmid;
    addr_match = !op.addr_valid || leaf.holds(op.vpn);
    gpa_match = !op.addr_valid || leaf.holds_gpa(op.vpn);
    first = leaf.ppn_of(held.piece_base, held.version);
    last = first + ppn_t'(pages_of(held.piece)) - 1'b1;
    case (op.op)
      INV_SFENCE_VMA: return held.regime == REGIME_SINGLE && asid_match && addr_match;
      INV_HFENCE_VVMA: return held.regime == REGIME_TWO && vmid_match && asid_match && addr_match;
      INV_HFENCE_GVMA: return is_virtual(held.regime) && vmid_match && gpa_match;
      default: return first <= op.hpa_last && last >= op.hpa_first;
    endcase
  endfunction

  // A translation in transit, as the overlap rules see it
  typedef struct {
    regime_e regime;
    asid_t asid;
    bit global_page;
    vmid_t vmid;
    vpn_t vpn;
    bit has_range;
    page_size_e leaf_size;
    ppn_t first;
    ppn_t last;
  } transit_t;

  function automatic transit_t transit_of(xlate_ctx_t ctx, vpn_t vpn, bit has_leaf, entry_t entry);
    transit_t item;
    item.regime = alp_regime(ctx);
    item.asid = alp_asid(ctx);
    item.vmid = ctx.virt ? ctx.hgatp_vmid : '0;
    item.vpn = vpn;
    item.global_page = !has_leaf || entry.global_page;
    item.has_range = has_leaf;
    item.leaf_size = entry.leaf_size;
    item.first = entry.ppn & ~(ppn_t'(pages_of(entry.size)) - 1'b1);
    item.last = item.first + ppn_t'(pages_of(entry.size)) - 1'b1;
    return item;
  endfunction

  // Conservative overlap of an item in transit, by 1 GiB region, or by 512 GiB region
  // where the leaf is that large or not known
  function automatic bit overlaps(inv_t op, transit_t item);
    bit asid_match;
    bit region_match;
    bit vmid_match;
    int region_shift;
    region_shift = (!item.has_range || item.leaf_size == SIZE_512G) ? 27 : 18;
    asid_match   = !op.asid_valid || item.global_page || item.asid == op.asid;
    region_match = !op.addr_valid || (item.vpn >> region_shift) == (op.vpn >> region_shift);
    vmid_match   = !op.vmid_valid || item.vmid == op.vmid;
    case (op.op)
      INV_SFENCE_VMA: return item.regime == REGIME_SINGLE && asid_match && region_match;
      INV_HFENCE_VVMA: return item.regime == REGIME_TWO && vmid_match && asid_match && region_match;
      INV_HFENCE_GVMA: return is_virtual(item.regime) && vmid_match;
      default: return !item.has_range || (item.first <= op.hpa_last && item.last >= op.hpa_first);
    endcase
  endfunction

  // Store check of the core front end, from the ISA: privilege against U, SUM of the
  // stage's own status register, R and W in every stage of the regime
  function automatic bit store_permitted(entry_t entry, xlate_ctx_t ctx);
    bit user;
    bit sum;
    bit vs_ok;
    bit g_ok;
    user = ctx.priv == PRIV_U;
    sum = entry.regime == REGIME_TWO ? ctx.vs_sum : ctx.sum;
    vs_ok = entry.vs_perm.r && entry.vs_perm.w &&
        (user ? entry.vs_perm.u : (!entry.vs_perm.u || sum));
    g_ok = entry.g_perm.r && entry.g_perm.w;
    case (entry.regime)
      REGIME_SINGLE: return vs_ok;
      REGIME_TWO: return vs_ok && g_ok;
      REGIME_GONLY: return g_ok;
      default: return 1'b1;
    endcase
  endfunction

  // Merge rule of store misses: the walk of a supervisor store with SUM set is refused only
  // where every store is, other walks serve stores of their own privilege and SUM
  function automatic bit store_walk_serves(xlate_ctx_t walked, xlate_ctx_t other);
    regime_e regime;
    bit walked_user;
    bit walked_sum;
    bit other_user;
    bit other_sum;
    regime = alp_regime(walked);
    if (regime != REGIME_SINGLE && regime != REGIME_TWO) return 1'b1;
    walked_user = walked.priv == PRIV_U;
    other_user  = other.priv == PRIV_U;
    walked_sum  = regime == REGIME_TWO ? walked.vs_sum : walked.sum;
    other_sum   = regime == REGIME_TWO ? other.vs_sum : other.sum;
    if (walked_user) return other_user;
    return walked_sum || (!other_user && !other_sum);
  endfunction

  function automatic bit epoch_after(epoch_t a, epoch_t b);
    epoch_t diff;
    diff = a - b;
    return diff != 0 && diff < 128;
  endfunction

  function automatic bit epoch_stale(epoch_t current, epoch_t item);
    epoch_t diff;
    diff = current - item;
    return diff > epoch_t'(EpochWindow) && diff != 8'hff;
  endfunction

endpackage
