// Tag-table builder

// Usage:
//   tags = new(mem, pool, table_base, regions);
//   tags.set_region(region, alp_tag_attr(TAG_SYNC, GRANULE_16, 1));
//   tags.set_page(ppn, alp_tag_attr(TAG_ASYNC, GRANULE_64, 0));
//   ctrl = tags.ctrl(1'b1);
// Region r covers host-physical addresses r * 2 MiB .. r * 2 MiB + 2 MiB - 1
// and has its 64-bit summary at table_base + 8 * r. A non-uniform summary
// points (desc_base, 1 KiB aligned) to 512 16-bit descriptors, one per 4 KiB
// page in address order.
class alp_tag_builder;
  alp_mem_image mem;
  alp_page_pool pool;
  paddr_t table_base;
  int unsigned regions;

  // Summary table at table_base covering the first regions 2 MiB regions
  function new(alp_mem_image image, alp_page_pool page_pool, paddr_t base,
               int unsigned region_count);
    mem = image;
    pool = page_pool;
    table_base = base;
    regions = region_count;
  endfunction

  // Control settings that point at this table
  function ctrl_t ctrl(bit enable, bit shared_ids = 1'b1);
    ctrl_t value = '0;
    value.tag_enable = enable;
    value.tag_base = table_base;
    value.tag_regions = TagRegionsWidth'(regions);
    value.shared_ids = shared_ids;
    return value;
  endfunction

  // Address of the summary of a region
  function paddr_t summary_addr(int unsigned region);
    return table_base + paddr_t'(region) * 8;
  endfunction

  // Make a region uniform with the given attributes
  function void set_region(int unsigned region, tag_attr_t attr);
    tag_summary_t summary = '0;
    summary.uniform = 1'b1;
    summary.mode = attr.mode;
    summary.granule = attr.granule;
    summary.storage = attr.storage;
    mem.write64(summary_addr(region), summary);
  endfunction

  // Give one 4 KiB page its own attributes
  // A uniform region first gets a descriptor block holding its old attributes.
  function void set_page(ppn_t page, tag_attr_t attr);
    int unsigned region = int'(page >> 9);
    tag_summary_t summary = mem.read64(summary_addr(region));
    tag_desc_t desc = '0;
    if (summary.uniform || summary.desc_base == '0) begin
      tag_desc_t fill = '0;
      paddr_t block = paddr_t'(pool.alloc(1, 1)) << PageOffsetWidth;
      fill.mode = summary.mode;
      fill.granule = summary.granule;
      fill.storage = summary.storage;
      for (int unsigned i = 0; i < PagesPerRegion; i++) mem.write16(block + paddr_t'(2 * i), fill);
      summary = '0;
      summary.desc_base = TagDescBaseWidth'(block >> TagDescAlignWidth);
      mem.write64(summary_addr(region), summary);
    end
    desc.mode = attr.mode;
    desc.granule = attr.granule;
    desc.storage = attr.storage;
    mem.write16(desc_addr(page), desc);
  endfunction

  // Address of the descriptor of a page in a non-uniform region
  function paddr_t desc_addr(ppn_t page);
    tag_summary_t summary = mem.read64(summary_addr(int'(page >> 9)));
    return (paddr_t'(summary.desc_base) << TagDescAlignWidth) + paddr_t'(page[8:0]) * 2;
  endfunction

  // Write a raw summary
  function void write_summary_raw(int unsigned region, ref_word_t value);
    mem.write64(summary_addr(region), value);
  endfunction

  // Write a raw descriptor of a page in a non-uniform region
  function void write_desc_raw(ppn_t page, logic [15:0] value);
    mem.write16(desc_addr(page), value);
  endfunction
endclass
