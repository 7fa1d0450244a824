// Alappuzha-TLB shared definitions
package alp_pkg;

  // Fixed widths
  localparam int unsigned XlenWidth = 64;
  localparam int unsigned PaWidth = 56;
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned PpnWidth = PaWidth - PageOffsetWidth;
  localparam int unsigned VpnWidth = XlenWidth - PageOffsetWidth;
  localparam int unsigned EntryVpnWidth = 38;
  localparam int unsigned AsidWidth = 16;
  localparam int unsigned VmidWidth = 14;
  localparam int unsigned EpochWidth = 8;
  localparam int unsigned AtpModeWidth = 4;
  localparam int unsigned LevelWidth = 2;
  localparam int unsigned CauseWidth = 5;
  localparam int unsigned ReqTagWidth = 8;
  localparam int unsigned FenceIdWidth = 4;

  // Configuration limits
  localparam int unsigned MaxCores = 8;
  localparam int unsigned MaxSlices = 4;
  localparam int unsigned MaxWalkers = 16;
  localparam int unsigned MaxDtlbEntries = 64;
  localparam int unsigned MinDtlbEntries = 16;
  localparam int unsigned L1MissPerTlb = 4;
  localparam int unsigned DtlbLookupPorts = 2;
  localparam int unsigned ItlbLookupPorts = 1;
  localparam int unsigned CoreIdWidth = $clog2(MaxCores);
  localparam int unsigned SliceIdWidth = $clog2(MaxSlices);
  localparam int unsigned WalkerIdWidth = $clog2(MaxWalkers);
  localparam int unsigned L1MissIdWidth = $clog2(2 * L1MissPerTlb);
  localparam int unsigned L1MissMaskWidth = 2 * L1MissPerTlb;
  localparam int unsigned SliceMissIdWidth = 3;
  localparam int unsigned MemSrcIdWidth = 5;
  localparam int unsigned AxiIdWidth = 5;
  localparam int unsigned AxiAddrWidth = PaWidth;
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned ApbAddrWidth = 12;
  localparam int unsigned ApbDataWidth = 32;
  localparam int unsigned BusyCountWidth = $clog2(MaxWalkers + 1);

  // Configuration struct
  typedef struct packed {
    int unsigned NumCores;
    int unsigned NumSlices;
    int unsigned NumWalkers;
    int unsigned DtlbEntries;
    int unsigned ItlbEntries;
    int unsigned L1MissEntries;
    int unsigned RespWaitEntries;
    int unsigned L2Sets;
    int unsigned L2Ways;
    int unsigned SuperEntries;
    int unsigned SliceMissEntries;
    int unsigned VsNonLeafEntries;
    int unsigned GNonLeafEntries;
    int unsigned GLeafEntries;
    int unsigned TagContexts;
    int unsigned TagCacheEntries;
    int unsigned AxiIds;
    int unsigned LinkDepth;
    int unsigned InvHistory;
    int unsigned FenceQueueDepth;
    int unsigned CmdQueueDepth;
  } alp_cfg_t;

  localparam alp_cfg_t AlpDefaultCfg = '{
      NumCores: 8,
      NumSlices: 4,
      NumWalkers: 16,
      DtlbEntries: 48,
      ItlbEntries: 32,
      L1MissEntries: L1MissPerTlb,
      RespWaitEntries: 16,
      L2Sets: 128,
      L2Ways: 4,
      SuperEntries: 32,
      SliceMissEntries: 8,
      VsNonLeafEntries: 32,
      GNonLeafEntries: 32,
      GLeafEntries: 128,
      TagContexts: 8,
      TagCacheEntries: 64,
      AxiIds: 32,
      LinkDepth: 2,
      InvHistory: 4,
      FenceQueueDepth: 4,
      CmdQueueDepth: 4
  };

  // Check a configuration against the supported ranges
  function automatic bit alp_cfg_legal(alp_cfg_t cfg);
    return cfg.NumCores >= 1 && cfg.NumCores <= MaxCores &&
        (cfg.NumSlices == 1 || cfg.NumSlices == 2 || cfg.NumSlices == 4) &&
        cfg.NumWalkers >= 4 && cfg.NumWalkers <= MaxWalkers &&
        cfg.DtlbEntries >= MinDtlbEntries && cfg.DtlbEntries <= MaxDtlbEntries &&
        cfg.L1MissEntries == L1MissPerTlb &&
        cfg.SliceMissEntries <= (1 << SliceMissIdWidth) &&
        cfg.AxiIds <= (1 << AxiIdWidth) &&
        cfg.TagContexts <= (1 << (MemSrcIdWidth - 1)) &&
        cfg.NumWalkers <= (1 << (MemSrcIdWidth - 1));
  endfunction

  // Basic types
  typedef logic [XlenWidth-1:0] vaddr_t;
  typedef logic [PaWidth-1:0] paddr_t;
  typedef logic [PpnWidth-1:0] ppn_t;
  typedef logic [VpnWidth-1:0] vpn_t;
  typedef logic [EntryVpnWidth-1:0] entry_vpn_t;
  typedef logic [AsidWidth-1:0] asid_t;
  typedef logic [VmidWidth-1:0] vmid_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [CoreIdWidth-1:0] core_id_t;
  typedef logic [SliceIdWidth-1:0] slice_id_t;
  typedef logic [WalkerIdWidth-1:0] walker_id_t;
  typedef logic [L1MissIdWidth-1:0] l1_miss_id_t;
  typedef logic [L1MissMaskWidth-1:0] l1_miss_mask_t;
  typedef logic [SliceMissIdWidth-1:0] slice_miss_id_t;
  typedef logic [MemSrcIdWidth-1:0] mem_src_id_t;
  typedef logic [ReqTagWidth-1:0] req_tag_t;
  typedef logic [FenceIdWidth-1:0] fence_id_t;
  typedef logic [AtpModeWidth-1:0] atp_mode_t;
  typedef logic [AxiIdWidth-1:0] axi_id_t;

  // Privilege levels
  typedef enum logic [1:0] {
    PRIV_U = 2'b00,
    PRIV_S = 2'b01,
    PRIV_M = 2'b11
  } priv_e;

  // Access kinds
  typedef enum logic [1:0] {
    ACC_LOAD  = 2'd0,
    ACC_STORE = 2'd1,
    ACC_AMO   = 2'd2,
    ACC_FETCH = 2'd3
  } access_e;

  // Translation regimes
  typedef enum logic [1:0] {
    REGIME_BARE   = 2'd0,
    REGIME_SINGLE = 2'd1,
    REGIME_TWO    = 2'd2,
    REGIME_GONLY  = 2'd3
  } regime_e;

  // Page and leaf sizes, an entry holding at most 1 GiB of a 512 GiB leaf
  typedef enum logic [2:0] {
    SIZE_4K   = 3'd0,
    SIZE_64K  = 3'd1,
    SIZE_2M   = 3'd2,
    SIZE_1G   = 3'd3,
    SIZE_512G = 3'd4
  } page_size_e;

  // satp, vsatp and hgatp modes
  localparam atp_mode_t AtpBare = 4'd0;
  localparam atp_mode_t AtpSv39 = 4'd8;
  localparam atp_mode_t AtpSv48 = 4'd9;

  // Svpbmt memory types
  typedef enum logic [1:0] {
    PBMT_PMA = 2'd0,
    PBMT_NC  = 2'd1,
    PBMT_IO  = 2'd2,
    PBMT_RSV = 2'd3
  } pbmt_e;

  // Tag-check modes and granules
  typedef enum logic [1:0] {
    TAG_OFF        = 2'd0,
    TAG_SYNC       = 2'd1,
    TAG_ASYNC      = 2'd2,
    TAG_STORE_ONLY = 2'd3
  } tag_mode_e;

  typedef enum logic [1:0] {
    GRANULE_16 = 2'd0,
    GRANULE_32 = 2'd1,
    GRANULE_64 = 2'd2,
    GRANULE_RSV = 2'd3
  } tag_granule_e;

  typedef struct packed {
    tag_mode_e mode;
    tag_granule_e granule;
    logic storage;
  } tag_attr_t;

  // Fault kinds of a walk
  typedef enum logic [1:0] {
    FAULT_NONE   = 2'd0,
    FAULT_PAGE   = 2'd1,
    FAULT_GUEST  = 2'd2,
    FAULT_ACCESS = 2'd3
  } fault_e;

  // Exception causes
  typedef enum logic [CauseWidth-1:0] {
    CAUSE_FETCH_ACCESS = 5'd1,
    CAUSE_LOAD_ACCESS  = 5'd5,
    CAUSE_STORE_ACCESS = 5'd7,
    CAUSE_FETCH_PAGE   = 5'd12,
    CAUSE_LOAD_PAGE    = 5'd13,
    CAUSE_STORE_PAGE   = 5'd15,
    CAUSE_FETCH_GUEST  = 5'd20,
    CAUSE_LOAD_GUEST   = 5'd21,
    CAUSE_STORE_GUEST  = 5'd23
  } cause_e;

  // Page-table entry
  typedef struct packed {
    logic n;
    pbmt_e pbmt;
    logic [6:0] reserved;
    ppn_t ppn;
    logic [1:0] rsw;
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
    logic v;
  } pte_t;

  // Tag summary, one per 2 MiB region
  localparam int unsigned TagDescAlignWidth = 10;
  typedef struct packed {
    logic [XlenWidth-PaWidth-1:0] reserved_high;
    logic [PaWidth-TagDescAlignWidth-1:0] desc_base;
    logic [3:0] reserved_low;
    logic storage;
    tag_granule_e granule;
    tag_mode_e mode;
    logic uniform;
  } tag_summary_t;

  // Tag descriptor, one per 4 KiB page of a non-uniform region
  typedef struct packed {
    logic [10:0] reserved;
    logic storage;
    tag_granule_e granule;
    tag_mode_e mode;
  } tag_desc_t;

  // Translation state sent with every lookup
  typedef struct packed {
    priv_e priv;
    logic virt;
    atp_mode_t satp_mode;
    asid_t satp_asid;
    ppn_t satp_ppn;
    atp_mode_t vsatp_mode;
    asid_t vsatp_asid;
    ppn_t vsatp_ppn;
    atp_mode_t hgatp_mode;
    vmid_t hgatp_vmid;
    ppn_t hgatp_ppn;
    logic sum;
    logic mxr;
    logic vs_sum;
    logic vs_mxr;
    logic adue;
    logic vs_adue;
    logic pbmte;
    logic vs_pbmte;
  } xlate_ctx_t;

  // What the leaf's store check reads of a store's context
  typedef struct packed {
    logic user;
    logic sum;
  } store_class_t;

  // Core lookup port
  typedef struct packed {
    req_tag_t tag;
    vaddr_t vaddr;
    access_e access;
    logic hlvx;
    xlate_ctx_t ctx;
  } lookup_req_t;

  typedef struct packed {
    req_tag_t tag;
    logic fault;
    cause_e cause;
    vaddr_t tval;
    vaddr_t gpa;
    logic implicit;
    logic implicit_write;
    paddr_t paddr;
    pbmt_e pbmt;
    tag_attr_t tag_attr;
  } lookup_rsp_t;

  // Core fence port
  typedef enum logic [1:0] {
    FENCE_SFENCE_VMA  = 2'd0,
    FENCE_HFENCE_VVMA = 2'd1,
    FENCE_HFENCE_GVMA = 2'd2,
    FENCE_INVAL_IR    = 2'd3
  } fence_op_e;

  typedef struct packed {
    fence_id_t id;
    fence_op_e op;
    logic global_op;
    logic addr_valid;
    vaddr_t addr;
    logic asid_valid;
    asid_t asid;
    logic vmid_valid;
    vmid_t vmid;
  } fence_req_t;

  typedef struct packed {fence_id_t id;} fence_ack_t;

  // VS-stage and G-stage permissions held by an entry
  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic u;
    logic d;
  } vs_perm_t;

  typedef struct packed {
    logic r;
    logic w;
    logic x;
    logic d;
  } g_perm_t;

  // Translation entry
  typedef struct packed {
    regime_e regime;
    logic global_page;
    asid_t asid;
    vmid_t vmid;
    core_id_t core;
    entry_vpn_t vpn;
    page_size_e size;
    page_size_e leaf_size;
    ppn_t ppn;
    vs_perm_t vs_perm;
    g_perm_t g_perm;
    pbmt_e pbmt;
    tag_attr_t tag_attr;
  } entry_t;

  // L2 way entry, stored in two 64-bit RAM halves, its regime kept in flops beside it
  localparam int unsigned L2SetIndexWidth = 7;
  localparam int unsigned WayVpnWidth = EntryVpnWidth - L2SetIndexWidth;
  typedef struct packed {
    logic global_page;
    asid_t asid;
    vmid_t vmid;
    core_id_t core;
    logic [WayVpnWidth-1:0] vpn_high;
    ppn_t ppn;
    vs_perm_t vs_perm;
    g_perm_t g_perm;
    pbmt_e pbmt;
    tag_attr_t tag_attr;
  } way_entry_t;

  // Point of a walk where a fault arose
  typedef enum logic [1:0] {
    FAULT_AT_WALK    = 2'd0,
    FAULT_AFTER_VS   = 2'd1,
    FAULT_AFTER_LEAF = 2'd2
  } fault_stage_e;

  // Walk fault report
  typedef struct packed {
    fault_e kind;
    fault_stage_e stage;
    logic implicit;
    logic implicit_write;
    vaddr_t gpa;
  } fault_t;

  // Result of a walk, joined with its tag attributes
  typedef struct packed {
    entry_t entry;
    fault_t fault;
    fault_t store_fault;
    vpn_t gpa_vpn;
    logic g_leaf_512g;
    epoch_t epoch;
  } fill_t;

  // L1 miss, core to slice
  typedef struct packed {
    core_id_t core;
    l1_miss_id_t miss_id;
    vpn_t vpn;
    access_e access;
    logic hlvx;
    logic walk_required;
    xlate_ctx_t ctx;
    epoch_t epoch;
  } miss_req_t;

  // L2 fill, slice to core
  typedef struct packed {
    l1_miss_mask_t waiters;
    fill_t fill;
  } l1_fill_t;

  // Walk request, slice to walk scheduler
  typedef struct packed {
    slice_id_t slice;
    slice_miss_id_t miss_id;
    core_id_t core;
    vpn_t vpn;
    access_e access;
    logic hlvx;
    xlate_ctx_t ctx;
    epoch_t epoch;
  } walk_req_t;

  // Walk result, walk scheduler to tag engine and tag engine to slice
  typedef struct packed {
    slice_id_t slice;
    slice_miss_id_t miss_id;
    core_id_t core;
    vpn_t vpn;
    fill_t fill;
  } walk_rsp_t;

  // Invalidation channel
  typedef enum logic [1:0] {
    INV_SFENCE_VMA  = 2'd0,
    INV_HFENCE_VVMA = 2'd1,
    INV_HFENCE_GVMA = 2'd2,
    INV_TAG_POLICY  = 2'd3
  } inv_op_e;

  typedef struct packed {
    epoch_t epoch;
    inv_op_e op;
    logic global_op;
    core_id_t core;
    logic addr_valid;
    vpn_t vpn;
    logic asid_valid;
    asid_t asid;
    logic vmid_valid;
    vmid_t vmid;
    ppn_t hpa_first;
    ppn_t hpa_last;
  } inv_t;

  // Memory-port requesters
  typedef enum logic [1:0] {
    MEM_PTE_READ  = 2'd0,
    MEM_PTE_AMO   = 2'd1,
    MEM_TAG_READ  = 2'd2
  } mem_kind_e;

  typedef struct packed {
    mem_src_id_t src;
    core_id_t core;
    mem_kind_e kind;
    paddr_t paddr;
    logic [XlenWidth-1:0] compare;
    logic [XlenWidth-1:0] swap;
  } mem_req_t;

  typedef struct packed {
    mem_src_id_t src;
    logic [XlenWidth-1:0] data;
    logic fault;
  } mem_rsp_t;

  // Check port
  typedef enum logic [1:0] {
    CHK_PTE_READ   = 2'd0,
    CHK_PTE_UPDATE = 2'd1,
    CHK_TAG_READ   = 2'd2
  } chk_kind_e;

  typedef struct packed {
    paddr_t paddr;
    core_id_t core;
    chk_kind_e kind;
  } chk_req_t;

  typedef struct packed {
    logic allow;
    logic atomic_ok;
  } chk_rsp_t;

  // AXI5 channels
  localparam logic [5:0] AxiAtopCompare = 6'b110001;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  typedef struct packed {
    axi_id_t id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
    logic [5:0] atop;
  } axi_aw_t;

  typedef struct packed {
    logic [AxiDataWidth-1:0] data;
    logic [AxiStrbWidth-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t id;
    logic [AxiAddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ar_t;

  typedef struct packed {
    axi_id_t id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  // APB4
  typedef struct packed {
    logic psel;
    logic penable;
    logic pwrite;
    logic [ApbAddrWidth-1:0] paddr;
    logic [ApbDataWidth-1:0] pwdata;
    logic [ApbDataWidth/8-1:0] pstrb;
    logic [2:0] pprot;
  } apb_req_t;

  typedef struct packed {
    logic [ApbDataWidth-1:0] prdata;
    logic pready;
    logic pslverr;
  } apb_rsp_t;

  // Settings from the control block
  typedef struct packed {
    logic tag_enable;
    paddr_t tag_base;
    logic [PaWidth-22:0] tag_regions;
    logic shared_ids;
  } ctrl_t;

  // Event outputs, counts per cycle
  typedef struct packed {
    logic [MaxCores-1:0][1:0] l1d_hits;
    logic [MaxCores-1:0][1:0] l1d_misses;
    logic [MaxCores-1:0] l1i_hits;
    logic [MaxCores-1:0] l1i_misses;
    logic [MaxSlices-1:0] l2_hits;
    logic [MaxSlices-1:0] l2_misses;
    logic [BusyCountWidth-1:0] walks_busy;
    logic shootdown_start;
    logic shootdown_done;
  } events_t;

  // Regime of a lookup
  function automatic regime_e alp_regime(xlate_ctx_t ctx);
    if (ctx.priv == PRIV_M) return REGIME_BARE;
    if (!ctx.virt) return (ctx.satp_mode == AtpBare) ? REGIME_BARE : REGIME_SINGLE;
    return (ctx.vsatp_mode == AtpBare) ? REGIME_GONLY : REGIME_TWO;
  endfunction

  // Only the VS stage or the single stage checks privilege and SUM. The G stage checks every
  // access as a user access, so regimes without a VS stage take the class that any store shares.
  function automatic store_class_t alp_store_class(xlate_ctx_t ctx);
    store_class_t class_bits;
    regime_e regime;
    regime = alp_regime(ctx);
    class_bits.user = 1'b0;
    class_bits.sum = 1'b1;
    if (regime == REGIME_SINGLE || regime == REGIME_TWO) begin
      class_bits.user = ctx.priv == PRIV_U;
      class_bits.sum  = ctx.virt ? ctx.vs_sum : ctx.sum;
    end
    return class_bits;
  endfunction

  // A supervisor store walk with SUM set is refused only where every store is, so its fill
  // serves any store. Other store walks serve stores of their own privilege and SUM.
  function automatic logic alp_store_walk_serves(store_class_t walked, store_class_t other);
    if (walked.user) return other.user;
    return walked.sum || (!other.user && !other.sum);
  endfunction

  // Address-space identifier of a lookup
  function automatic asid_t alp_asid(xlate_ctx_t ctx);
    return ctx.virt ? ctx.vsatp_asid : ctx.satp_asid;
  endfunction

  // Slice of a page, the XOR fold of VPN bits above 2 MiB
  function automatic slice_id_t alp_slice_of(vpn_t vpn, int unsigned num_slices);
    localparam int unsigned FoldBase = 9;
    slice_id_t fold;
    fold = '0;
    for (int bit_index = FoldBase; bit_index < VpnWidth; bit_index += SliceIdWidth) begin
      for (int k = 0; k < SliceIdWidth; k++) begin
        if (bit_index + k < VpnWidth) fold[k] ^= vpn[bit_index+k];
      end
    end
    case (num_slices)
      1: return '0;
      2: return {{(SliceIdWidth - 1) {1'b0}}, ^fold};
      default: return fold;
    endcase
  endfunction

  // Modulo epoch order, a strictly after b within half the range
  function automatic bit alp_epoch_after(epoch_t a, epoch_t b);
    epoch_t diff;
    diff = a - b;
    return diff != '0 && !diff[EpochWidth-1];
  endfunction

  // Page-number bits compared at a page size
  function automatic entry_vpn_t alp_size_mask(page_size_e size);
    case (size)
      SIZE_64K: return ~entry_vpn_t'(4'hf);
      SIZE_2M: return ~entry_vpn_t'(9'h1ff);
      SIZE_1G: return ~entry_vpn_t'(18'h3ffff);
      SIZE_512G: return ~entry_vpn_t'(27'h7ffffff);
      default: return '1;
    endcase
  endfunction

endpackage
