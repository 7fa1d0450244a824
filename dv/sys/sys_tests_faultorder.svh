// Permission checks against refused PTE accesses

// Regimes: Sv39, Sv48, Sv39x4, Sv48x4, the four two-stage pairs and VS over a Bare G stage
localparam int OrderRegimes = 10;
localparam int OrderFirstTwo = 4;
localparam int OrderFirstBare = 8;

// Refusal kinds, six of the PTE update and three of the PTE read
localparam int OrderRefusals = 9;
localparam int OrderUpdateRefusals = 6;
localparam int RefuseCheckUpdate = 0;
localparam int RefuseAtomicOk = 1;
localparam int RefuseSlverrR = 2;
localparam int RefuseSlverrB = 3;
localparam int RefuseDecerrR = 4;
localparam int RefuseDecerrB = 5;
localparam int RefuseCheckRead = 6;
localparam int RefuseSlverrRead = 7;
localparam int RefuseDecerrRead = 8;

// PTEs that a refusal names
localparam int OrderPlaces = 8;
localparam int PlaceSingleLeaf = 0;
localparam int PlaceSingleTable = 1;
localparam int PlaceVsLeaf = 2;
localparam int PlaceVsTable = 3;
localparam int PlaceGLeafOnly = 4;
localparam int PlaceGLeafTwo = 5;
localparam int PlaceGTableLeaf = 6;
localparam int PlaceGTable = 7;

// Error rules of the memory model: writes only, and the R or B response of an AtomicCompare
localparam int OrderAxiWrites = 2;
localparam int OrderOnR = 1;
localparam int OrderOnB = 2;

// Two-stage stores around the VS-stage D update: refused by allow=0, atomic_ok=0, SLVERR or
// DECERR, faulting in the G stage on the PTE store, or meeting a final G leaf without W
localparam int DirtyKinds = 7;
localparam int DirtyTargets = 6;
localparam int DirtyRefusedCheck = 0;
localparam int DirtyRefusedAtomicOk = 1;
localparam int DirtyRefusedSlverr = 2;
localparam int DirtyRefusedDecerr = 3;
localparam int DirtyPteStoreFault = 4;
localparam int DirtyFinalNoWrite = 5;
localparam int DirtyFinalNoWriteRefused = 6;
localparam int DirtyRoundPercent = 15;

// Access kinds as counted: load, HLVX, store, AMO, fetch on a DTLB port, fetch on the ITLB port
localparam int OrderAccessKinds = 6;
localparam int OrderDefaultRounds = 1500;
localparam int OrderRoundBound = 20000;
localparam int OrderPrintedCases = 60;

// State of the round under test
int order_regime;
xlate_ctx_t order_ctx;
vaddr_t order_piece;
vaddr_t order_gpa;
page_size_e order_size;
page_size_e order_g_size;
pte_t order_leaf;
pte_t order_g_leaf;
pte_t order_g_table;
paddr_t order_leaf_addr;
paddr_t order_g_leaf_addr;
paddr_t order_g_table_addr;
bit order_has_vs;
bit order_has_g;
paddr_t order_words[OrderPlaces][$];
int order_kind_of[paddr_t];
int order_place_of[paddr_t];
string order_placed;
string order_leaf_note;
bit order_round_met[OrderRefusals][OrderPlaces];
bit order_d_allowed[paddr_t];
sys_lookup order_lookups[$];
bit order_watch;
int order_dirty;
bit order_misaligned;
vaddr_t order_leaf_gpa;

// Counts over the test
int order_regime_rounds[OrderRegimes];
int order_access_count[OrderAccessKinds];
int order_priv_count[4];
int order_expected_causes[int];
int order_seen_causes[int];
int order_met[OrderRefusals][OrderPlaces];
int order_d_only_met[OrderPlaces];
int order_perm_over_refusal[OrderPlaces];
int order_notes[string];
int order_merged_rounds;
int order_mixed_rounds;
int order_svade_rounds;
int order_svadu_rounds;
int order_vs_svade_rounds;
int order_unplanned;
int order_mismatches;
int order_case_count[string];
string order_case_keys[$];
int order_dirty_stores[DirtyKinds];
int order_dirty_loads[DirtyKinds];
int order_dirty_met[DirtyKinds];
int order_dirty_rounds[DirtyTargets];

// Watch the check port and AXI for the refusals that the round placed
paddr_t order_check_words[$];
int order_check_kinds[$];
paddr_t order_read_word[int];
paddr_t order_atomic_word[int];
bit order_atomic_r_done[int];
bit order_atomic_b_done[int];

