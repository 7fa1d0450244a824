// Walk scheduler definitions
package alp_walk_pkg;

  import alp_pkg::*;

  // Helpers take whole PTEs, requests and contexts and read a few fields of each
  // verilator lint_off UNUSEDSIGNAL

  // Page-table geometry
  localparam int unsigned PteWidth = 64;
  localparam int unsigned IndexWidth = 9;
  localparam int unsigned RootIndexWidth = IndexWidth + 2;
  localparam int unsigned PteOffsetWidth = 3;
  localparam int unsigned NapotBits = 4;
  localparam logic [NapotBits-1:0] NapotPattern = 4'b1000;
  localparam logic [LevelWidth-1:0] LevelTopNarrow = 2'd2;
  localparam logic [LevelWidth-1:0] LevelTopWide = 2'd3;

  // Address-range limits
  localparam int unsigned Sv39VaBits = 39;
  localparam int unsigned Sv48VaBits = 48;
  localparam int unsigned Sv39x4GpaBits = 41;
  localparam int unsigned Sv48x4GpaBits = 50;

  // Regime under which the G-stage caches keep their entries
  localparam regime_e GuestCacheRegime = REGIME_GONLY;

  // Output queues
  localparam int unsigned MemQueueDepth = 4;
  localparam int unsigned ResultQueueDepth = 4;

  // Restarts by invalidations after which a walk counts as starving
  localparam int unsigned StarvingRestarts = 4;

  // Steps a walk may take between two memory answers
  localparam int unsigned MaxStepsPerAccess = 4;

  typedef logic [PteWidth-1:0] pte_word_t;
  typedef logic [LevelWidth-1:0] level_t;
  typedef logic [IndexWidth-1:0] index_t;

  // Context phases
  typedef enum logic [2:0] {
    PH_IDLE      = 3'd0,
    PH_START     = 3'd1,
    PH_GLOOKUP   = 3'd2,
    PH_WAIT      = 3'd3,
    PH_DECODE    = 3'd4,
    PH_AMO_WAIT  = 3'd5,
    PH_AMO_CHECK = 3'd6
  } phase_e;

  // Why a guest-physical address is being translated
  typedef enum logic [1:0] {
    GP_TABLE_READ  = 2'd0,
    GP_TABLE_WRITE = 2'd1,
    GP_FINAL       = 2'd2
  } g_purpose_e;

  // Kinds of step
  typedef enum logic [2:0] {
    OP_BARE      = 3'd0,
    OP_VS_LOOKUP = 3'd1,
    OP_G_LOOKUP  = 3'd2,
    OP_DECODE    = 3'd3,
    OP_AMO_CHECK = 3'd4
  } step_op_e;

  // Walk caches
  typedef enum logic [1:0] {
    WC_VS_NONLEAF = 2'd0,
    WC_G_NONLEAF  = 2'd1,
    WC_G_LEAF     = 2'd2
  } wc_kind_e;

  typedef struct packed {
    regime_e regime;
    logic global_page;
    asid_t asid;
    vmid_t vmid;
    core_id_t core;
    logic wide;
    level_t level;
    logic napot;
    entry_vpn_t vpn;
  } wc_key_t;

  typedef struct packed {
    ppn_t  ppn;
    logic  r;
    logic  w;
    logic  x;
    logic  u;
    logic  a;
    logic  d;
    pbmt_e pbmt;
  } wc_data_t;

  // Leaf of a guest-physical translation
  typedef struct packed {
    ppn_t   ppn;
    level_t level;
    logic   napot;
    logic   r;
    logic   w;
    logic   x;
    logic   u;
    logic   a;
    logic   d;
    pbmt_e  pbmt;
  } g_leaf_t;

  // Walk context
  typedef struct packed {
    // Request
    slice_id_t slice;
    slice_miss_id_t miss_id;
    core_id_t core;
    vpn_t vpn;
    logic store;

    // Translation settings
    regime_e regime;
    logic user;
    logic sum;
    logic vs_wide;
    ppn_t vs_root;
    asid_t asid;
    vmid_t vmid;
    logic g_bare;
    logic g_wide;
    ppn_t g_root;
    logic vs_adue;
    logic g_adue;
    logic vs_pbmte;
    logic g_pbmte;

    // Progress
    phase_e phase;
    logic g_stage;
    g_purpose_e purpose;
    level_t vs_level;
    level_t g_level;
    logic global_page;
    paddr_t vs_pte_addr;
    vaddr_t gpa;
    paddr_t mem_addr;
    pte_word_t rsp_data;
    logic rsp_fault;

    // Leaves and updates
    pte_word_t vs_pte;
    pte_word_t g_pte;
    logic vs_upd_a;
    logic vs_upd_d;
    logic g_upd_a;
    logic g_upd_d;

    // Translation found so far
    ppn_t final_ppn;
    vpn_t gpa_vpn;
    page_size_e g_size;
    g_perm_t g_perm;
    pbmt_e g_pbmt;
    fault_t store_fault;
  } walk_ctx_t;

  // Checks of a PTE, computed one stage ahead of their use
  typedef struct packed {
    logic leaf;
    logic napot;
    logic bad;
    logic misaligned;
  } pte_flags_t;

  // Low page-number bits that a level (or a 64 KiB page) takes from the address
  function automatic entry_vpn_t level_mask(level_t level, logic napot);
    case (level)
      2'd0: return napot ? entry_vpn_t'({NapotBits{1'b1}}) : '0;
      2'd1: return entry_vpn_t'({IndexWidth{1'b1}});
      2'd2: return entry_vpn_t'({2 * IndexWidth{1'b1}});
      default: return entry_vpn_t'({3 * IndexWidth{1'b1}});
    endcase
  endfunction

  // Page size of a leaf
  function automatic page_size_e level_size(level_t level, logic napot);
    case (level)
      2'd0: return napot ? SIZE_64K : SIZE_4K;
      2'd1: return SIZE_2M;
      2'd2: return SIZE_1G;
      default: return SIZE_512G;
    endcase
  endfunction

  // Largest piece of a leaf that one entry holds
  function automatic page_size_e entry_size(page_size_e size);
    return (size > SIZE_1G) ? SIZE_1G : size;
  endfunction

  function automatic page_size_e smaller_size(page_size_e first, page_size_e second);
    return (first < second) ? first : second;
  endfunction

  // Table index of a level
  function automatic index_t table_index(entry_vpn_t vpn, level_t level);
    case (level)
      2'd0: return vpn[0+:IndexWidth];
      2'd1: return vpn[IndexWidth+:IndexWidth];
      2'd2: return vpn[2*IndexWidth+:IndexWidth];
      default: return vpn[3*IndexWidth+:IndexWidth];
    endcase
  endfunction

  // PTE address inside a table
  function automatic paddr_t pte_address(ppn_t table_ppn, index_t index);
    return {table_ppn, index, {PteOffsetWidth{1'b0}}};
  endfunction

  // Root PTE address of a G-stage table, whose root is 16 KiB with PPN[1:0] reading as zero
  function automatic paddr_t g_root_address(ppn_t root, entry_vpn_t gpa_vpn, logic wide);
    logic [RootIndexWidth-1:0] index;
    index = wide ? gpa_vpn[3*IndexWidth+:RootIndexWidth] : gpa_vpn[2*IndexWidth+:RootIndexWidth];
    return {root[PpnWidth-1:2], index, {PteOffsetWidth{1'b0}}};
  endfunction

  // Host page of the looked-up 4 KiB page inside a leaf
  function automatic ppn_t page_in_leaf(ppn_t leaf_ppn, entry_vpn_t vpn, entry_vpn_t mask);
    ppn_t wide_mask;
    wide_mask = ppn_t'(mask);
    return (leaf_ppn & ~wide_mask) | (ppn_t'(vpn) & wide_mask);
  endfunction

  // Store permission of a first-stage leaf
  function automatic logic store_allowed(pte_t pte, logic user, logic sum);
    return pte.w && (user ? pte.u : (!pte.u || sum));
  endfunction

  // Guest-physical address that a first-stage decode of a two-stage walk moves on to: the next
  // table, the leaf's own PTE for its A or D update, or the final page
  function automatic vaddr_t decode_gpa(walk_ctx_t walk);
    pte_t pte;
    entry_vpn_t va_vpn;
    pte = pte_t'(walk.rsp_data);
    va_vpn = walk.vpn[EntryVpnWidth-1:0];
    if (!pte.r && !pte.x) begin
      return vaddr_t'(pte_address(pte.ppn, table_index(va_vpn, walk.vs_level - 1'b1)));
    end
    if (!pte.a || (walk.store && !pte.d && walk.vs_adue &&
                   store_allowed(pte, walk.user, walk.sum))) begin
      return vaddr_t'(walk.vs_pte_addr);
    end
    return vaddr_t'({
      page_in_leaf(pte.ppn, va_vpn, level_mask(walk.vs_level, pte.n)), {PageOffsetWidth{1'b0}}
    });
  endfunction

  // Sv39 or Sv48 canonical form of a virtual page number
  function automatic logic va_canonical(vpn_t vpn, logic wide);
    localparam int unsigned NarrowSign = Sv39VaBits - 1 - PageOffsetWidth;
    localparam int unsigned WideSign = Sv48VaBits - 1 - PageOffsetWidth;
    if (wide) return &vpn[VpnWidth-1:WideSign] || ~|vpn[VpnWidth-1:WideSign];
    return &vpn[VpnWidth-1:NarrowSign] || ~|vpn[VpnWidth-1:NarrowSign];
  endfunction

  // Guest-physical address inside the Sv39x4 or Sv48x4 range
  function automatic logic gpa_in_range(vaddr_t gpa, logic wide);
    return wide ? (gpa >> Sv48x4GpaBits) == '0 : (gpa >> Sv39x4GpaBits) == '0;
  endfunction

  // Physical address inside the supported width
  function automatic logic pa_in_range(vaddr_t address);
    return (address >> PaWidth) == '0;
  endfunction

  // PTE with A, and D if asked, set
  function automatic pte_word_t pte_updated(pte_word_t pte, logic set_a, logic set_d);
    pte_t fields;
    fields   = pte_t'(pte);
    fields.a = fields.a | set_a;
    fields.d = fields.d | set_d;
    return pte_word_t'(fields);
  endfunction

  // Encoding, reserved-bit and alignment checks of a PTE
  function automatic pte_flags_t pte_check(pte_word_t word, level_t level, logic pbmte);
    pte_t pte;
    pte_flags_t flags;
    logic encoding_bad;
    logic nonleaf_bad;
    logic pbmt_bad;
    logic napot_bad;
    pte = pte_t'(word);
    flags.leaf = pte.r || pte.x;
    flags.napot = pte.n;

    // Invalid, W without R, and the reserved bits 60:54
    encoding_bad = !pte.v || (pte.w && !pte.r) || pte.reserved != '0;

    // D, A, U, N and PBMT are reserved in a pointer
    nonleaf_bad = !flags.leaf && (pte.d || pte.a || pte.u || pte.n || pte.pbmt != PBMT_PMA);

    // Reserved PBMT, or any PBMT while Svpbmt is off
    pbmt_bad = flags.leaf && (pte.pbmt == PBMT_RSV || (pte.pbmt != PBMT_PMA && !pbmte));

    // Only the 64 KiB encoding, and only at level 0
    napot_bad = flags.leaf && pte.n && (level != '0 || pte.ppn[NapotBits-1:0] != NapotPattern);

    flags.bad = encoding_bad || nonleaf_bad || pbmt_bad || napot_bad;
    flags.misaligned = flags.leaf && (pte.ppn & ppn_t'(level_mask(level, 1'b0))) != '0;
    return flags;
  endfunction

  // Context of a new walk
  function automatic walk_ctx_t ctx_from_request(walk_req_t request);
    walk_ctx_t walk;
    regime_e   regime;
    regime = alp_regime(request.ctx);
    walk = '0;
    walk.slice = request.slice;
    walk.miss_id = request.miss_id;
    walk.core = request.core;
    walk.vpn = request.vpn;
    walk.store = request.access == ACC_STORE || request.access == ACC_AMO;
    walk.regime = regime;
    walk.user = request.ctx.priv == PRIV_U;
    walk.sum = request.ctx.virt ? request.ctx.vs_sum : request.ctx.sum;
    walk.vs_wide = request.ctx.virt ? request.ctx.vsatp_mode == AtpSv48 :
        request.ctx.satp_mode == AtpSv48;
    walk.vs_root = request.ctx.virt ? request.ctx.vsatp_ppn : request.ctx.satp_ppn;
    walk.asid = (regime == REGIME_SINGLE || regime == REGIME_TWO) ? alp_asid(request.ctx) : '0;
    walk.vmid = request.ctx.virt ? request.ctx.hgatp_vmid : '0;
    walk.g_bare = request.ctx.hgatp_mode == AtpBare;
    walk.g_wide = request.ctx.hgatp_mode == AtpSv48;
    walk.g_root = request.ctx.hgatp_ppn;
    walk.vs_adue = request.ctx.virt ? request.ctx.vs_adue : request.ctx.adue;
    walk.g_adue = request.ctx.adue;
    walk.vs_pbmte = request.ctx.virt ? request.ctx.vs_pbmte : request.ctx.pbmte;
    walk.g_pbmte = request.ctx.pbmte;
    return walk;
  endfunction

  // Context sent back to the first step, keeping only the request and its settings
  function automatic walk_ctx_t ctx_restarted(walk_ctx_t walk);
    walk_ctx_t fresh;
    fresh = walk;
    fresh.phase = PH_START;
    fresh.g_stage = 1'b0;
    fresh.purpose = GP_FINAL;
    fresh.vs_level = '0;
    fresh.g_level = '0;
    fresh.global_page = 1'b0;
    fresh.vs_pte_addr = '0;
    fresh.gpa = {walk.vpn, {PageOffsetWidth{1'b0}}};
    fresh.mem_addr = '0;
    fresh.rsp_data = '0;
    fresh.rsp_fault = 1'b0;
    fresh.vs_pte = '0;
    fresh.g_pte = '0;
    fresh.vs_upd_a = 1'b0;
    fresh.vs_upd_d = 1'b0;
    fresh.g_upd_a = 1'b0;
    fresh.g_upd_d = 1'b0;
    fresh.final_ppn = '0;
    fresh.gpa_vpn = (walk.regime == REGIME_GONLY) ? walk.vpn : '0;
    fresh.g_size = SIZE_1G;
    fresh.g_perm = '1;
    fresh.g_pbmt = PBMT_PMA;
    fresh.store_fault = '0;
    return fresh;
  endfunction

  // Step a walk takes in its phase
  function automatic step_op_e step_of(walk_ctx_t walk);
    case (walk.phase)
      PH_START: begin
        if (walk.regime == REGIME_BARE) return OP_BARE;
        if (walk.regime == REGIME_GONLY) return OP_G_LOOKUP;
        return OP_VS_LOOKUP;
      end
      PH_GLOOKUP: return OP_G_LOOKUP;
      PH_AMO_CHECK: return OP_AMO_CHECK;
      default: return OP_DECODE;
    endcase
  endfunction

  function automatic logic phase_steps(phase_e phase);
    return phase == PH_START || phase == PH_GLOOKUP || phase == PH_DECODE || phase == PH_AMO_CHECK;
  endfunction

  // Walks that an invalidation may touch, decided conservatively before the leaf is known
  // An Sv48 first stage may end in a 512 GiB leaf, so its walks compare the 512 GiB region
  function automatic logic walk_overlaps(inv_t inv, walk_ctx_t walk);
    logic same_region;
    logic same_wide_region;
    logic same_asid;
    logic same_vmid;
    same_wide_region = inv.vpn[VpnWidth-1:3*IndexWidth] == walk.vpn[VpnWidth-1:3*IndexWidth];
    same_region = !inv.addr_valid || (same_wide_region && (walk.vs_wide ||
        inv.vpn[3*IndexWidth-1:2*IndexWidth] == walk.vpn[3*IndexWidth-1:2*IndexWidth]));
    same_asid = !inv.asid_valid || inv.asid == walk.asid;
    same_vmid = !inv.vmid_valid || inv.vmid == walk.vmid;
    case (inv.op)
      INV_SFENCE_VMA: return walk.regime == REGIME_SINGLE && same_asid && same_region;
      INV_HFENCE_VVMA: return walk.regime == REGIME_TWO && same_vmid && same_asid && same_region;
      INV_HFENCE_GVMA:
      return (walk.regime == REGIME_TWO || walk.regime == REGIME_GONLY) && same_vmid;
      default: return 1'b1;
    endcase
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
