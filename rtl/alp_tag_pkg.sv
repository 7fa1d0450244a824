// Tag-attribute engine definitions
package alp_tag_pkg;
  import alp_pkg::*;

  // Table geometry
  localparam int unsigned RegionShift = 9;
  localparam int unsigned RegionWidth = PpnWidth - RegionShift;
  localparam int unsigned DescSelectWidth = 2;
  localparam int unsigned DescWordWidth = RegionShift - DescSelectWidth;
  localparam int unsigned DescWidth = 16;
  localparam int unsigned DescBaseWidth = PaWidth - TagDescAlignWidth;
  localparam int unsigned WordOffsetWidth = 3;
  localparam int unsigned WordAddrWidth = PaWidth - WordOffsetWidth;
  localparam int unsigned FenceRegionShift = 18;
  localparam int unsigned FenceRegionWidth = VpnWidth - FenceRegionShift;
  localparam int unsigned WideRegionShift = 9;

  typedef logic [RegionWidth-1:0] region_t;
  typedef logic [DescWordWidth-1:0] desc_word_t;
  typedef logic [DescSelectWidth-1:0] desc_select_t;
  typedef logic [XlenWidth-1:0] tag_word_t;
  typedef logic [WordAddrWidth-1:0] word_addr_t;
  typedef logic [FenceRegionWidth-1:0] fence_region_t;

  localparam tag_attr_t TagAttrOff = '{mode: TAG_OFF, granule: GRANULE_16, storage: 1'b0};

  // Cache key, a region summary or one word of four descriptors
  typedef struct packed {
    logic desc;
    region_t region;
    desc_word_t word;
  } tag_key_t;

  // Context steps
  typedef enum logic [2:0] {
    STEP_FREE   = 3'd0,
    STEP_LOOKUP = 3'd1,
    STEP_READ   = 3'd2,
    STEP_WAIT   = 3'd3,
    STEP_FILL   = 3'd4,
    STEP_DONE   = 3'd5
  } tag_step_e;

  // Fence fields that decide overlap with a translation in transit
  typedef struct packed {
    epoch_t epoch;
    inv_op_e op;
    logic addr_valid;
    fence_region_t region;
    logic asid_valid;
    asid_t asid;
    logic vmid_valid;
    vmid_t vmid;
  } fence_record_t;

  // Translation fields that a fence compares
  typedef struct packed {
    regime_e regime;
    logic global_page;
    asid_t asid;
    vmid_t vmid;
    logic wide_leaf;
    fence_region_t region;
  } item_key_t;

  // Functions below read only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic region_t region_of(ppn_t ppn);
    return ppn[PpnWidth-1:RegionShift];
  endfunction

  function automatic fence_record_t fence_record_of(inv_t op);
    fence_record_t record;
    record.epoch = op.epoch;
    record.op = op.op;
    record.addr_valid = op.addr_valid;
    record.region = op.vpn[VpnWidth-1:FenceRegionShift];
    record.asid_valid = op.asid_valid;
    record.asid = op.asid;
    record.vmid_valid = op.vmid_valid;
    record.vmid = op.vmid;
    return record;
  endfunction

  // Conservative fence overlap, on the 1 GiB region of the request address, or the
  // 512 GiB region when the leaf is that large, because one fence names every piece
  // Tag-policy operations never make a translation stale here, because the
  // engine reads the attributes again instead.
  function automatic logic fence_overlaps(fence_record_t op, item_key_t key);
    logic asid_match;
    logic same_wide;
    logic same_narrow;
    logic region_match;
    logic vmid_match;
    asid_match = !op.asid_valid || key.global_page || key.asid == op.asid;
    same_wide = key.region[FenceRegionWidth-1:WideRegionShift] ==
        op.region[FenceRegionWidth-1:WideRegionShift];
    same_narrow = key.region[WideRegionShift-1:0] == op.region[WideRegionShift-1:0];
    region_match = !op.addr_valid || (same_wide && (key.wide_leaf || same_narrow));
    vmid_match = !op.vmid_valid || key.vmid == op.vmid;
    case (op.op)
      INV_SFENCE_VMA: return key.regime == REGIME_SINGLE && asid_match && region_match;
      INV_HFENCE_VVMA: return key.regime == REGIME_TWO && vmid_match && asid_match && region_match;
      INV_HFENCE_GVMA:
      return (key.regime == REGIME_TWO || key.regime == REGIME_GONLY) && vmid_match;
      default: return 1'b0;
    endcase
  endfunction

  // Host-physical range of an entry against an inclusive page range
  function automatic logic range_overlaps(ppn_t ppn, page_size_e size, ppn_t first, ppn_t last);
    ppn_t mask;
    case (size)
      SIZE_64K: mask = ~ppn_t'(4'hf);
      SIZE_2M:  mask = ~ppn_t'(9'h1ff);
      SIZE_1G:  mask = ~ppn_t'(18'h3ffff);
      default:  mask = '1;
    endcase
    return (ppn & mask) <= last && (ppn | ~mask) >= first;
  endfunction

  // Region inside the 2 MiB regions a page range touches
  function automatic logic region_touched(region_t region, ppn_t first, ppn_t last);
    return region >= region_of(first) && region <= region_of(last);
  endfunction

  function automatic page_size_e size_cap(page_size_e size, page_size_e cap);
    return (size > cap) ? cap : size;
  endfunction

  // Summary decode
  function automatic logic summary_bad(tag_word_t word);
    tag_summary_t summary;
    summary = word;
    return summary.reserved_high != '0 || summary.reserved_low != '0 ||
        (summary.uniform && summary.granule == GRANULE_RSV);
  endfunction

  function automatic logic summary_uniform(tag_word_t word);
    tag_summary_t summary;
    summary = word;
    return summary.uniform;
  endfunction

  function automatic logic [DescBaseWidth-1:0] summary_desc_base(tag_word_t word);
    tag_summary_t summary;
    summary = word;
    return summary.desc_base;
  endfunction

  function automatic tag_attr_t summary_attr(tag_word_t word);
    tag_summary_t summary;
    summary = word;
    return '{mode: summary.mode, granule: summary.granule, storage: summary.storage};
  endfunction

  // Descriptor decode, one halfword of a descriptor word
  function automatic tag_desc_t desc_of(tag_word_t word, desc_select_t select);
    return tag_desc_t'(word[{select, 4'b0}+:DescWidth]);
  endfunction

  function automatic logic desc_bad(tag_desc_t desc);
    return desc.reserved != '0 || desc.granule == GRANULE_RSV;
  endfunction

  function automatic tag_attr_t desc_attr(tag_desc_t desc);
    return '{mode: desc.mode, granule: desc.granule, storage: desc.storage};
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