always @(posedge clk) begin
  if (!rst_n) begin
    order_check_words.delete();
    order_check_kinds.delete();
    order_read_word.delete();
    order_atomic_word.delete();
    order_atomic_r_done.delete();
    order_atomic_b_done.delete();
  end else if (order_watch) begin
    if (harness.chk_rsp_valid && order_check_words.size() > 0) begin
      automatic paddr_t word = order_check_words.pop_front();
      automatic int kind = order_check_kinds.pop_front();
      if (kind == int'(CHK_PTE_UPDATE) && !harness.chk_rsp.allow) order_refused(word, RefuseCheckUpdate);
      else if (kind == int'(CHK_PTE_UPDATE) && !harness.chk_rsp.atomic_ok) order_refused(word, RefuseAtomicOk);
      else if (kind == int'(CHK_PTE_READ) && !harness.chk_rsp.allow) order_refused(word, RefuseCheckRead);
    end
    if (harness.chk_req_valid && harness.chk_req_ready) begin
      order_check_words.push_back({harness.chk_req.paddr[PaWidth-1:3], 3'b000});
      order_check_kinds.push_back(int'(harness.chk_req.kind));
    end
    if (harness.axi_ar_valid && harness.axi_ar_ready) begin
      order_read_word[int'(harness.axi_ar.id)] = {harness.axi_ar.addr[PaWidth-1:3], 3'b000};
    end
    if (harness.axi_aw_valid && harness.axi_aw_ready && harness.axi_aw.atop == AxiAtopCompare) begin
      order_atomic_word[int'(harness.axi_aw.id)] = {harness.axi_aw.addr[PaWidth-1:3], 3'b000};
      order_atomic_r_done[int'(harness.axi_aw.id)] = 1'b0;
      order_atomic_b_done[int'(harness.axi_aw.id)] = 1'b0;
    end
    if (harness.axi_r_valid && harness.axi_r_ready) begin
      automatic int id = int'(harness.axi_r.id);
      automatic bit error = harness.axi_r.resp[1];
      automatic bit decerr = harness.axi_r.resp == AxiRespDecerr;
      if (order_atomic_word.exists(id) && !order_atomic_r_done[id]) begin
        if (error) order_refused(order_atomic_word[id], decerr ? RefuseDecerrR : RefuseSlverrR);
        order_atomic_r_done[id] = 1'b1;
        if (order_atomic_b_done[id]) order_atomic_word.delete(id);
      end else if (order_read_word.exists(id)) begin
        if (error) order_refused(order_read_word[id], decerr ? RefuseDecerrRead : RefuseSlverrRead);
        order_read_word.delete(id);
      end
    end
    if (harness.axi_b_valid && harness.axi_b_ready && order_atomic_word.exists(int'(harness.axi_b.id))) begin
      automatic int id = int'(harness.axi_b.id);
      if (harness.axi_b.resp[1]) begin
        order_refused(order_atomic_word[id],
                      (harness.axi_b.resp == AxiRespDecerr) ? RefuseDecerrB : RefuseSlverrB);
      end
      order_atomic_b_done[id] = 1'b1;
      if (order_atomic_r_done[id]) order_atomic_word.delete(id);
    end
  end
end

// Note a refusal met at the ports, which must be one the round placed
function automatic void order_refused(paddr_t word, int kind);
  if (!order_kind_of.exists(word) || order_kind_of[word] != kind) begin
    order_unplanned++;
    test_errors++;
    $error("%s: %s at %h, which the round did not place", test_name, order_refusal_name(kind), word);
    return;
  end
  order_round_met[kind][order_place_of[word]] = 1'b1;
endfunction

// Name regimes, refusals, PTEs and access kinds for the report
function automatic string order_regime_name(int regime);
  case (regime)
    0: return "Sv39";
    1: return "Sv48";
    2: return "Sv39x4";
    3: return "Sv48x4";
    4: return "Sv39 over Sv39x4";
    5: return "Sv39 over Sv48x4";
    6: return "Sv48 over Sv39x4";
    7: return "Sv48 over Sv48x4";
    8: return "Sv39 over Bare";
    default: return "Sv48 over Bare";
  endcase
endfunction

function automatic string order_family(int regime);
  if (regime < 2) return "single stage";
  if (regime < OrderFirstTwo) return "G stage only";
  if (regime < OrderFirstBare) return "two-stage";
  return "two-stage over Bare";
endfunction

function automatic string order_refusal_name(int kind);
  case (kind)
    RefuseCheckUpdate: return "update allow=0";
    RefuseAtomicOk: return "update atomic_ok=0";
    RefuseSlverrR: return "AtomicCompare SLVERR on R";
    RefuseSlverrB: return "AtomicCompare SLVERR on B";
    RefuseDecerrR: return "AtomicCompare DECERR on R";
    RefuseDecerrB: return "AtomicCompare DECERR on B";
    RefuseCheckRead: return "read allow=0";
    RefuseSlverrRead: return "read SLVERR";
    default: return "read DECERR";
  endcase
endfunction

function automatic string order_place_name(int place);
  case (place)
    PlaceSingleLeaf: return "single-stage leaf";
    PlaceSingleTable: return "single-stage table PTE";
    PlaceVsLeaf: return "VS leaf";
    PlaceVsTable: return "VS table PTE";
    PlaceGLeafOnly: return "G leaf (G stage only)";
    PlaceGLeafTwo: return "final G leaf (two-stage)";
    PlaceGTableLeaf: return "G leaf of the VS leaf's table page";
    default: return "G table PTE";
  endcase
endfunction

function automatic string order_access_name(int kind);
  case (kind)
    0: return "load";
    1: return "HLVX";
    2: return "store";
    3: return "AMO";
    4: return "fetch on a DTLB port";
    default: return "fetch on the ITLB port";
  endcase
endfunction

function automatic int order_access_kind(sys_lookup lookup);
  case (lookup.req.access)
    ACC_LOAD: return lookup.req.hlvx ? 1 : 0;
    ACC_STORE: return 2;
    ACC_AMO: return 3;
    default: return (lookup.port == ItlbPort) ? 5 : 4;
  endcase
endfunction

function automatic string order_outcome(lookup_rsp_t rsp);
  return rsp.fault ? $sformatf("cause %0d", rsp.cause) : "translation";
endfunction

// Tell whether a run must meet a pair: updates refused at each leaf, reads refused anywhere
function automatic bit order_planned(int kind, int place);
  if (kind >= OrderUpdateRefusals) return 1'b1;
  return place inside {PlaceSingleLeaf, PlaceVsLeaf, PlaceGLeafOnly, PlaceGLeafTwo, PlaceGTableLeaf};
endfunction

// Pick a regime that has the PTE
function automatic int order_regime_for(int place);
  int two = OrderFirstTwo + $urandom_range(3, 0);
  int bare = OrderFirstBare + $urandom_range(1, 0);
  case (place)
    PlaceSingleLeaf, PlaceSingleTable: return $urandom_range(1, 0);
    PlaceGLeafOnly: return 2 + $urandom_range(1, 0);
    PlaceVsLeaf, PlaceVsTable: return ($urandom_range(3, 0) == 0) ? bare : two;
    PlaceGLeafTwo, PlaceGTableLeaf: return two;
    PlaceGTable: return $urandom_range(1, 0) ? 2 + $urandom_range(1, 0) : two;
    default: return $urandom_range(OrderRegimes - 1, 0);
  endcase
endfunction

// Tell whether a regime has the PTE
function automatic bit order_place_fits(int place, int regime);
  case (place)
    PlaceSingleLeaf, PlaceSingleTable: return regime < 2;
    PlaceGLeafOnly: return regime inside {2, 3};
    PlaceVsLeaf, PlaceVsTable: return regime >= OrderFirstTwo;
    PlaceGLeafTwo, PlaceGTableLeaf: return regime >= OrderFirstTwo && regime < OrderFirstBare;
    default: return regime >= 2 && regime < OrderFirstBare;
  endcase
endfunction

// Pick the first refusal of a round, most often a planned pair met least so far
function automatic void order_pick(output int kind, output int place);
  int draw = $urandom_range(99, 0);
  int kinds[$];
  int places[$];
  int least = -1;
  kind = -1;
  place = -1;
  if (draw < 30) return;
  if (draw < 75) begin
    for (int k = 0; k < OrderRefusals; k++) begin
      for (int p = 0; p < OrderPlaces; p++) begin
        if (!order_planned(k, p)) continue;
        if (least < 0 || order_met[k][p] < least) begin
          least = order_met[k][p];
          kinds.delete();
          places.delete();
        end
        if (order_met[k][p] == least) begin
          kinds.push_back(k);
          places.push_back(p);
        end
      end
    end
    draw = $urandom_range(kinds.size() - 1, 0);
    kind = kinds[draw];
    place = places[draw];
    return;
  end
  do begin
    kind = $urandom_range(OrderRefusals - 1, 0);
    place = $urandom_range(OrderPlaces - 1, 0);
  end while (!order_planned(kind, place));
endfunction

// Name the two-stage store kinds for the report
function automatic string order_dirty_name(int dirty);
  case (dirty)
    DirtyRefusedCheck: return "VS D update refused, allow=0";
    DirtyRefusedAtomicOk: return "VS D update refused, atomic_ok=0";
    DirtyRefusedSlverr: return "VS D update refused, SLVERR";
    DirtyRefusedDecerr: return "VS D update refused, DECERR";
    DirtyPteStoreFault: return "VS D update faults in the G stage";
    DirtyFinalNoWrite: return "final G leaf without W, VS leaf needs D";
    default: return "final G leaf without W, VS D update refused";
  endcase
endfunction

// Pick a round aimed at one two-stage store kind, the one met least so far
function automatic int order_dirty_pick();
  int least = -1;
  int picks[$];
  if ($urandom_range(99, 0) >= DirtyRoundPercent) return -1;
  for (int dirty = 0; dirty < DirtyTargets; dirty++) begin
    if (least < 0 || order_dirty_rounds[dirty] < least) begin
      least = order_dirty_rounds[dirty];
      picks.delete();
    end
    if (order_dirty_rounds[dirty] == least) picks.push_back(dirty);
  end
  return picks[$urandom_range(picks.size() - 1, 0)];
endfunction

// Refusal that a round aimed at a refused VS D update places on the VS leaf
function automatic int order_dirty_refusal(int dirty);
  bit on_b = $urandom_range(1, 0);
  case (dirty)
    DirtyRefusedCheck: return RefuseCheckUpdate;
    DirtyRefusedAtomicOk: return RefuseAtomicOk;
    DirtyRefusedSlverr: return on_b ? RefuseSlverrB : RefuseSlverrR;
    DirtyRefusedDecerr: return on_b ? RefuseDecerrB : RefuseDecerrR;
    default: return -1;
  endcase
endfunction

// Shape the leaves of a round aimed at a two-stage store kind
// The VS leaf allows a store and has D clear, and only the final G leaf or the
// G leaf of the VS leaf's table page withholds W.
function automatic void order_dirty_leaves(int dirty);
  order_leaf.v = 1'b1;
  order_leaf.r = 1'b1;
  order_leaf.w = 1'b1;
  order_leaf.g = 1'b0;
  order_leaf.a = (dirty == DirtyFinalNoWrite) ? ($urandom_range(99, 0) >= 30) : 1'b1;
  order_leaf.d = 1'b0;
  order_leaf.reserved = '0;
  order_leaf.pbmt = PBMT_PMA;

  order_g_table.v = 1'b1;
  order_g_table.r = 1'b1;
  order_g_table.u = 1'b1;
  order_g_table.a = 1'b1;
  order_g_table.w = dirty != DirtyPteStoreFault;
  order_g_table.reserved = '0;
  order_g_table.pbmt = PBMT_PMA;

  order_g_leaf.v = 1'b1;
  order_g_leaf.r = 1'b1;
  order_g_leaf.u = 1'b1;
  order_g_leaf.g = 1'b0;
  order_g_leaf.reserved = '0;
  order_g_leaf.pbmt = PBMT_PMA;
  if (dirty == DirtyFinalNoWrite) order_g_leaf.w = 1'b0;
  else if (dirty <= DirtyRefusedDecerr) order_g_leaf.w = $urandom_range(1, 0);
  else order_g_leaf.w = 1'b1;
  if (!order_g_leaf.w) order_g_leaf.d = 1'b0;
endfunction

// Tell whether a lookup is a two-stage store that the VS leaf, as written, allows with D clear
function automatic bit order_vs_store_needs_d(sys_lookup lookup);
  xlate_ctx_t ctx = lookup.req.ctx;
  if (!(lookup.req.access inside {ACC_STORE, ACC_AMO})) return 1'b0;
  if (order_regime < OrderFirstTwo || order_regime >= OrderFirstBare) return 1'b0;
  if (!ctx.adue || !ctx.vs_adue || order_misaligned) return 1'b0;
  if (!order_leaf.v || !order_leaf.r || !order_leaf.w || order_leaf.d) return 1'b0;
  if (order_leaf.reserved != '0 || order_leaf.pbmt == PBMT_RSV) return 1'b0;
  if (order_leaf.pbmt != PBMT_PMA && !ctx.vs_pbmte) return 1'b0;
  if (ctx.priv == PRIV_U) return order_leaf.u;
  return !order_leaf.u || ctx.vs_sum;
endfunction

// Sort an answered lookup into the two-stage store kinds, by its stimulus and the model's answer
// Returns the kinds as bits, or 0 for none of them.
function automatic int order_dirty_kinds(sys_lookup lookup);
  lookup_rsp_t want = lookup.expected;
  paddr_t leaf_word = {order_leaf_addr[PaWidth-1:3], 3'b000};
  int refusal = order_kind_of.exists(leaf_word) ? order_kind_of[leaf_word] : -1;
  bit refused_alone = refusal >= 0 && refusal < OrderUpdateRefusals && order_kind_of.size() == 1;
  int kinds = 0;
  if (!order_vs_store_needs_d(lookup) || !want.fault) return 0;

  // Refused D update alone, an access fault
  if (order_leaf.a && refused_alone && want.cause == CAUSE_STORE_ACCESS) begin
    case (refusal)
      RefuseCheckUpdate: kinds |= 1 << DirtyRefusedCheck;
      RefuseAtomicOk: kinds |= 1 << DirtyRefusedAtomicOk;
      RefuseSlverrR, RefuseSlverrB: kinds |= 1 << DirtyRefusedSlverr;
      default: kinds |= 1 << DirtyRefusedDecerr;
    endcase
    if (!order_g_leaf.w) kinds |= 1 << DirtyFinalNoWriteRefused;
  end

  // G-stage fault of the store to the VS leaf, at the leaf's guest-physical address
  if (order_leaf.a && !order_g_table.w && order_kind_of.size() == 0 &&
      want.cause == CAUSE_STORE_GUEST && want.implicit && want.implicit_write &&
      want.gpa == order_leaf_gpa) begin
    kinds |= 1 << DirtyPteStoreFault;
  end

  // Final G leaf without W, met after the VS update
  if (!order_g_leaf.w && order_kind_of.size() == 0 && want.cause == CAUSE_STORE_GUEST &&
      !want.implicit) begin
    kinds |= 1 << DirtyFinalNoWrite;
  end
  return kinds;
endfunction

// Draw leaf bits: every permission encoding, the reserved W-only and WX among them
function automatic pte_t order_flags(bit g_stage, int level);
  pte_t pte = '0;
  int draw = $urandom_range(99, 0);
  pte.v = $urandom_range(99, 0) >= 2;
  if (draw < 10) {pte.x, pte.w, pte.r} = 3'b001;
  else if (draw < 30) {pte.x, pte.w, pte.r} = 3'b011;
  else if (draw < 40) {pte.x, pte.w, pte.r} = 3'b101;
  else if (draw < 75) {pte.x, pte.w, pte.r} = 3'b111;
  else if (draw < 90) {pte.x, pte.w, pte.r} = 3'b100;
  else if (draw < 95) {pte.x, pte.w, pte.r} = 3'b010;
  else {pte.x, pte.w, pte.r} = 3'b110;
  if (level == 0 && $urandom_range(99, 0) < 2) {pte.x, pte.w, pte.r} = 3'b000;
  pte.u = g_stage ? ($urandom_range(99, 0) >= 10) : bit'($urandom_range(1, 0));
  pte.a = $urandom_range(99, 0) >= 55;
  pte.d = $urandom_range(99, 0) >= 55;
  pte.g = !g_stage && $urandom_range(99, 0) < 10;
  draw = $urandom_range(99, 0);
  if (draw < 3) pte.reserved = 7'(1 << $urandom_range(6, 0));
  else if (draw < 5) pte.pbmt = PBMT_RSV;
  else if (draw < 15) pte.pbmt = $urandom_range(1, 0) ? PBMT_NC : PBMT_IO;
  return pte;
endfunction

// Make a leaf that a refusal names likely to need an A update, or a D update alone
function automatic pte_t order_bias(pte_t pte);
  pte_t biased = pte;
  int draw = $urandom_range(99, 0);
  if (draw < 55) biased.a = 1'b0;
  else if (draw < 90) {biased.a, biased.d} = 2'b10;
  if ($urandom_range(99, 0) < 85) begin
    biased.v = 1'b1;
    biased.reserved = '0;
    if (biased.pbmt == PBMT_RSV) biased.pbmt = PBMT_PMA;
  end
  return biased;
endfunction

// Draw the page size of a leaf
function automatic page_size_e order_page_size(bit g_stage);
  int draw = $urandom_range(99, 0);
  if (draw < 60) return SIZE_4K;
  if (draw < 70) return SIZE_64K;
  if (draw < (g_stage ? 95 : 90)) return SIZE_2M;
  return SIZE_1G;
endfunction

// Draw a 4 KiB piece in a regime's address range, now and then out of it
function automatic vaddr_t order_random_va(int bits, bit sign_extend);
  vaddr_t va = {$urandom, $urandom};
  va &= (vaddr_t'(1) << (bits - 1)) - 1;
  if (sign_extend && $urandom_range(3, 0) == 0) va |= ~((vaddr_t'(1) << (bits - 1)) - 1);
  if ($urandom_range(99, 0) == 0) va ^= vaddr_t'(1) << (bits + 2);
  va[PageOffsetWidth-1:0] = '0;
  return va;
endfunction

// Write a leaf at its level, a Svnapot page as its 16 PTEs
function automatic void order_write_leaf(alp_pt_builder builder, vaddr_t va, ppn_t ppn,
                                         page_size_e size, pte_t flags, bit misaligned);
  vaddr_t base = va & ~((vaddr_t'(alp_size_pages(size)) << PageOffsetWidth) - 1);
  if (size == SIZE_64K) builder.map(base, ppn, size, flags);
  else builder.map_level(base, misaligned ? ppn + 1 : ppn, alp_size_level(size), flags);
endfunction

// Count the unusual encodings of a leaf
function automatic void order_note_leaf(string stage, pte_t pte, page_size_e size, bit misaligned,
                                        bit pbmte);
  string notes = "";
  if (!pte.v) notes = {notes, " invalid"};
  if (pte.w && !pte.r) notes = {notes, " W without R"};
  if ({pte.x, pte.w, pte.r} == 3'b000) notes = {notes, " pointer at level 0"};
  if (pte.reserved != '0) notes = {notes, " reserved bits"};
  if (pte.pbmt == PBMT_RSV) notes = {notes, " reserved PBMT"};
  else if (pte.pbmt != PBMT_PMA && !pbmte) notes = {notes, " PBMT with PBMTE clear"};
  if (misaligned) notes = {notes, " misaligned superpage"};
  if (size == SIZE_64K) notes = {notes, " Svnapot"};
  if (notes == "") return;
  order_leaf_note = {order_leaf_note, " ", stage, ":", notes};
  order_notes[{stage, notes}] = order_notes.exists({stage, notes}) ? order_notes[{stage, notes}] + 1 : 1;
endfunction

// Place a refusal on a PTE word, at the ports and in the model
function automatic void order_place(int kind, int place, paddr_t addr);
  paddr_t word = {addr[PaWidth-1:3], 3'b000};
  if (order_kind_of.exists(word)) return;
  case (kind)
    RefuseCheckUpdate: begin
      chk_knobs.deny_rules.push_back(alp_rule(word, word + 7, AxiRespOkay, -1, -1,
                                              1 << CHK_PTE_UPDATE));
    end
    RefuseAtomicOk: begin
      chk_knobs.atomic_rules.push_back(alp_rule(word, word + 7, AxiRespOkay, -1, -1,
                                                1 << CHK_PTE_UPDATE));
    end
    RefuseSlverrR, RefuseSlverrB, RefuseDecerrR, RefuseDecerrB: begin
      axi_knobs.error_rules.push_back(alp_rule(
          word, word + 7, (kind inside {RefuseSlverrR, RefuseSlverrB}) ? AxiRespSlverr : AxiRespDecerr,
          -1, -1, OrderAxiWrites, (kind inside {RefuseSlverrR, RefuseDecerrR}) ? OrderOnR : OrderOnB));
    end
    RefuseCheckRead: chk_knobs.deny_rules.push_back(alp_rule(word, word + 7));
    RefuseSlverrRead: axi_knobs.error_rules.push_back(alp_rule(word, word + 7, AxiRespSlverr));
    default: axi_knobs.error_rules.push_back(alp_rule(word, word + 7, AxiRespDecerr));
  endcase
  model.deny(word, word + 7, kind >= OrderUpdateRefusals, kind < OrderUpdateRefusals);
  order_kind_of[word] = kind;
  order_place_of[word] = place;
  order_placed = {order_placed, $sformatf("%s%s at %s %h", (order_placed == "") ? "" : ", ",
                                          order_refusal_name(kind), order_place_name(place), word)};
endfunction

// Drop the refusals of a round
function automatic void order_clear();
  chk_knobs.deny_rules.delete();
  chk_knobs.atomic_rules.delete();
  axi_knobs.error_rules.delete();
  model.clear_denials();
  order_kind_of.delete();
  order_place_of.delete();
  order_d_allowed.delete();
  order_lookups.delete();
  order_placed = "";
  order_leaf_note = "";
  for (int place = 0; place < OrderPlaces; place++) order_words[place].delete();
  for (int kind = 0; kind < OrderRefusals; kind++) begin
    for (int place = 0; place < OrderPlaces; place++) order_round_met[kind][place] = 1'b0;
  end
endfunction

// Build the round's tables and page: fresh roots, ASID and VMID, so nothing cached applies
task automatic order_build(int round, int regime, int first_kind, int first_place);
  atp_mode_t vs_mode = (regime inside {1, 6, 7, 9}) ? AtpSv48 : AtpSv39;
  atp_mode_t g_mode = (regime inside {3, 5, 7}) ? AtpSv48 : AtpSv39;
  asid_t asid = asid_t'(round + 1);
  vmid_t vmid = vmid_t'(round + 1);
  bit adue = $urandom_range(99, 0) < 70;
  bit vs_adue = adue && $urandom_range(99, 0) < 70;
  bit pbmte = $urandom_range(99, 0) < 80;
  bit vs_pbmte = pbmte && $urandom_range(99, 0) < 80;
  bit update = first_kind >= 0 && first_kind < OrderUpdateRefusals;
  bit misaligned = 1'b0;
  bit g_misaligned = 1'b0;
  int level;
  int g_level;
  alp_pt_builder vs;
  alp_pt_builder g;
  alp_page_pool guest_pool;
  ppn_t host;
  ppn_t gppn;
  vaddr_t table_gpa;

  // Let the refused update happen under Svadu in most rounds
  if (update && $urandom_range(99, 0) < 85) begin
    adue = 1'b1;
    if (first_place == PlaceVsLeaf) vs_adue = 1'b1;
  end
  if (order_dirty >= 0) begin
    adue = 1'b1;
    vs_adue = 1'b1;
  end

  order_regime = regime;
  order_has_vs = regime < 2 || regime >= OrderFirstTwo;
  order_has_g = regime >= 2 && regime < OrderFirstBare;
  order_size = order_page_size(1'b0);
  order_g_size = order_page_size(1'b1);
  level = alp_size_level(order_size);
  g_level = alp_size_level(order_g_size);
  misaligned = level > 0 && order_dirty < 0 && $urandom_range(99, 0) < 5;
  g_misaligned = g_level > 0 && order_dirty < 0 && $urandom_range(99, 0) < 5;
  order_misaligned = misaligned;
  order_leaf = order_flags(1'b0, level);
  order_g_leaf = order_flags(1'b1, g_level);
  order_g_table = order_flags(1'b1, 0);
  order_g_table.x = $urandom_range(99, 0) < 20;
  order_g_table.r = $urandom_range(99, 0) >= 8;
  order_g_table.w = $urandom_range(99, 0) >= 35;
  if (!order_g_table.r && !order_g_table.x) order_g_table.w = 1'b0;
  if (!order_g_table.r && !order_g_table.x && !order_g_table.w) order_g_table.r = 1'b1;
  order_g_table.v = $urandom_range(99, 0) >= 2;
  order_g_table.pbmt = PBMT_PMA;
  order_g_table.reserved = '0;
  if (update && first_place inside {PlaceSingleLeaf, PlaceVsLeaf}) order_leaf = order_bias(order_leaf);
  if (update && first_place inside {PlaceGLeafOnly, PlaceGLeafTwo}) order_g_leaf = order_bias(order_g_leaf);
  if (update && first_place == PlaceGTableLeaf) order_g_table = order_bias(order_g_table);
  if (order_dirty >= 0) order_dirty_leaves(order_dirty);
  order_leaf_note = "";

  case (regime)
    0, 1: begin
      vs = new(mem, pool, vs_mode, 0);
      order_ctx = ctx_single(vs_mode, vs.root(), asid, PRIV_S, adue);
      order_piece = order_random_va((vs_mode == AtpSv48) ? Sv48VaBits : Sv39VaBits, 1'b1);
      host = host_page(order_size);
      order_write_leaf(vs, order_piece, host, order_size, order_leaf, misaligned);
      order_leaf_addr = vs.pte_addr(order_piece, level);
      order_words[PlaceSingleLeaf].push_back(order_leaf_addr);
      for (int l = level + 1; l < int'(vs.levels()); l++) begin
        order_words[PlaceSingleTable].push_back(vs.pte_addr(order_piece, l));
      end
    end
    2, 3: begin
      g = new(mem, pool, g_mode, 1);
      order_ctx = ctx_guest(AtpBare, '0, asid, g_mode, g.root(), vmid, PRIV_S, adue);
      order_piece = order_random_va((g_mode == AtpSv48) ? Sv48x4GpaBits + 1 : Sv39x4GpaBits + 1,
                                    1'b0);
      order_gpa = order_piece;
      host = host_page(order_g_size);
      order_write_leaf(g, order_piece, host, order_g_size, order_g_leaf, g_misaligned);
      order_g_leaf_addr = g.pte_addr(order_piece, g_level);
      order_words[PlaceGLeafOnly].push_back(order_g_leaf_addr);
      for (int l = g_level + 1; l < int'(g.levels()); l++) begin
        order_words[PlaceGTable].push_back(g.pte_addr(order_piece, l));
      end
    end
    default: begin
      bit bare = regime >= OrderFirstBare;
      longint unsigned span = alp_size_pages(order_size);
      if (!bare) begin
        g = new(mem, pool, g_mode, 1);
        guest_pool = new(GuestTableFirst, GuestTablePages);
        vs = new(mem, guest_pool, vs_mode, 0);
        vs.attach_gstage(g, alp_pte_flags("VRWUAD"));
      end else begin
        vs = new(mem, pool, vs_mode, 0);
      end
      order_ctx = ctx_guest(vs_mode, vs.root(), asid, AtpBare, '0, vmid, PRIV_S, adue);
      if (!bare) begin
        order_ctx.hgatp_mode = g_mode;
        order_ctx.hgatp_ppn = g.root();
      end
      order_piece = order_random_va((vs_mode == AtpSv48) ? Sv48VaBits : Sv39VaBits, 1'b1);

      // Map the data guest page, the host page itself over a Bare G stage
      gppn = bare ? host_page(order_size) :
          ppn_t'(44'h100000) + ppn_t'((longint'({$urandom} % 64'h0F0_0000) / span) * span);
      order_write_leaf(vs, order_piece, gppn, order_size, order_leaf, misaligned);
      order_leaf_addr = vs.host_addr(vs.pte_addr(order_piece, level));
      order_leaf_gpa = vaddr_t'(vs.pte_addr(order_piece, level));
      order_words[PlaceVsLeaf].push_back(order_leaf_addr);
      for (int l = level + 1; l < int'(vs.levels()); l++) begin
        order_words[PlaceVsTable].push_back(vs.host_addr(vs.pte_addr(order_piece, l)));
      end
      order_gpa = (vaddr_t'(gppn | (ppn_t'(order_piece >> PageOffsetWidth) & ppn_t'(span - 1))))
          << PageOffsetWidth;

      // Map the final G leaf, and give the page that holds the VS leaf its own G leaf
      if (!bare) begin
        host = host_page(order_g_size);
        order_write_leaf(g, order_gpa, host, order_g_size, order_g_leaf, g_misaligned);
        order_g_leaf_addr = g.pte_addr(order_gpa, g_level);
        order_words[PlaceGLeafTwo].push_back(order_g_leaf_addr);
        for (int l = g_level + 1; l < int'(g.levels()); l++) begin
          order_words[PlaceGTable].push_back(g.pte_addr(order_gpa, l));
        end
        table_gpa = vs.pte_addr(order_piece, level) & ~vaddr_t'(64'hFFF);
        g.map(table_gpa, vs.table_host[ppn_t'(table_gpa >> PageOffsetWidth)], SIZE_4K,
              order_g_table);
        order_g_table_addr = g.pte_addr(table_gpa, 0);
        order_words[PlaceGTableLeaf].push_back(order_g_table_addr);
      end
    end
  endcase
  order_ctx.pbmte = pbmte;
  order_ctx.vs_pbmte = (regime >= OrderFirstTwo) ? vs_pbmte : 1'b0;
  order_ctx.vs_adue = (regime >= OrderFirstTwo) ? vs_adue : 1'b0;

  // Keep the leaves as written, with their notes
  order_leaf = order_has_vs ? pte_t'(mem.read64(order_leaf_addr)) : '0;
  order_g_leaf = order_has_g ? pte_t'(mem.read64(order_g_leaf_addr)) : '0;
  order_g_table = (regime >= OrderFirstTwo && regime < OrderFirstBare) ?
      pte_t'(mem.read64(order_g_table_addr)) : '0;
  if (order_has_vs) order_note_leaf(regime < 2 ? "leaf" : "VS leaf", order_leaf, order_size,
                                    misaligned, regime < 2 ? pbmte : vs_pbmte);
  if (order_has_g) order_note_leaf("G leaf", order_g_leaf, order_g_size, g_misaligned, pbmte);
endtask

// Send one round's lookups to the page, most in the same cycle so that they merge
task automatic order_send(int round, bit shared);
  int count;
  int draw = $urandom_range(99, 0);
  bit together = order_dirty >= 0 || $urandom_range(99, 0) < 60;
  int main_core = $urandom_range(NumCores - 1, 0);
  if (draw < 10) count = 1;
  else if (draw < 35) count = 2;
  else if (draw < 60) count = 3;
  else if (draw < 80) count = 4;
  else if (draw < 90) count = 5;
  else count = 6;
  if (order_dirty >= 0 && count < 2) count = 2;
  for (int i = 0; i < count; i++) begin
    int core = main_core;
    int port;
    access_e access;
    xlate_ctx_t ctx = order_ctx;
    vaddr_t va = order_piece | (vaddr_t'($urandom_range(511, 0)) << 3);
    sys_lookup lookup;
    if ($urandom_range(99, 0) < (shared ? 40 : 15)) core = $urandom_range(NumCores - 1, 0);
    port = ($urandom_range(99, 0) < 20) ? int'(ItlbPort) : $urandom_range(1, 0);
    draw = $urandom_range(99, 0);
    if (draw < 35) access = ACC_LOAD;
    else if (draw < 60) access = ACC_STORE;
    else if (draw < 80) access = ACC_AMO;
    else access = ACC_FETCH;
    ctx.priv = $urandom_range(1, 0) ? PRIV_S : PRIV_U;
    if (order_has_vs && $urandom_range(99, 0) < 60) ctx.priv = order_leaf.u ? PRIV_U : PRIV_S;
    ctx.sum = $urandom_range(1, 0);
    ctx.mxr = $urandom_range(1, 0);
    ctx.vs_sum = $urandom_range(1, 0);
    ctx.vs_mxr = $urandom_range(1, 0);

    // Lead an aimed round with a store on a DTLB port, and send a load beside it
    if (order_dirty >= 0 && i < 2) begin
      access = (i == 1) ? ACC_LOAD : ($urandom_range(1, 0) ? ACC_STORE : ACC_AMO);
      port = $urandom_range(1, 0);
      ctx.priv = order_leaf.u ? PRIV_U : PRIV_S;
    end
    lookup = push(core, port, va, access, ctx, 1'b1, $sformatf("fault order round %0d lookup %0d", round, i));
    if (ctx.virt && lookup.req.access == ACC_LOAD && $urandom_range(99, 0) < 20) lookup.req.hlvx = 1'b1;

    // Note the D updates the model makes for this lookup from the tables as they are now
    void'(model.predict(lookup.req, scoreboard.ctrl, core_id_t'(core)));
    foreach (model.updates[k]) begin
      pte_t old_pte = pte_t'(model.updates[k].old_pte);
      pte_t new_pte = pte_t'(model.updates[k].new_pte);
      if (new_pte.d && !old_pte.d) order_d_allowed[model.updates[k].addr] = 1'b1;
    end

    // Allow the G-stage D that a speculative A update of the VS leaf sets on the leaf of its page
    // A walk may set A for an access that then faults, so predict it for the widest load.
    if (order_regime >= OrderFirstTwo && order_regime < OrderFirstBare) begin
      lookup_req_t widest = lookup.req;
      widest.access = ACC_LOAD;
      widest.hlvx = 1'b0;
      widest.ctx.priv = PRIV_S;
      widest.ctx.sum = 1'b1;
      widest.ctx.mxr = 1'b1;
      widest.ctx.vs_sum = 1'b1;
      widest.ctx.vs_mxr = 1'b1;
      void'(model.predict(widest, scoreboard.ctrl, core_id_t'(core)));
      foreach (model.updates[k]) begin
        pte_t old_pte = pte_t'(model.updates[k].old_pte);
        pte_t new_pte = pte_t'(model.updates[k].new_pte);
        if (model.updates[k].addr == order_g_table_addr && new_pte.d && !old_pte.d) begin
          order_d_allowed[order_g_table_addr] = 1'b1;
        end
      end
    end
    order_lookups.push_back(lookup);
    if (!together) wait_cycles($urandom_range(40, 0));
  end
endtask

// Describe a lookup of the round and its neighbours for a failing case
function automatic string order_stimulus(int round, sys_lookup lookup);
  string others = "";
  foreach (order_lookups[i]) begin
    if (order_lookups[i] == lookup) continue;
    others = {others, $sformatf(" %s/core %0d/priv %0d accepted %0d", order_access_name(order_access_kind(order_lookups[i])),
                                order_lookups[i].core, order_lookups[i].req.ctx.priv,
                                order_lookups[i].accept_cycle)};
  end
  return $sformatf({"round %0d, %s, va %h, %s page, leaf %h at %h, G %s leaf %h at %h, ",
                    "G leaf of the VS table page %h at %h, refusals [%s], notes [%s]; ",
                    "lookup core %0d port %0d %s accepted %0d, priv %0d sum %0b mxr %0b ",
                    "vs_sum %0b vs_mxr %0b adue %0b vs_adue %0b pbmte %0b vs_pbmte %0b; ",
                    "other lookups [%s ]"},
                   round, order_regime_name(order_regime), lookup.req.vaddr, order_size.name(),
                   order_leaf, order_leaf_addr, order_g_size.name(), order_g_leaf,
                   order_g_leaf_addr, order_g_table, order_g_table_addr, order_placed,
                   order_leaf_note, lookup.core, lookup.port,
                   order_access_name(order_access_kind(lookup)), lookup.accept_cycle,
                   lookup.req.ctx.priv, lookup.req.ctx.sum, lookup.req.ctx.mxr,
                   lookup.req.ctx.vs_sum, lookup.req.ctx.vs_mxr, lookup.req.ctx.adue,
                   lookup.req.ctx.vs_adue, lookup.req.ctx.pbmte, lookup.req.ctx.vs_pbmte, others);
endfunction

// List the refusals met in the round, for the kind of a failing case
function automatic string order_met_text();
  string text = "";
  for (int kind = 0; kind < OrderRefusals; kind++) begin
    for (int place = 0; place < OrderPlaces; place++) begin
      if (!order_round_met[kind][place]) continue;
      text = {text, (text == "") ? "" : " and ", order_refusal_name(kind), " at ",
              order_place_name(place)};
    end
  end
  return (text == "") ? "no refusal met" : text;
endfunction

// Count the round, check the A and D bits left in memory, and record failing cases
function automatic void order_account(int round);
  longint first_answer = -1;
  int together = 0;
  bit kinds_seen[OrderAccessKinds];
  int mixed = 0;
  pte_t leaf_now = order_has_vs ? pte_t'(mem.read64(order_leaf_addr)) : '0;
  pte_t g_leaf_now = order_has_g ? pte_t'(mem.read64(order_g_leaf_addr)) : '0;
  bit two_stage = order_regime >= OrderFirstTwo && order_regime < OrderFirstBare;
  pte_t g_table_now = two_stage ? pte_t'(mem.read64(order_g_table_addr)) : '0;

  order_regime_rounds[order_regime]++;
  if (order_has_g || order_regime < 2) begin
    if (order_ctx.adue) order_svadu_rounds++;
    else order_svade_rounds++;
  end
  if (order_regime >= OrderFirstTwo && !order_ctx.vs_adue) order_vs_svade_rounds++;
  for (int kind = 0; kind < OrderRefusals; kind++) begin
    for (int place = 0; place < OrderPlaces; place++) begin
      if (!order_round_met[kind][place]) continue;
      order_met[kind][place]++;
      if (kind < OrderUpdateRefusals &&
          ((place inside {PlaceSingleLeaf, PlaceVsLeaf} && order_leaf.a && !order_leaf.d) ||
           (place inside {PlaceGLeafOnly, PlaceGLeafTwo} && order_g_leaf.a && !order_g_leaf.d) ||
           (place == PlaceGTableLeaf && order_g_table.a && !order_g_table.d))) begin
        order_d_only_met[place]++;
      end
    end
  end

  // Count the lookups in flight together before the first answer
  foreach (order_lookups[i]) begin
    if (order_lookups[i].answered && (first_answer < 0 || order_lookups[i].answer_cycle < first_answer)) begin
      first_answer = order_lookups[i].answer_cycle;
    end
  end
  foreach (order_lookups[i]) begin
    int kind = order_access_kind(order_lookups[i]);
    if (kind == 5) kind = 4;
    if (order_lookups[i].accept_cycle < first_answer) begin
      together++;
      if (!kinds_seen[kind]) mixed++;
      kinds_seen[kind] = 1'b1;
    end
  end
  if (together >= 2) order_merged_rounds++;
  if (mixed >= 2) order_mixed_rounds++;

  foreach (order_lookups[i]) begin
    sys_lookup lookup = order_lookups[i];
    lookup_rsp_t want = lookup.expected;
    lookup_rsp_t seen = lookup.seen;
    int want_key = want.fault ? int'(want.cause) : -1;
    int seen_key = seen.fault ? int'(seen.cause) : -1;
    string why;
    if (!lookup.answered) continue;
    order_access_count[order_access_kind(lookup)]++;
    if (order_regime < 2) order_priv_count[lookup.req.ctx.priv == PRIV_U ? 0 : 1]++;
    else if (order_regime >= OrderFirstTwo) order_priv_count[lookup.req.ctx.priv == PRIV_U ? 2 : 3]++;
    order_expected_causes[want_key] = order_expected_causes.exists(want_key) ? order_expected_causes[want_key] + 1 : 1;
    order_seen_causes[seen_key] = order_seen_causes.exists(seen_key) ? order_seen_causes[seen_key] + 1 : 1;

    // Count permission faults that the ISA orders ahead of a refused update met in the round
    // A VS-stage update comes before the final G-stage translation, so a fault of that
    // translation counts only against a refused update of the final G leaf.
    if (want.fault && !(want.cause inside {CAUSE_FETCH_ACCESS, CAUSE_LOAD_ACCESS, CAUSE_STORE_ACCESS})) begin
      bit final_g = want.cause inside {CAUSE_FETCH_GUEST, CAUSE_LOAD_GUEST, CAUSE_STORE_GUEST} &&
                    !want.implicit;
      for (int place = 0; place < OrderPlaces; place++) begin
        bit met = 1'b0;
        for (int kind = 0; kind < OrderUpdateRefusals; kind++) met |= order_round_met[kind][place];
        if (final_g && place inside {PlaceVsLeaf, PlaceGTableLeaf}) met = 1'b0;
        if (met) order_perm_over_refusal[place]++;
      end
    end

    // Count the two-stage store kinds, and the loads in flight beside each
    begin
      int kinds = order_dirty_kinds(lookup);
      for (int dirty = 0; dirty < DirtyKinds; dirty++) begin
        if (!kinds[dirty]) continue;
        order_dirty_stores[dirty]++;
        if ((dirty <= DirtyRefusedDecerr || dirty == DirtyFinalNoWriteRefused) &&
            order_round_met[order_kind_of[{order_leaf_addr[PaWidth-1:3], 3'b000}]][PlaceVsLeaf]) begin
          order_dirty_met[dirty]++;
        end
        foreach (order_lookups[j]) begin
          if (order_lookups[j].req.access == ACC_LOAD && order_lookups[j].answered &&
              order_lookups[j].accept_cycle <= lookup.answer_cycle &&
              order_lookups[j].answer_cycle >= lookup.accept_cycle) begin
            order_dirty_loads[dirty]++;
          end
        end
      end
    end

    // Record a failing case, and print the first of each kind in full
    if (!model.rsp_match(want, seen, why)) begin
      int colon = 0;
      string fields;
      string key;
      order_mismatches++;
      while (colon < why.len() && why[colon] != ":") colon++;
      fields = (why.len() > 12 && colon > 12) ? why.substr(12, colon - 1) : why;
      key = $sformatf("%s, %s, %s: expected %s, seen %s (differs in %s)", order_family(order_regime),
                      order_met_text(), order_access_name(order_access_kind(lookup)),
                      order_outcome(want), order_outcome(seen), fields);
      if (!order_case_count.exists(key)) begin
        order_case_count[key] = 0;
        order_case_keys.push_back(key);
        if (order_case_keys.size() <= OrderPrintedCases) begin
          $display("[%0d] %s: failing case %0d: %s", cycle, test_name, order_case_keys.size(), key);
          $display("    stimulus: %s", order_stimulus(round, lookup));
          $display("    expected: %s", model.rsp_string(want));
          $display("    seen:     %s", model.rsp_string(seen));
        end
      end
      order_case_count[key]++;
    end

    // Require A set in each stage after a translated access, and D after a translated store
    if (!seen.fault && !want.fault) begin
      bit store = lookup.req.access inside {ACC_STORE, ACC_AMO};
      if (order_has_vs) begin
        check(leaf_now.a && (leaf_now.d || !store),
              $sformatf("round %0d: %s of %h translated, leaf at %h left as %h", round,
                        order_access_name(order_access_kind(lookup)), lookup.req.vaddr,
                        order_leaf_addr, leaf_now));
      end
      if (order_has_g) begin
        check(g_leaf_now.a && (g_leaf_now.d || !store),
              $sformatf("round %0d: %s of %h translated, G leaf at %h left as %h", round,
                        order_access_name(order_access_kind(lookup)), lookup.req.vaddr,
                        order_g_leaf_addr, g_leaf_now));
      end
    end
  end

  // Allow D on the final G leaf only once the VS leaf has D
  // A store sets the VS leaf's D before its final G-stage translation, so a final
  // G leaf that gained D under a VS leaf still without D was updated out of order.
  if (two_stage && !leaf_now.d) begin
    check(!(g_leaf_now.d && !order_g_leaf.d),
          $sformatf("round %0d: D of the final G leaf at %h set while the VS leaf at %h has none (%s)",
                    round, order_g_leaf_addr, order_leaf_addr, order_placed));
  end

  // Require A and D on the G leaf of the VS leaf's page once the VS leaf changed
  // The VS update is a store through that leaf, which must allow it and get D.
  if (two_stage && leaf_now != order_leaf) begin
    check(g_table_now.a && g_table_now.d,
          $sformatf("round %0d: VS leaf at %h changed from %h to %h, G leaf of its page at %h left as %h",
                    round, order_leaf_addr, order_leaf, leaf_now, order_g_table_addr, g_table_now));
  end

  // Allow D set only where the model sets it for one of the round's lookups
  if (order_has_vs && leaf_now.d && !order_leaf.d) begin
    check(order_d_allowed.exists(order_leaf_addr),
          $sformatf("round %0d: D of the leaf at %h set, which no lookup of the round sets (%s)",
                    round, order_leaf_addr, order_placed));
  end
  if (order_has_g && g_leaf_now.d && !order_g_leaf.d) begin
    check(order_d_allowed.exists(order_g_leaf_addr),
          $sformatf("round %0d: D of the G leaf at %h set, which no lookup of the round sets (%s)",
                    round, order_g_leaf_addr, order_placed));
  end
  if (two_stage && g_table_now.d && !order_g_table.d) begin
    check(order_d_allowed.exists(order_g_table_addr),
          $sformatf("round %0d: D of the G leaf of the VS leaf's page at %h set, which no lookup of the round sets (%s)",
                    round, order_g_table_addr, order_placed));
  end
endfunction

// Print what the run exercised, and fail each planned kind it missed
task automatic order_report();
  string line;
  phase("rounds by regime:");
  for (int regime = 0; regime < OrderRegimes; regime++) begin
    $display("    %s: %0d", order_regime_name(regime), order_regime_rounds[regime]);
    check(order_regime_rounds[regime] > 0, $sformatf("no round of %s", order_regime_name(regime)));
  end
  phase($sformatf("Svadu rounds %0d, Svade rounds %0d, VS-stage Svade rounds %0d", order_svadu_rounds,
                  order_svade_rounds, order_vs_svade_rounds));
  check(order_svadu_rounds > 0 && order_svade_rounds > 0 && order_vs_svade_rounds > 0,
        "Svadu and Svade were not both exercised in each stage");
  phase("lookups by access kind:");
  for (int kind = 0; kind < OrderAccessKinds; kind++) begin
    $display("    %s: %0d", order_access_name(kind), order_access_count[kind]);
    check(order_access_count[kind] > 0, $sformatf("no %s", order_access_name(kind)));
  end
  phase($sformatf("lookups by privilege: U %0d, S %0d, VU %0d, VS %0d", order_priv_count[0],
                  order_priv_count[1], order_priv_count[2], order_priv_count[3]));
  for (int priv = 0; priv < 4; priv++) check(order_priv_count[priv] > 0, "a privilege was never used");
  phase($sformatf("rounds with two or more lookups in flight together %0d, with two or more kinds %0d",
                  order_merged_rounds, order_mixed_rounds));
  check(order_mixed_rounds > 0, "no round had lookups of different kinds in flight together");

  phase("outcomes (expected by the model, seen at the ports):");
  begin
    int outcomes[$] = '{-1, 1, 5, 7, 12, 13, 15, 20, 21, 23};
    foreach (outcomes[i]) begin
      int key = outcomes[i];
      int want = order_expected_causes.exists(key) ? order_expected_causes[key] : 0;
      int seen = order_seen_causes.exists(key) ? order_seen_causes[key] : 0;
      $display("    %s: expected %0d, seen %0d", (key < 0) ? "translation" : $sformatf("cause %0d", key),
               want, seen);
      check(want > 0, $sformatf("the model never expected %s",
                                (key < 0) ? "a translation" : $sformatf("cause %0d", key)));
    end
  end

  phase("leaf encodings drawn:");
  foreach (order_notes[note]) $display("    %s: %0d", note, order_notes[note]);

  phase("rounds in which each refusal was met at the ports, by PTE:");
  for (int kind = 0; kind < OrderRefusals; kind++) begin
    line = $sformatf("    %26s", order_refusal_name(kind));
    for (int place = 0; place < OrderPlaces; place++) begin
      if (order_planned(kind, place)) line = {line, $sformatf(" %6d", order_met[kind][place])};
      else line = {line, "      -"};
      if (order_planned(kind, place)) begin
        check(order_met[kind][place] > 0, $sformatf("%s at %s never met", order_refusal_name(kind),
                                                   order_place_name(place)));
      end
    end
    $display("%s", line);
  end
  for (int place = 0; place < OrderPlaces; place++) $display("    column %0d: %s", place + 1, order_place_name(place));

  phase("refused updates of a leaf with A set (D update only), and lookups expecting a page or guest-page fault in rounds with a refused update, by PTE:");
  foreach (order_perm_over_refusal[place]) begin
    if (!order_planned(0, place)) continue;
    $display("    %s: D only %0d, permission faults %0d", order_place_name(place),
             order_d_only_met[place], order_perm_over_refusal[place]);
    check(order_perm_over_refusal[place] > 0,
          $sformatf("no permission fault met a refused update at %s", order_place_name(place)));
    check(order_d_only_met[place] > 0, $sformatf("no refused D update at %s", order_place_name(place)));
  end

  phase("two-stage stores whose VS leaf needs D, by kind (stores, of them with the refusal met at the ports, loads in flight beside them):");
  for (int dirty = 0; dirty < DirtyKinds; dirty++) begin
    $display("    %-46s stores %5d  met %5s  loads %5d%s", order_dirty_name(dirty), order_dirty_stores[dirty],
             (dirty inside {DirtyPteStoreFault, DirtyFinalNoWrite}) ? "-" :
             $sformatf("%0d", order_dirty_met[dirty]), order_dirty_loads[dirty],
             (dirty < DirtyTargets) ? $sformatf("  aimed rounds %0d", order_dirty_rounds[dirty]) : "");
    check(order_dirty_stores[dirty] > 0, $sformatf("no store of kind '%s'", order_dirty_name(dirty)));
    check(order_dirty_loads[dirty] > 0, $sformatf("no load beside a store of kind '%s'",
                                                  order_dirty_name(dirty)));
  end

  check(order_unplanned == 0, $sformatf("%0d refusals that no round placed", order_unplanned));
  phase($sformatf("%0d answers differ from the model, in %0d kinds:", order_mismatches,
                  order_case_keys.size()));
  foreach (order_case_keys[i]) $display("    %4d  %s", order_case_count[order_case_keys[i]], order_case_keys[i]);
endtask

// Check every answer against the model over random tables, contexts, accesses and refusals
task automatic test_fault_order();
  int rounds = OrderDefaultRounds;
  bit trace = $test$plusargs("order_trace");
  void'($value$plusargs("rounds=%d", rounds));
  start_test();
  order_clear();
  order_dirty = -1;
  order_watch = 1'b1;
  for (int round = 0; round < rounds; round++) begin
    int kind;
    int place;
    int regime;
    longint start = cycle;

    // Share walks across cores in the second half, after a full flush
    if (round == rounds / 2) begin
      sys_fence fence;
      set_ctrl_reg(1'b0, 1'b1);
      fence_and_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b1), fence);
      fence_and_wait(0, make_fence(FENCE_HFENCE_GVMA, 1'b1), fence);
      phase($sformatf("round %0d: shared IDs from here on", round));
    end
    if (round % 100 == 0) begin
      phase($sformatf("round %0d: %0d lookups answered, %0d differ from the model", round,
                      scoreboard.answered, order_mismatches));
    end

    order_pick(kind, place);
    regime = (place >= 0) ? order_regime_for(place) : $urandom_range(OrderRegimes - 1, 0);

    // Aim some rounds at a two-stage store kind
    order_dirty = order_dirty_pick();
    if (order_dirty >= 0) begin
      order_dirty_rounds[order_dirty]++;
      kind = order_dirty_refusal(order_dirty);
      place = (kind >= 0) ? PlaceVsLeaf : -1;
      regime = OrderFirstTwo + $urandom_range(3, 0);
    end
    scoreboard.forget_history();
    order_build(round, regime, kind, place);
    if (place >= 0) begin
      for (int i = 0; i < order_words[place].size(); i++) begin
        if (i == 0 || $urandom_range(1, 0)) order_place(kind, place, order_words[place][i]);
      end
    end

    // Place a second refusal elsewhere in the walk now and then
    if (order_dirty < 0 && $urandom_range(99, 0) < 20) begin
      int other_kind = $urandom_range(OrderRefusals - 1, 0);
      int other_place = $urandom_range(OrderPlaces - 1, 0);
      if (order_planned(other_kind, other_place) && order_place_fits(other_place, regime) &&
          other_place != place && order_words[other_place].size() > 0) begin
        order_place(other_kind, other_place,
                    order_words[other_place][$urandom_range(order_words[other_place].size() - 1, 0)]);
      end
    end

    // Print the round with +order_trace
    if (trace) begin
      phase($sformatf("round %0d: %s, va %h, leaf %h, G leaf %h, G leaf of the VS table page %h, adue %0b vs_adue %0b, refusals [%s], aimed at %s",
                      round, order_regime_name(order_regime), order_piece, order_leaf, order_g_leaf,
                      order_g_table, order_ctx.adue, order_ctx.vs_adue, order_placed,
                      (order_dirty >= 0) ? order_dirty_name(order_dirty) : "nothing"));
    end
    order_send(round, round >= rounds / 2);
    drain(OrderRoundBound);
    order_account(round);

    // Remove a global single-stage leaf, which later rounds' ASIDs would still hit
    if (order_regime < 2 && order_leaf.g) begin
      sys_fence fence;
      fence_and_wait(0, make_fence(FENCE_SFENCE_VMA, 1'b1, 1'b1, order_piece), fence);
    end
    if (cycle - start > OrderRoundBound) begin
      check(0, $sformatf("round %0d took %0d cycles", round, cycle - start));
    end
    order_clear();
  end
  order_watch = 1'b0;
  order_report();
endtask
