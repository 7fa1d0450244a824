// L1 translation front-end definitions
package alp_l1_pkg;
  import alp_pkg::*;

  // Lookup ports of one core, DTLB first
  localparam int unsigned L1Ports = DtlbLookupPorts + ItlbLookupPorts;
  localparam int unsigned ItlbPortIndex = DtlbLookupPorts;
  localparam int unsigned PortIdWidth = $clog2(L1Ports);
  localparam int unsigned NumTlbs = 2;
  localparam int unsigned ItlbIndex = 1;

  // Miss entries and fill copies per TLB
  localparam int unsigned MissIndexWidth = $clog2(L1MissPerTlb);
  localparam int unsigned CopySlots = L1MissPerTlb;
  localparam int unsigned CopyIndexWidth = $clog2(CopySlots);

  // A miss entry that has waited this long holds the next shootdown operation. Misses under
  // the walk benchmark can wait several thousand cycles in the walk queue, so the mark is
  // placed well above that and only a walk that fences keep from filling reaches it.
  localparam int unsigned StarveWaitCycles = 8192;
  localparam int unsigned MissAgeWidth = $clog2(StarveWaitCycles + 1);

  // 1 GiB region of a virtual page number, and the part that names a 512 GiB leaf
  localparam int unsigned RegionLsb = 18;
  localparam int unsigned RegionWidth = VpnWidth - RegionLsb;
  localparam int unsigned WideRegionLsb = 27;

  // Invalidation compares shared by the CAM entries, one group of entries a cycle
  localparam int unsigned CoverLanes = 16;
  localparam int unsigned CoverGroups = (MaxDtlbEntries + CoverLanes - 1) / CoverLanes;
  localparam int unsigned CoverGroupWidth = $clog2(CoverGroups);

  typedef logic [CoverGroupWidth-1:0] cover_group_t;
  typedef logic [PortIdWidth-1:0] port_id_t;
  typedef logic [MissIndexWidth-1:0] miss_index_t;
  typedef logic [CopyIndexWidth-1:0] copy_index_t;
  typedef logic [RegionWidth-1:0] region_t;

  // Translation state kept by a waiting request and a miss entry. It holds the first-stage
  // root in use (satp, or vsatp when V is set) and hgatp, because the other root never
  // takes part in the walk or the check.
  typedef struct packed {
    priv_e priv;
    logic virt;
    atp_mode_t root_mode;
    asid_t root_asid;
    ppn_t root_ppn;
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
  } l1_ctx_t;

  // Lookup as a waiting request keeps it
  typedef struct packed {
    req_tag_t tag;
    vaddr_t vaddr;
    access_e access;
    logic hlvx;
    l1_ctx_t ctx;
  } l1_req_t;

  // Key of a translation in transit, compared with invalidations
  typedef struct packed {
    regime_e regime;
    logic global_page;
    asid_t asid;
    vmid_t vmid;
    region_t region;
    logic wide_leaf;
    logic has_leaf;
    ppn_t ppn;
    page_size_e size;
  } l1_item_key_t;

  // Translation offered to the permission check in stage 2
  typedef struct packed {
    logic hit;
    logic stale;
    ppn_t ppn;
    page_size_e size;
    vs_perm_t vs_perm;
    g_perm_t g_perm;
    pbmt_e pbmt;
    tag_attr_t tag_attr;
    fault_t fault;
    fault_t store_fault;
    logic gpa_valid;
    vpn_t gpa_vpn;
  } l1_answer_t;

  // Miss held by a waiting request or a miss entry
  typedef struct packed {
    vpn_t vpn;
    access_e access;
    logic hlvx;
    logic walk_required;
    l1_ctx_t ctx;
    slice_id_t slice;
  } l1_miss_key_t;

  // Pack and unpack the translation state, the unused root reading as zero
  function automatic l1_ctx_t alp_l1_pack_ctx(xlate_ctx_t ctx);
    l1_ctx_t packed_ctx;
    packed_ctx.priv = ctx.priv;
    packed_ctx.virt = ctx.virt;
    packed_ctx.root_mode = ctx.virt ? ctx.vsatp_mode : ctx.satp_mode;
    packed_ctx.root_asid = ctx.virt ? ctx.vsatp_asid : ctx.satp_asid;
    packed_ctx.root_ppn = ctx.virt ? ctx.vsatp_ppn : ctx.satp_ppn;
    packed_ctx.hgatp_mode = ctx.hgatp_mode;
    packed_ctx.hgatp_vmid = ctx.hgatp_vmid;
    packed_ctx.hgatp_ppn = ctx.hgatp_ppn;
    packed_ctx.sum = ctx.sum;
    packed_ctx.mxr = ctx.mxr;
    packed_ctx.vs_sum = ctx.vs_sum;
    packed_ctx.vs_mxr = ctx.vs_mxr;
    packed_ctx.adue = ctx.adue;
    packed_ctx.vs_adue = ctx.vs_adue;
    packed_ctx.pbmte = ctx.pbmte;
    packed_ctx.vs_pbmte = ctx.vs_pbmte;
    return packed_ctx;
  endfunction

  function automatic xlate_ctx_t alp_l1_unpack_ctx(l1_ctx_t packed_ctx);
    xlate_ctx_t ctx;
    ctx = '0;
    ctx.priv = packed_ctx.priv;
    ctx.virt = packed_ctx.virt;
    if (packed_ctx.virt) begin
      ctx.vsatp_mode = packed_ctx.root_mode;
      ctx.vsatp_asid = packed_ctx.root_asid;
      ctx.vsatp_ppn  = packed_ctx.root_ppn;
    end else begin
      ctx.satp_mode = packed_ctx.root_mode;
      ctx.satp_asid = packed_ctx.root_asid;
      ctx.satp_ppn  = packed_ctx.root_ppn;
    end
    ctx.hgatp_mode = packed_ctx.hgatp_mode;
    ctx.hgatp_vmid = packed_ctx.hgatp_vmid;
    ctx.hgatp_ppn = packed_ctx.hgatp_ppn;
    ctx.sum = packed_ctx.sum;
    ctx.mxr = packed_ctx.mxr;
    ctx.vs_sum = packed_ctx.vs_sum;
    ctx.vs_mxr = packed_ctx.vs_mxr;
    ctx.adue = packed_ctx.adue;
    ctx.vs_adue = packed_ctx.vs_adue;
    ctx.pbmte = packed_ctx.pbmte;
    ctx.vs_pbmte = packed_ctx.vs_pbmte;
    return ctx;
  endfunction

  function automatic l1_req_t alp_l1_pack_req(lookup_req_t req);
    l1_req_t packed_req;
    packed_req.tag = req.tag;
    packed_req.vaddr = req.vaddr;
    packed_req.access = req.access;
    packed_req.hlvx = req.hlvx;
    packed_req.ctx = alp_l1_pack_ctx(req.ctx);
    return packed_req;
  endfunction

  function automatic lookup_req_t alp_l1_unpack_req(l1_req_t packed_req);
    lookup_req_t req;
    req.tag = packed_req.tag;
    req.vaddr = packed_req.vaddr;
    req.access = packed_req.access;
    req.hlvx = packed_req.hlvx;
    req.ctx = alp_l1_unpack_ctx(packed_req.ctx);
    return req;
  endfunction

  // Page-number mask over the full PPN width
  function automatic ppn_t alp_l1_ppn_mask(page_size_e size);
    return {{(PpnWidth - EntryVpnWidth) {1'b1}}, alp_size_mask(size)};
  endfunction

  // Mask of the aligned blocks that bound a host-physical range. The range lies within the
  // two blocks that hold its ends, each at least as large as the range.
  function automatic ppn_t alp_l1_block_mask(ppn_t first, ppn_t last);
    ppn_t span;
    span = last - first;
    for (int shift = 1; shift < PpnWidth; shift = shift * 2) begin
      span = span | (span >> shift);
    end
    return ~span;
  endfunction

  // Page range in one of the two blocks of a range, a superset of the exact overlap
  function automatic logic alp_l1_block_hit(ppn_t ppn, ppn_t size_mask, ppn_t first, ppn_t last,
                                            ppn_t block_mask);
    ppn_t mask;
    mask = size_mask & block_mask;
    return ((ppn ^ first) & mask) == '0 || ((ppn ^ last) & mask) == '0;
  endfunction

  function automatic logic alp_l1_is_store(access_e access);
    return access == ACC_STORE || access == ACC_AMO;
  endfunction

  function automatic logic alp_l1_has_asid(regime_e regime);
    return regime == REGIME_SINGLE || regime == REGIME_TWO;
  endfunction

  function automatic logic alp_l1_has_vmid(regime_e regime);
    return regime == REGIME_TWO || regime == REGIME_GONLY;
  endfunction

  // Context fields that select the walk; privilege, SUM and MXR only
  // change the per-request check, so misses that differ there merge.
  function automatic l1_ctx_t alp_l1_walk_ctx(l1_ctx_t ctx);
    l1_ctx_t walk_ctx;
    walk_ctx = ctx;
    walk_ctx.priv = (ctx.priv == PRIV_M) ? PRIV_M : PRIV_S;
    walk_ctx.sum = 1'b0;
    walk_ctx.mxr = 1'b0;
    walk_ctx.vs_sum = 1'b0;
    walk_ctx.vs_mxr = 1'b0;
    return walk_ctx;
  endfunction

  // A store joins only a store miss whose walk sets D wherever the leaf allows the joining
  // store, by the rule that the slice applies to its own miss entries
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic alp_l1_store_serves(l1_miss_key_t walked, l1_miss_key_t joining);
    store_class_t walked_class;
    store_class_t joining_class;
    walked_class  = alp_store_class(alp_l1_unpack_ctx(walked.ctx));
    joining_class = alp_store_class(alp_l1_unpack_ctx(joining.ctx));
    return alp_l1_is_store(walked.access) && alp_store_walk_serves(walked_class, joining_class);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Operation reaches this core's L1s
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic alp_l1_op_applies(inv_t op, core_id_t core);
    return op.op == INV_TAG_POLICY || op.global_op || op.core == core;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Region bits compared with an address operation, fewer for a 512 GiB leaf
  function automatic region_t alp_l1_region_mask(logic wide_leaf);
    return wide_leaf ? ~region_t'((1 << (WideRegionLsb - RegionLsb)) - 1) : '1;
  endfunction

  // Conservative overlap of an operation with a translation in transit
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic alp_l1_overlaps(inv_t op, l1_item_key_t key, ppn_t block_mask);
    logic asid_match;
    logic vmid_match;
    logic addr_match;
    asid_match = !op.asid_valid || key.global_page || key.asid == op.asid;
    vmid_match = !op.vmid_valid || key.vmid == op.vmid;
    addr_match = !op.addr_valid ||
        ((key.region ^ op.vpn[VpnWidth-1:RegionLsb]) & alp_l1_region_mask(key.wide_leaf)) == '0;
    case (op.op)
      INV_SFENCE_VMA: return key.regime == REGIME_SINGLE && asid_match && addr_match;
      INV_HFENCE_VVMA: return key.regime == REGIME_TWO && vmid_match && asid_match && addr_match;
      INV_HFENCE_GVMA: return alp_l1_has_vmid(key.regime) && vmid_match;
      default:
      return !key.has_leaf || alp_l1_block_hit(
          key.ppn, alp_l1_ppn_mask(key.size), op.hpa_first, op.hpa_last, block_mask
      );
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Exception cause of a fault kind for an access
  function automatic cause_e alp_l1_cause(fault_e kind, access_e access);
    case (kind)
      FAULT_GUEST:
      case (access)
        ACC_FETCH: return CAUSE_FETCH_GUEST;
        ACC_LOAD:  return CAUSE_LOAD_GUEST;
        default:   return CAUSE_STORE_GUEST;
      endcase
      FAULT_ACCESS:
      case (access)
        ACC_FETCH: return CAUSE_FETCH_ACCESS;
        ACC_LOAD:  return CAUSE_LOAD_ACCESS;
        default:   return CAUSE_STORE_ACCESS;
      endcase
      default:
      case (access)
        ACC_FETCH: return CAUSE_FETCH_PAGE;
        ACC_LOAD:  return CAUSE_LOAD_PAGE;
        default:   return CAUSE_STORE_PAGE;
      endcase
    endcase
  endfunction

endpackage
