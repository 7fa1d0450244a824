// Walk cover points
module alp_cover_walk
  import alp_pkg::*;
  import alp_walk_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,
    input logic p3_valid_i,
    input step_op_e p3_op_i,
    input walk_ctx_t p3_ctx_i,
    input pte_flags_t p3_flags_i,
    input logic p3_range_ok_i,
    input logic p3_amo_match_i,
    input logic result_push_i,
    input walk_rsp_t result_i,
    input logic mem_push_i,
    input mem_req_t mem_req_i,
    input logic mem_rsp_valid_i,
    input mem_rsp_t mem_rsp_i,
    input logic [Cfg.NumWalkers-1:0] marked_i,
    input logic inv_valid_i,
    input inv_t inv_i,
    input logic [BusyCountWidth-1:0] busy_i,
    input logic walk_starving_i
);

  // Decoded PTE of the step
  pte_t pte;
  level_t level;
  logic decode;
  logic g_stage;
  logic leaf;
  logic pbmte;
  logic done;
  entry_t entry;

  assign pte = pte_t'(p3_ctx_i.rsp_data);
  assign level = p3_ctx_i.g_stage ? p3_ctx_i.g_level : p3_ctx_i.vs_level;
  assign decode = p3_valid_i && p3_op_i == OP_DECODE && !p3_ctx_i.rsp_fault;
  assign g_stage = p3_ctx_i.g_stage;
  assign leaf = pte.r || pte.x;
  assign pbmte = g_stage ? p3_ctx_i.g_pbmte : p3_ctx_i.vs_pbmte;
  assign done = p3_valid_i && result_push_i && result_i.fill.fault.kind == FAULT_NONE;
  assign entry = result_i.fill.entry;

  // PTE checks of one stage
  logic pte_v0;
  logic pte_w_no_r;
  logic pte_reserved;
  logic pte_pbmt;
  logic pte_napot;
  logic pte_pointer_adu;
  logic pte_misaligned;
  logic pte_pointer_level0;
  logic pte_leaf_512g;
  logic out_of_range;

  assign pte_v0 = decode && !pte.v;
  assign pte_w_no_r = decode && pte.v && pte.w && !pte.r;
  assign pte_reserved = decode && pte.v && pte.reserved != '0;
  assign pte_pbmt = decode && pte.v && (leaf ? (pte.pbmt == PBMT_RSV ||
                                                (pte.pbmt != PBMT_PMA && !pbmte)) :
                                               pte.pbmt != PBMT_PMA);
  assign pte_napot = decode && pte.v && pte.n &&
      (!leaf || level != '0 || pte.ppn[NapotBits-1:0] != NapotPattern);
  assign pte_pointer_adu = decode && pte.v && !leaf && (pte.a || pte.d || pte.u);
  assign pte_misaligned = decode && pte.v && leaf && p3_flags_i.misaligned;
  assign pte_pointer_level0 = decode && pte.v && !leaf && !pte.w && level == '0;
  assign pte_leaf_512g = decode && pte.v && leaf && level == level_t'(3);
  assign out_of_range = p3_valid_i && !p3_range_ok_i &&
      (p3_op_i == OP_VS_LOOKUP || p3_op_i == OP_G_LOOKUP);

  // Regimes and sizes of completed walks
  logic single;
  logic two;
  logic gonly;

  assign single = done && entry.regime == REGIME_SINGLE;
  assign two = done && entry.regime == REGIME_TWO;
  assign gonly = done && entry.regime == REGIME_GONLY;

  // Accessed and dirty bits
  logic amo_issue;
  logic amo_lost;
  logic a_clear_svade;
  logic d_clear_svade;
  logic table_write;
  logic amo_error;

  assign amo_issue = p3_valid_i && mem_push_i && mem_req_i.kind == MEM_PTE_AMO;
  assign amo_lost = p3_valid_i && p3_op_i == OP_AMO_CHECK && !p3_amo_match_i;
  assign a_clear_svade = decode && pte.v && leaf && !pte.a &&
      !(g_stage ? p3_ctx_i.g_adue : p3_ctx_i.vs_adue);
  assign d_clear_svade = decode && pte.v && leaf && pte.a && !pte.d && p3_ctx_i.store &&
      !(g_stage ? p3_ctx_i.g_adue : p3_ctx_i.vs_adue);
  assign table_write = amo_issue && g_stage && p3_ctx_i.purpose == GP_TABLE_WRITE;
  assign amo_error = p3_valid_i && p3_op_i == OP_AMO_CHECK && p3_ctx_i.rsp_fault;

  // Bare translations
  cp_bare_1g : cover property (@(posedge clk_i) disable iff (!rst_ni)
    done && entry.regime == REGIME_BARE && entry.size == SIZE_1G);
  cp_bare_beyond_pa : cover property (@(posedge clk_i) disable iff (!rst_ni)
    p3_valid_i && p3_op_i == OP_BARE && !p3_range_ok_i);

  // Single stage
  cp_sv39_4k : cover property (@(posedge clk_i) disable iff (!rst_ni)
    single && !p3_ctx_i.vs_wide && entry.leaf_size == SIZE_4K);
  cp_sv39_64k : cover property (@(posedge clk_i) disable iff (!rst_ni)
    single && !p3_ctx_i.vs_wide && entry.leaf_size == SIZE_64K);
  cp_sv39_2m : cover property (@(posedge clk_i) disable iff (!rst_ni)
    single && !p3_ctx_i.vs_wide && entry.leaf_size == SIZE_2M);
  cp_sv39_1g : cover property (@(posedge clk_i) disable iff (!rst_ni)
    single && !p3_ctx_i.vs_wide && entry.leaf_size == SIZE_1G);
  cp_sv48_4k : cover property (@(posedge clk_i) disable iff (!rst_ni)
    single && p3_ctx_i.vs_wide && entry.leaf_size == SIZE_4K);
  cp_sv48_64k : cover property (@(posedge clk_i) disable iff (!rst_ni)
    single && p3_ctx_i.vs_wide && entry.leaf_size == SIZE_64K);
  cp_sv48_2m : cover property (@(posedge clk_i) disable iff (!rst_ni)
    single && p3_ctx_i.vs_wide && entry.leaf_size == SIZE_2M);
  cp_sv48_1g : cover property (@(posedge clk_i) disable iff (!rst_ni)
    single && p3_ctx_i.vs_wide && entry.leaf_size == SIZE_1G);

  // Two stages, the G-stage size shown by a piece smaller than the VS leaf
  cp_two_vs4k : cover property (@(posedge clk_i) disable iff (!rst_ni)
    two && entry.leaf_size == SIZE_4K);
  cp_two_vs2m_g4k : cover property (@(posedge clk_i) disable iff (!rst_ni)
    two && entry.leaf_size == SIZE_2M && entry.size == SIZE_4K);
  cp_two_vs2m_g2m : cover property (@(posedge clk_i) disable iff (!rst_ni)
    two && entry.leaf_size == SIZE_2M && entry.size == SIZE_2M);
  cp_two_vs64k : cover property (@(posedge clk_i) disable iff (!rst_ni)
    two && entry.leaf_size == SIZE_64K);
  cp_two_vs1g : cover property (@(posedge clk_i) disable iff (!rst_ni)
    two && entry.leaf_size == SIZE_1G);
  cp_two_sv39_over_sv48x4 : cover property (@(posedge clk_i) disable iff (!rst_ni)
    two && !p3_ctx_i.vs_wide && p3_ctx_i.g_wide);
  cp_two_sv48_over_sv48x4 : cover property (@(posedge clk_i) disable iff (!rst_ni)
    two && p3_ctx_i.vs_wide && p3_ctx_i.g_wide);

  // G stage only
  cp_gonly_4k : cover property (@(posedge clk_i) disable iff (!rst_ni)
    gonly && entry.size == SIZE_4K);
  cp_gonly_64k : cover property (@(posedge clk_i) disable iff (!rst_ni)
    gonly && entry.size == SIZE_64K);
  cp_gonly_2m : cover property (@(posedge clk_i) disable iff (!rst_ni)
    gonly && entry.size == SIZE_2M);
  cp_gonly_1g : cover property (@(posedge clk_i) disable iff (!rst_ni)
    gonly && entry.size == SIZE_1G);
  cp_g_beyond_range : cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_of_range && p3_op_i == OP_G_LOOKUP);
  cp_g_leaf_512g : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_leaf_512g && g_stage);

  // PTE checks, single stage or VS stage
  cp_vs_pte_v0 : cover property (@(posedge clk_i) disable iff (!rst_ni) pte_v0 && !g_stage);
  cp_vs_pte_w_no_r : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_w_no_r && !g_stage);
  cp_vs_pte_reserved : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_reserved && !g_stage);
  cp_vs_pte_pbmt : cover property (@(posedge clk_i) disable iff (!rst_ni) pte_pbmt && !g_stage);
  cp_vs_pte_napot : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_napot && !g_stage);
  cp_vs_pte_pointer_adu : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_pointer_adu && !g_stage);
  cp_vs_pte_misaligned : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_misaligned && !g_stage);
  cp_vs_pte_pointer_level0 : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_pointer_level0 && !g_stage);
  cp_vs_noncanonical : cover property (@(posedge clk_i) disable iff (!rst_ni)
    out_of_range && p3_op_i == OP_VS_LOOKUP);
  cp_vs_leaf_512g : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_leaf_512g && !g_stage);

  // PTE checks, G stage
  cp_g_pte_v0 : cover property (@(posedge clk_i) disable iff (!rst_ni) pte_v0 && g_stage);
  cp_g_pte_w_no_r : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_w_no_r && g_stage);
  cp_g_pte_reserved : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_reserved && g_stage);
  cp_g_pte_pbmt : cover property (@(posedge clk_i) disable iff (!rst_ni) pte_pbmt && g_stage);
  cp_g_pte_napot : cover property (@(posedge clk_i) disable iff (!rst_ni) pte_napot && g_stage);
  cp_g_pte_pointer_adu : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_pointer_adu && g_stage);
  cp_g_pte_misaligned : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_misaligned && g_stage);
  cp_g_pte_pointer_level0 : cover property (@(posedge clk_i) disable iff (!rst_ni)
    pte_pointer_level0 && g_stage);
  cp_g_leaf_no_u : cover property (@(posedge clk_i) disable iff (!rst_ni)
    decode && g_stage && pte.v && leaf && !pte.u);

  // Accessed and dirty bits
  cp_svadu_a_update : cover property (@(posedge clk_i) disable iff (!rst_ni)
    amo_issue && !p3_ctx_i.store);
  cp_svadu_d_update : cover property (@(posedge clk_i) disable iff (!rst_ni)
    amo_issue && p3_ctx_i.store);
  cp_svade_a_clear : cover property (@(posedge clk_i) disable iff (!rst_ni) a_clear_svade);
  cp_svade_d_clear : cover property (@(posedge clk_i) disable iff (!rst_ni) d_clear_svade);
  cp_svade_a_clear_g : cover property (@(posedge clk_i) disable iff (!rst_ni)
    a_clear_svade && g_stage);
  cp_vs_update_sets_g_d : cover property (@(posedge clk_i) disable iff (!rst_ni) table_write);
  cp_update_refused : cover property (@(posedge clk_i) disable iff (!rst_ni) amo_error);
  cp_amo_lost_race : cover property (@(posedge clk_i) disable iff (!rst_ni) amo_lost);
  cp_s6_store_leaf_without_w : cover property (@(posedge clk_i) disable iff (!rst_ni)
    decode && p3_ctx_i.store && pte.v && leaf && !pte.w && !pte.d);

  // Walk resources and invalidations
  cp_all_contexts_busy : cover property (@(posedge clk_i) disable iff (!rst_ni)
    busy_i == BusyCountWidth'(Cfg.NumWalkers));
  cp_stale_walk_restart : cover property (@(posedge clk_i) disable iff (!rst_ni)
    p3_valid_i && marked_i != '0);
  cp_fence_no_address : cover property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i && !inv_i.addr_valid && inv_i.op != INV_TAG_POLICY);
  cp_walk_starving : cover property (@(posedge clk_i) disable iff (!rst_ni) walk_starving_i);
  cp_error_among_fifteen : cover property (@(posedge clk_i) disable iff (!rst_ni)
    mem_rsp_valid_i && mem_rsp_i.fault && busy_i >= BusyCountWidth'(15) && inv_valid_i);

endmodule

bind alp_walk_sched alp_cover_walk #(
    .Cfg(Cfg)
) u_cover_walk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .p3_valid_i     (p3_valid_q),
    .p3_op_i        (p3_op_q),
    .p3_ctx_i       (p3_ctx_q),
    .p3_flags_i     (p3_flags_q),
    .p3_range_ok_i  (p3_range_ok_q),
    .p3_amo_match_i (p3_amo_match_q),
    .result_push_i  (step_result_push),
    .result_i       (step_result),
    .mem_push_i     (step_mem_push),
    .mem_req_i      (step_mem_req),
    .mem_rsp_valid_i(mem_rsp_valid_i),
    .mem_rsp_i      (mem_rsp_i),
    .marked_i       (marked_q),
    .inv_valid_i    (inv_valid_i),
    .inv_i          (inv_i),
    .busy_i         (busy_o),
    .walk_starving_i(walk_starving_o)
);
