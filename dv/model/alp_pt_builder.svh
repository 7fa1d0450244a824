// Page-table builder

// Usage: pool = new(first_ppn, num_pages); ppn = pool.alloc(pages, align).
// Hands out page-table pages (and any other pages) from one region in order.
class alp_page_pool;
  ppn_t next_ppn;
  ppn_t end_ppn;

  // Take the pages first_ppn .. first_ppn + num_pages - 1
  function new(ppn_t first_ppn, longint unsigned num_pages);
    next_ppn = first_ppn;
    end_ppn  = first_ppn + ppn_t'(num_pages);
  endfunction

  // Allocate num_pages pages aligned to align_pages (a power of two)
  function ppn_t alloc(int unsigned num_pages = 1, int unsigned align_pages = 1);
    ppn_t first = (next_ppn + ppn_t'(align_pages) - 1) & ~(ppn_t'(align_pages) - 1);
    if (first + ppn_t'(num_pages) > end_ppn) $fatal(1, "alp_page_pool: region exhausted");
    next_ppn = first + ppn_t'(num_pages);
    return first;
  endfunction
endclass

// Usage:
//   g = new(mem, host_pool, AtpSv48, 1);           // Sv48x4 G-stage tables
//   vs = new(mem, guest_pool, AtpSv39, 0);         // Sv39 VS-stage tables
//   vs.attach_gstage(g, alp_pte_flags("VRWUAD"));  // VS tables in guest memory
//   vs.map(va, ppn, SIZE_2M, alp_pte_flags("VRWAD"));
//   ctx.vsatp_ppn = vs.root();
// Tables are created on the way down; a leaf or invalid PTE in the way is
// replaced by a new table. write_raw and read_raw reach any PTE for fault
// cases. Addresses of a builder's own tables are in its table space, which is
// guest-physical once attach_gstage has been called.
class alp_pt_builder;
  alp_mem_image mem;
  alp_page_pool pool;
  atp_mode_t mode;
  bit g_stage;
  ppn_t root_ppn;
  bit has_root;
  pte_t nonleaf_extra;
  alp_pt_builder g_tables;
  pte_t table_flags;
  ppn_t table_host[ppn_t];

  // Tables of the given mode in mem, pages taken from pool
  function new(alp_mem_image image, alp_page_pool page_pool, atp_mode_t atp_mode,
               bit g_stage_tables = 0);
    mem = image;
    pool = page_pool;
    mode = atp_mode;
    g_stage = g_stage_tables;
    has_root = 0;
    nonleaf_extra = '0;
    g_tables = null;
    if (mode != AtpSv39 && mode != AtpSv48) $fatal(1, "alp_pt_builder: mode %0d", mode);
  endfunction

  // Place this builder's tables in guest-physical space behind g
  // Every table page is mapped 4 KiB through g with the given G-stage flags.
  // Call it before the first map or root.
  function void attach_gstage(alp_pt_builder g, pte_t flags);
    if (has_root) $fatal(1, "alp_pt_builder: attach_gstage after the root exists");
    g_tables = g;
    table_flags = flags;
  endfunction

  // Number of levels
  function int unsigned levels();
    return alp_levels(mode);
  endfunction

  // Root PPN for satp, vsatp or hgatp (16 KiB aligned for G-stage)
  function ppn_t root();
    if (!has_root) begin
      root_ppn = new_table(g_stage ? 4 : 1);
      has_root = 1;
    end
    return root_ppn;
  endfunction

  // OR extra bits into every non-leaf PTE created from now on
  function void set_nonleaf_extra(pte_t extra);
    nonleaf_extra = extra;
  endfunction

  // Map one page of the given size; leaf gives every PTE bit except the PPN
  // A 64 KiB page writes the 16 Svnapot PTEs with N set and PPN[3:0] = 1000.
  function void map(vaddr_t va, ppn_t ppn, page_size_e size, pte_t leaf);
    pte_t pte = leaf;
    if (size == SIZE_64K) begin
      pte.n   = 1'b1;
      pte.ppn = {ppn[PpnWidth-1:NapotPpnBits], NapotPpnCode};
      for (int k = 0; k < 16; k++) begin
        write_raw({va[XlenWidth-1:16], 4'(k), 12'h000}, 0, pte);
      end
    end else begin
      pte.ppn = ppn;
      write_raw(va, alp_size_level(size), pte);
    end
  endfunction

  // Map count consecutive pages of one size from va to ppn
  function void map_range(vaddr_t va, ppn_t ppn, int unsigned count, page_size_e size, pte_t leaf);
    longint unsigned pages = alp_size_pages(size);
    for (int unsigned i = 0; i < count; i++) begin
      map(va + vaddr_t'(i * pages) * 4096, ppn + ppn_t'(i * pages), size, leaf);
    end
  endfunction

  // Write a leaf at any level (level 3 is an Sv48 512 GiB page)
  function void map_level(vaddr_t va, ppn_t ppn, int unsigned level, pte_t leaf);
    pte_t pte = leaf;
    pte.ppn = ppn;
    write_raw(va, level, pte);
  endfunction

  // Table-space address of the PTE for va at level, tables created on the way
  function paddr_t pte_addr(vaddr_t va, int unsigned level);
    paddr_t level_table = paddr_t'(root()) << PageOffsetWidth;
    for (int unsigned lvl = levels() - 1; lvl > level; lvl--) begin
      paddr_t entry_addr = level_table + paddr_t'(alp_pt_index(va, lvl, mode, g_stage) * PteBytes);
      pte_t   pte = mem.read64(host_addr(entry_addr));
      if (!(pte.v && !pte.r && !pte.w && !pte.x) || !table_host_known(pte.ppn)) begin
        pte = nonleaf_extra;
        pte.v = 1'b1;
        pte.r = 1'b0;
        pte.w = 1'b0;
        pte.x = 1'b0;
        pte.ppn = new_table(1);
        mem.write64(host_addr(entry_addr), pte);
      end
      level_table = paddr_t'(pte.ppn) << PageOffsetWidth;
    end
    return level_table + paddr_t'(alp_pt_index(va, level, mode, g_stage) * PteBytes);
  endfunction

  // Host address of a table-space address
  function paddr_t host_addr(paddr_t table_addr);
    ppn_t page = table_addr[PaWidth-1:PageOffsetWidth];
    if (g_tables == null) return table_addr;
    if (!table_host.exists(page)) $fatal(1, "alp_pt_builder: %h is not a table page", table_addr);
    return {table_host[page], table_addr[PageOffsetWidth-1:0]};
  endfunction

  // Write a raw PTE for va at level
  function void write_raw(vaddr_t va, int unsigned level, ref_word_t value);
    mem.write64(host_addr(pte_addr(va, level)), value);
  endfunction

  // Read the PTE for va at level
  function ref_word_t read_raw(vaddr_t va, int unsigned level);
    return mem.read64(host_addr(pte_addr(va, level)));
  endfunction

  // Tell whether ppn is a table page of this builder
  protected function bit table_host_known(ppn_t ppn);
    if (g_tables == null) return 1'b1;
    return table_host.exists(ppn);
  endfunction

  // Allocate and clear a table of num_pages pages
  protected function ppn_t new_table(int unsigned num_pages);
    ppn_t ppn = pool.alloc(num_pages, num_pages);
    for (int unsigned page = 0; page < num_pages; page++) begin
      ppn_t guest_page = ppn + ppn_t'(page);
      ppn_t host = guest_page;
      if (g_tables != null) begin
        host = g_tables.pool.alloc(1, 1);
        g_tables.map(vaddr_t'(guest_page) << PageOffsetWidth, host, SIZE_4K, table_flags);
        table_host[guest_page] = host;
      end
      mem.clear_page(paddr_t'(host) << PageOffsetWidth);
    end
    return ppn;
  endfunction
endclass
