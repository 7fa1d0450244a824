// Reference model types

typedef logic [XlenWidth-1:0] ref_word_t;

// Sv39 and Sv48 geometry
localparam int unsigned PteBytes = 8;
localparam int unsigned LevelIndexWidth = 9;
localparam int unsigned RootIndexWidthX4 = 11;
localparam int unsigned NapotPpnBits = 4;
localparam logic [NapotPpnBits-1:0] NapotPpnCode = 4'b1000;
localparam int unsigned Sv39Levels = 3;
localparam int unsigned Sv48Levels = 4;
localparam int unsigned Sv39VaBits = 39;
localparam int unsigned Sv48VaBits = 48;
localparam int unsigned Sv39x4GpaBits = 41;
localparam int unsigned Sv48x4GpaBits = 50;
localparam int unsigned TagRegionsWidth = PaWidth - 21;
localparam int unsigned TagDescBaseWidth = PaWidth - TagDescAlignWidth;
localparam int unsigned PagesPerRegion = 512;

// One hardware A/D update, an AtomicCompare of old against new
typedef struct {
  paddr_t addr;
  ref_word_t old_pte;
  ref_word_t new_pte;
  bit g_stage;
  int level;
} alp_ad_update_t;

// What a translation read at an address
typedef enum int {
  READ_NONLEAF,
  READ_LEAF,
  READ_G_NONLEAF,
  READ_G_LEAF,
  READ_G_TABLE_LEAF,
  READ_TAG
} alp_read_kind_e;

// An address range the check port denies or the subordinate answers with an error
typedef struct {
  paddr_t first;
  paddr_t last;
  bit deny_access;
  bit deny_atomic;
} alp_deny_rule_t;

// Levels of a satp, vsatp or hgatp mode
function automatic int unsigned alp_levels(atp_mode_t mode);
  return (mode == AtpSv48) ? Sv48Levels : Sv39Levels;
endfunction

// Page-table index of an address at a level
// The root of a G-stage table (Sv39x4, Sv48x4) takes two more bits.
function automatic int unsigned alp_pt_index(vaddr_t addr, int unsigned level, atp_mode_t mode,
                                             bit g_stage);
  int unsigned width = LevelIndexWidth;
  if (g_stage && level == alp_levels(mode) - 1) width = RootIndexWidthX4;
  return int'((addr >> (PageOffsetWidth + LevelIndexWidth * level)) & ((64'd1 << width) - 1));
endfunction

// Leaf level of a page size
function automatic int unsigned alp_size_level(page_size_e size);
  case (size)
    SIZE_2M: return 1;
    SIZE_1G: return 2;
    SIZE_512G: return 3;
    default: return 0;
  endcase
endfunction

// Number of 4 KiB pages in a page size
function automatic longint unsigned alp_size_pages(page_size_e size);
  case (size)
    SIZE_64K: return 64'd16;
    SIZE_2M:  return 64'd512;
    SIZE_1G:  return 64'd262144;
    SIZE_512G: return 64'd134217728;
    default:  return 64'd1;
  endcase
endfunction

// Largest piece of a leaf that one entry holds
localparam page_size_e MaxEntrySize = SIZE_1G;

// Smaller of two page sizes
function automatic page_size_e alp_size_min(page_size_e a, page_size_e b);
  return (a < b) ? a : b;
endfunction

// Build a PTE template from flag letters such as "VRWXUGAD"
// N sets the Svnapot bit, the PBMT and reserved fields stay zero.
function automatic pte_t alp_pte_flags(string letters);
  pte_t pte = '0;
  for (int i = 0; i < letters.len(); i++) begin
    case (letters[i])
      "V", "v": pte.v = 1'b1;
      "R", "r": pte.r = 1'b1;
      "W", "w": pte.w = 1'b1;
      "X", "x": pte.x = 1'b1;
      "U", "u": pte.u = 1'b1;
      "G", "g": pte.g = 1'b1;
      "A", "a": pte.a = 1'b1;
      "D", "d": pte.d = 1'b1;
      "N", "n": pte.n = 1'b1;
      default:  $fatal(1, "alp_pte_flags: unknown flag %s in %s", letters.substr(i, i), letters);
    endcase
  end
  return pte;
endfunction

// Tag attributes from their fields
function automatic tag_attr_t alp_tag_attr(tag_mode_e mode, tag_granule_e granule, bit storage);
  tag_attr_t attr;
  attr.mode = mode;
  attr.granule = granule;
  attr.storage = storage;
  return attr;
endfunction
