// Walk step resolution
module alp_walk_step
  import alp_pkg::*;
  import alp_walk_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type walk_rsp_t = alp_pkg::walk_rsp_t,
    parameter type mem_req_t = alp_pkg::mem_req_t,
    parameter type walk_ctx_t = alp_walk_pkg::walk_ctx_t,
    parameter type wc_key_t = alp_walk_pkg::wc_key_t,
    parameter type wc_data_t = alp_walk_pkg::wc_data_t,
    localparam int unsigned ContextWidth = (Cfg.NumWalkers > 1) ? $clog2(Cfg.NumWalkers) : 1
) (
    // Step and its context, valid_i qualifying the assertions only (low in reset, because
    // a random start state holds before the first clock edge)
    input logic                          valid_i,
    input step_op_e                      op_i,
    input logic       [ContextWidth-1:0] index_i,
    input walk_ctx_t                     ctx_i,
    input pte_flags_t                    flags_i,
    input logic                          range_ok_i,
    input logic                          amo_match_i,
    input epoch_t                        epoch_i,

    // Walk-cache answers
    input logic     vs_hit_i,
    input wc_key_t  vs_key_i,
    input wc_data_t vs_data_i,
    input logic     g_leaf_hit_i,
    input wc_key_t  g_leaf_key_i,
    input wc_data_t g_leaf_data_i,
    input logic     g_nonleaf_hit_i,
    input wc_key_t  g_nonleaf_key_i,
    input wc_data_t g_nonleaf_data_i,

    // Outcome
    output walk_ctx_t next_o,
    output logic      mem_push_o,
    output mem_req_t  mem_req_o,
    output logic      result_push_o,
    output walk_rsp_t result_o,
    output logic      vs_install_o,
    output wc_key_t   vs_install_key_o,
    output wc_data_t  vs_install_data_o,
    output logic      g_nonleaf_install_o,
    output wc_key_t   g_nonleaf_install_key_o,
    output wc_data_t  g_nonleaf_install_data_o,
    output logic      g_leaf_evict_o,
    output logic      g_leaf_install_o,
    output wc_key_t   g_leaf_install_key_o,
    output wc_data_t  g_leaf_install_data_o
);

  function automatic fault_t make_fault(fault_e kind, fault_stage_e stage, g_purpose_e purpose,
                                        vaddr_t gpa);
    fault_t fault;
    fault = '0;
    fault.kind = kind;
    fault.stage = stage;
    if (kind == FAULT_GUEST) begin
      fault.implicit = purpose != GP_FINAL;
      fault.implicit_write = purpose == GP_TABLE_WRITE;
      fault.gpa = gpa;
    end
    return fault;
  endfunction

  // The result takes a subset of the context
  // verilator lint_off UNUSEDSIGNAL
  function automatic walk_rsp_t make_result(walk_ctx_t walk, fault_t fault, epoch_t epoch);
    walk_rsp_t result;
    pte_t leaf_pte;
    page_size_e vs_size;
    leaf_pte = pte_t'(walk.vs_pte);
    vs_size = level_size(walk.vs_level, leaf_pte.n);
    result = '0;
    result.slice = walk.slice;
    result.miss_id = walk.miss_id;
    result.core = walk.core;
    result.vpn = walk.vpn;
    result.fill.entry.regime = walk.regime;
    result.fill.entry.global_page = walk.global_page;
    result.fill.entry.asid = walk.asid;
    result.fill.entry.vmid = walk.vmid;
    result.fill.entry.core = walk.core;
    result.fill.entry.vpn = walk.vpn[EntryVpnWidth-1:0];
    result.fill.entry.ppn = walk.final_ppn;
    result.fill.entry.vs_perm = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0, d: 1'b1};
    result.fill.entry.g_perm = '1;
    result.fill.entry.pbmt = PBMT_PMA;
    result.fill.entry.tag_attr = '{mode: TAG_OFF, granule: GRANULE_16, storage: 1'b0};
    case (walk.regime)
      REGIME_SINGLE, REGIME_TWO: begin
        result.fill.entry.vs_perm = '{
            r: leaf_pte.r,
            w: leaf_pte.w,
            x: leaf_pte.x,
            u: leaf_pte.u,
            d: leaf_pte.d
        };
        result.fill.entry.leaf_size = vs_size;
        if (walk.regime == REGIME_TWO) begin
          result.fill.entry.size   = entry_size(smaller_size(vs_size, walk.g_size));
          result.fill.entry.g_perm = walk.g_perm;
          result.fill.entry.pbmt   = (leaf_pte.pbmt != PBMT_PMA) ? leaf_pte.pbmt : walk.g_pbmt;
        end else begin
          result.fill.entry.size = entry_size(vs_size);
          result.fill.entry.pbmt = leaf_pte.pbmt;
        end
      end
      REGIME_GONLY: begin
        result.fill.entry.size = entry_size(walk.g_size);
        result.fill.entry.leaf_size = walk.g_size;
        result.fill.entry.g_perm = walk.g_perm;
        result.fill.entry.pbmt = walk.g_pbmt;
      end
      default: begin
        result.fill.entry.size = SIZE_1G;
        result.fill.entry.leaf_size = SIZE_1G;
      end
    endcase
    result.fill.fault = fault;
    result.fill.store_fault = walk.store_fault;
    result.fill.gpa_vpn = walk.gpa_vpn;
    result.fill.g_leaf_512g = (walk.regime == REGIME_TWO || walk.regime == REGIME_GONLY) &&
        walk.g_size == SIZE_512G;
    result.fill.epoch = epoch;
    return result;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  walk_ctx_t    next;
  pte_t         pte;
  pte_t         vs_leaf;
  pte_t         g_pte;
  entry_vpn_t   va_vpn;
  entry_vpn_t   gpa_vpn;
  logic         vs_store_ok;
  logic         sf_clear;
  fault_stage_e g_stage_of_fault;
  g_leaf_t      g_leaf;
  logic         g_done;
  logic         g_install;
  logic         g_fail;
  fault_e       g_fail_kind;
  logic         finish;
  fault_t       finish_fault;
  logic         issue_read;
  logic         issue_amo;
  paddr_t       issue_addr;
  pte_word_t    amo_compare;
  pte_word_t    amo_swap;
  logic         to_glookup;
  logic         need_a;
  logic         need_d;
  logic         perm_ok;
  level_t       level;
  ppn_t         table_ppn;
  ppn_t         leaf_page;
  paddr_t       g_addr;
  logic         chain;
  // The G-stage lookup reads only some fields of the context it works on
  // verilator lint_off UNUSEDSIGNAL
  walk_ctx_t    gctx;
  // verilator lint_on UNUSEDSIGNAL
  pte_t         g_vs_leaf;
  entry_vpn_t   g_gpa_vpn;
  logic         g_sf_clear;
  logic         g_vs_store_ok;

  assign pte = pte_t'(ctx_i.rsp_data);
  assign vs_leaf = pte_t'(ctx_i.vs_pte);
  assign g_pte = pte_t'(ctx_i.g_pte);
  assign va_vpn = ctx_i.vpn[EntryVpnWidth-1:0];
  assign gpa_vpn = ctx_i.gpa[PageOffsetWidth+:EntryVpnWidth];
  assign sf_clear = ctx_i.store_fault.kind == FAULT_NONE;

  // Store permission of the first stage, open when there is none
  assign vs_store_ok = ctx_i.regime != REGIME_TWO || store_allowed(vs_leaf, ctx_i.user, ctx_i.sum);

  always_comb begin
    next = ctx_i;
    g_leaf = '0;
    g_done = 1'b0;
    g_install = 1'b0;
    g_fail = 1'b0;
    g_fail_kind = FAULT_NONE;
    finish = 1'b0;
    finish_fault = '0;
    issue_read = 1'b0;
    issue_amo = 1'b0;
    issue_addr = '0;
    amo_compare = '0;
    amo_swap = '0;
    to_glookup = 1'b0;
    need_a = 1'b0;
    need_d = 1'b0;
    perm_ok = 1'b0;
    level = '0;
    table_ppn = '0;
    leaf_page = '0;
    g_addr = '0;
    chain = 1'b0;
    gctx = ctx_i;
    g_leaf_evict_o = 1'b0;
    vs_install_o = 1'b0;
    vs_install_key_o = '0;
    vs_install_data_o = '0;
    g_nonleaf_install_o = 1'b0;
    g_nonleaf_install_key_o = '0;
    g_nonleaf_install_data_o = '0;

    case (op_i)
      // Bare: the page itself, range checked
      OP_BARE: begin
        finish = 1'b1;
        if (!range_ok_i) finish_fault = make_fault(FAULT_ACCESS, FAULT_AT_WALK, GP_FINAL, '0);
        else next.final_ppn = ctx_i.vpn[PpnWidth-1:0];
      end

      // First-stage start at the deepest cached level
      OP_VS_LOOKUP: begin
        if (!range_ok_i) begin
          finish = 1'b1;
          finish_fault = make_fault(FAULT_PAGE, FAULT_AT_WALK, GP_FINAL, '0);
        end else begin
          level = vs_hit_i ? vs_key_i.level - 1'b1 : (ctx_i.vs_wide ? LevelTopWide : LevelTopNarrow);
          table_ppn = vs_hit_i ? vs_data_i.ppn : ctx_i.vs_root;
          next.global_page = vs_hit_i && vs_key_i.global_page;
          next.vs_level = level;
          next.vs_pte_addr = pte_address(table_ppn, table_index(va_vpn, level));
          if (ctx_i.regime == REGIME_SINGLE) begin
            issue_read   = 1'b1;
            issue_addr   = next.vs_pte_addr;
            next.g_stage = 1'b0;
          end else begin
            to_glookup = 1'b1;
            next.gpa = vaddr_t'(next.vs_pte_addr);
            next.purpose = GP_TABLE_READ;
          end
        end
      end

      // Guest-physical address, resolved below
      OP_G_LOOKUP: chain = 1'b1;

      // PTE read from memory
      OP_DECODE: begin
        if (ctx_i.g_stage) begin
          if (ctx_i.rsp_fault) begin
            g_fail = 1'b1;
            g_fail_kind = FAULT_ACCESS;
          end else if (flags_i.bad || (!flags_i.leaf && ctx_i.g_level == '0)) begin
            g_fail = 1'b1;
            g_fail_kind = FAULT_GUEST;
          end else if (!flags_i.leaf) begin
            g_nonleaf_install_o = 1'b1;
            g_nonleaf_install_key_o = '{
                regime: GuestCacheRegime,
                global_page: 1'b0,
                asid: '0,
                vmid: ctx_i.vmid,
                core: ctx_i.core,
                wide: ctx_i.g_wide,
                level: ctx_i.g_level,
                napot: 1'b0,
                vpn: gpa_vpn
            };
            g_nonleaf_install_data_o = '0;
            g_nonleaf_install_data_o.ppn = pte.ppn;
            level = ctx_i.g_level - 1'b1;
            next.g_level = level;
            issue_read = 1'b1;
            issue_addr = pte_address(pte.ppn, table_index(gpa_vpn, level));
          end else begin
            // G-stage leaf: every access is a user access
            case (ctx_i.purpose)
              GP_TABLE_READ: begin
                perm_ok = pte.r;
                need_a  = !pte.a;
              end
              GP_TABLE_WRITE: begin
                perm_ok = pte.w;
                need_a  = !pte.a;
                need_d  = !pte.d;
              end
              default: begin
                perm_ok = 1'b1;
                need_a  = !pte.a;
                need_d  = ctx_i.store && !pte.d && pte.w && vs_store_ok && sf_clear && ctx_i.g_adue;
              end
            endcase
            if (flags_i.misaligned || !pte.u || !perm_ok ||
                ((need_a || need_d) && !ctx_i.g_adue))
            begin
              g_fail = 1'b1;
              g_fail_kind = FAULT_GUEST;
            end else if (need_a || need_d) begin
              issue_amo = 1'b1;
              issue_addr = ctx_i.mem_addr;
              amo_compare = ctx_i.rsp_data;
              amo_swap = pte_updated(ctx_i.rsp_data, need_a, need_d);
              next.g_pte = ctx_i.rsp_data;
              next.g_upd_a = need_a;
              next.g_upd_d = need_d;
            end else begin
              g_done = 1'b1;
              g_install = 1'b1;
              g_leaf = '{
                  ppn: pte.ppn,
                  level: ctx_i.g_level,
                  napot: flags_i.napot,
                  r: pte.r,
                  w: pte.w,
                  x: pte.x,
                  u: pte.u,
                  a: pte.a,
                  d: pte.d,
                  pbmt: pte.pbmt
              };
            end
          end
        end else begin
          if (ctx_i.rsp_fault || flags_i.bad || (!flags_i.leaf && ctx_i.vs_level == '0)) begin
            finish = 1'b1;
            finish_fault = make_fault(ctx_i.rsp_fault ? FAULT_ACCESS : FAULT_PAGE, FAULT_AT_WALK,
                                      GP_FINAL, '0);
          end else if (!flags_i.leaf) begin
            next.global_page = ctx_i.global_page || pte.g;
            vs_install_o = 1'b1;
            vs_install_key_o = '{
                regime: ctx_i.regime,
                global_page: next.global_page,
                asid: ctx_i.asid,
                vmid: ctx_i.vmid,
                core: ctx_i.core,
                wide: ctx_i.vs_wide,
                level: ctx_i.vs_level,
                napot: 1'b0,
                vpn: va_vpn
            };
            vs_install_data_o = '0;
            vs_install_data_o.ppn = pte.ppn;
            level = ctx_i.vs_level - 1'b1;
            next.vs_level = level;
            next.vs_pte_addr = pte_address(pte.ppn, table_index(va_vpn, level));
            if (ctx_i.regime == REGIME_SINGLE) begin
              issue_read = 1'b1;
              issue_addr = next.vs_pte_addr;
            end else begin
              chain = 1'b1;
              next.gpa = vaddr_t'(next.vs_pte_addr);
              next.purpose = GP_TABLE_READ;
            end
          end else if (flags_i.misaligned || (!pte.a && !ctx_i.vs_adue)) begin
            finish = 1'b1;
            finish_fault = make_fault(FAULT_PAGE, FAULT_AFTER_VS, GP_FINAL, '0);
            next.global_page = ctx_i.global_page || pte.g;
            next.vs_pte = ctx_i.rsp_data;
          end else begin
            // First-stage leaf; Svade fails only the store part
            next.global_page = ctx_i.global_page || pte.g;
            next.vs_pte = ctx_i.rsp_data;
            leaf_page = page_in_leaf(pte.ppn, va_vpn, level_mask(ctx_i.vs_level, flags_i.napot));
            // Under Svade a store walk reports D = 0 whatever the starting store's rights,
            // because a merged store with other rights meets it first
            need_d = ctx_i.store && !pte.d && store_allowed(pte, ctx_i.user, ctx_i.sum);
            if (ctx_i.store && !pte.d && !ctx_i.vs_adue) begin
              next.store_fault = make_fault(FAULT_PAGE, FAULT_AFTER_VS, GP_FINAL, '0);
            end
            if (ctx_i.regime == REGIME_SINGLE) begin
              next.final_ppn = leaf_page;
              need_a = !pte.a;
              need_d = need_d && ctx_i.vs_adue;
              if (need_a || need_d) begin
                issue_amo = 1'b1;
                issue_addr = ctx_i.mem_addr;
                amo_compare = ctx_i.rsp_data;
                amo_swap = pte_updated(ctx_i.rsp_data, need_a, need_d);
                next.vs_upd_a = need_a;
                next.vs_upd_d = need_d;
              end else begin
                finish = 1'b1;
              end
            end else begin
              // A and D are set before the final translation, in the privileged
              // specification's order, so the final G-stage leaf gets D only after a store
              // that the first stage completed
              chain = 1'b1;
              next.gpa_vpn = vpn_t'(leaf_page);
              need_a = !pte.a;
              need_d = need_d && ctx_i.vs_adue;
              if (need_a || need_d) begin
                next.gpa = vaddr_t'(ctx_i.vs_pte_addr);
                next.purpose = GP_TABLE_WRITE;
                next.vs_upd_a = need_a;
                next.vs_upd_d = need_d;
              end else begin
                next.gpa = vaddr_t'({leaf_page, {PageOffsetWidth{1'b0}}});
                next.purpose = GP_FINAL;
              end
            end
          end
        end
      end

      // Answer of an A/D update
      OP_AMO_CHECK: begin
        if (ctx_i.g_stage) begin
          if (ctx_i.rsp_fault && ctx_i.purpose != GP_FINAL) begin
            g_fail = 1'b1;
            g_fail_kind = FAULT_ACCESS;
          end else if (!ctx_i.rsp_fault && !amo_match_i) begin
            issue_read = 1'b1;
            issue_addr = ctx_i.mem_addr;
          end else if (ctx_i.rsp_fault && ctx_i.g_upd_a) begin
            // A was set ahead of each access's own check of the final leaf, so a refused A update
            // faults only after that check and the result carries the leaf's permissions
            finish = 1'b1;
            finish_fault = make_fault(FAULT_ACCESS, FAULT_AFTER_LEAF, GP_FINAL, '0);
            next.g_size = level_size(ctx_i.g_level, g_pte.n);
            next.g_perm = '{r: g_pte.r, w: g_pte.w, x: g_pte.x, d: g_pte.d};
            next.g_pbmt = g_pte.pbmt;
          end else begin
            // A refused D update leaves a clean leaf that fails stores only
            if (ctx_i.rsp_fault) begin
              next.store_fault = make_fault(FAULT_ACCESS, FAULT_AFTER_LEAF, GP_FINAL, '0);
            end
            g_done = 1'b1;
            g_install = 1'b1;
            g_leaf = '{
                ppn: g_pte.ppn,
                level: ctx_i.g_level,
                napot: g_pte.n,
                r: g_pte.r,
                w: g_pte.w,
                x: g_pte.x,
                u: g_pte.u,
                a: g_pte.a || ctx_i.g_upd_a,
                d: g_pte.d || (ctx_i.g_upd_d && !ctx_i.rsp_fault),
                pbmt: g_pte.pbmt
            };
          end
        end else begin
          if (ctx_i.rsp_fault && ctx_i.vs_upd_a) begin
            finish = 1'b1;
            finish_fault = make_fault(FAULT_ACCESS, FAULT_AFTER_VS, GP_FINAL, '0);
          end else if (!ctx_i.rsp_fault && !amo_match_i) begin
            // The PTE changed under the walk: read it again and redo the level
            issue_read = 1'b1;
            issue_addr = ctx_i.mem_addr;
            next.store_fault = '0;
          end else begin
            // A refused D update fails the store only, and the loads go on
            if (ctx_i.rsp_fault) begin
              next.store_fault = make_fault(FAULT_ACCESS, FAULT_AFTER_VS, GP_FINAL, '0);
            end else begin
              next.vs_pte = pte_updated(ctx_i.vs_pte, ctx_i.vs_upd_a, ctx_i.vs_upd_d);
            end
            if (ctx_i.regime == REGIME_TWO) begin
              to_glookup = 1'b1;
              next.gpa = vaddr_t'({ctx_i.gpa_vpn[PpnWidth-1:0], {PageOffsetWidth{1'b0}}});
              next.purpose = GP_FINAL;
            end else begin
              finish = 1'b1;
            end
          end
        end
      end

      default: ;
    endcase

    // A first-stage decode that leads to a guest-physical address looks it up in this step,
    // from the G-stage cache answers to the address that the scheduler formed in P1
    if (chain && op_i != OP_G_LOOKUP) gctx = next;
    g_vs_leaf = pte_t'(gctx.vs_pte);
    g_gpa_vpn = gctx.gpa[PageOffsetWidth+:EntryVpnWidth];
    g_sf_clear = gctx.store_fault.kind == FAULT_NONE;
    g_vs_store_ok = gctx.regime != REGIME_TWO || store_allowed(g_vs_leaf, gctx.user, gctx.sum);

    // Stage of a G-stage failure: a table read comes before the first-stage leaf, a table
    // write is its A or D update, and a final address without a first stage is the whole walk
    case (gctx.purpose)
      GP_TABLE_READ: g_stage_of_fault = FAULT_AT_WALK;
      GP_TABLE_WRITE: g_stage_of_fault = FAULT_AFTER_VS;
      default: g_stage_of_fault = (gctx.regime == REGIME_TWO) ? FAULT_AFTER_VS : FAULT_AT_WALK;
    endcase

    // Guest-physical address: bare, cached leaf, or a G-stage walk
    if (chain) begin
      perm_ok = g_leaf_data_i.u && g_leaf_data_i.a;
      case (gctx.purpose)
        GP_TABLE_READ:  perm_ok = perm_ok && g_leaf_data_i.r;
        GP_TABLE_WRITE: perm_ok = perm_ok && g_leaf_data_i.w && g_leaf_data_i.d;
        default: begin
          perm_ok = perm_ok && !(gctx.store && !g_leaf_data_i.d && g_leaf_data_i.w &&
              g_vs_store_ok && g_sf_clear && gctx.g_adue);
        end
      endcase
      if (!range_ok_i) begin
        g_fail = 1'b1;
        g_fail_kind = gctx.g_bare ? FAULT_ACCESS : FAULT_GUEST;
      end else if (gctx.g_bare) begin
        g_done = 1'b1;
        g_leaf = '{
            ppn: gctx.gpa[PageOffsetWidth+:PpnWidth],
            level: LevelTopNarrow,
            napot: 1'b0,
            r: 1'b1,
            w: 1'b1,
            x: 1'b1,
            u: 1'b1,
            a: 1'b1,
            d: 1'b1,
            pbmt: PBMT_PMA
        };
      end else if (g_leaf_hit_i && perm_ok) begin
        g_done = 1'b1;
        g_leaf = '{
            ppn: g_leaf_data_i.ppn,
            level: g_leaf_key_i.level,
            napot: g_leaf_key_i.napot,
            r: g_leaf_data_i.r,
            w: g_leaf_data_i.w,
            x: g_leaf_data_i.x,
            u: g_leaf_data_i.u,
            a: g_leaf_data_i.a,
            d: g_leaf_data_i.d,
            pbmt: g_leaf_data_i.pbmt
        };
      end else begin
        // A cached leaf that needs an A or D update is walked again and replaced
        g_leaf_evict_o = g_leaf_hit_i;
        issue_read = 1'b1;
        next.g_stage = 1'b1;
        if (g_nonleaf_hit_i) begin
          level = g_nonleaf_key_i.level - 1'b1;
          issue_addr = pte_address(g_nonleaf_data_i.ppn, table_index(g_gpa_vpn, level));
        end else begin
          level = gctx.g_wide ? LevelTopWide : LevelTopNarrow;
          issue_addr = g_root_address(gctx.g_root, g_gpa_vpn, gctx.g_wide);
        end
        next.g_level = level;
      end
    end

    // Carry a guest-physical leaf on to its purpose
    if (g_done) begin
      leaf_page = page_in_leaf(g_leaf.ppn, g_gpa_vpn, level_mask(g_leaf.level, g_leaf.napot));
      g_addr = {leaf_page, gctx.gpa[PageOffsetWidth-1:0]};
      case (gctx.purpose)
        GP_TABLE_READ: begin
          issue_read   = 1'b1;
          issue_addr   = g_addr;
          next.g_stage = 1'b0;
        end
        GP_TABLE_WRITE: begin
          issue_amo = 1'b1;
          issue_addr = g_addr;
          amo_compare = gctx.vs_pte;
          amo_swap = pte_updated(gctx.vs_pte, gctx.vs_upd_a, gctx.vs_upd_d);
          next.g_stage = 1'b0;
        end
        default: begin
          finish = 1'b1;
          next.final_ppn = leaf_page;
          next.g_size = level_size(g_leaf.level, g_leaf.napot);
          next.g_perm = '{r: g_leaf.r, w: g_leaf.w, x: g_leaf.x, d: g_leaf.d};
          next.g_pbmt = g_leaf.pbmt;
          if (gctx.store && !g_leaf.d && g_leaf.w && next.store_fault.kind == FAULT_NONE &&
              !gctx.g_adue) begin
            next.store_fault = make_fault(FAULT_GUEST, FAULT_AFTER_LEAF, GP_FINAL, gctx.gpa);
          end
        end
      endcase
    end

    // Failed guest-physical translation. A failed store to the first-stage leaf for its D bit
    // fails the store only, and the loads go on to the final address.
    if (g_fail) begin
      if (gctx.purpose == GP_TABLE_WRITE && !gctx.vs_upd_a) begin
        next.store_fault = make_fault(g_fail_kind, FAULT_AFTER_VS, gctx.purpose, gctx.gpa);
        to_glookup = 1'b1;
        next.g_stage = 1'b0;
        next.gpa = vaddr_t'({gctx.gpa_vpn[PpnWidth-1:0], {PageOffsetWidth{1'b0}}});
        next.purpose = GP_FINAL;
      end else begin
        finish = 1'b1;
        finish_fault = make_fault(g_fail_kind, g_stage_of_fault, gctx.purpose, gctx.gpa);
      end
    end

    // Next phase
    if (finish) next.phase = PH_IDLE;
    else if (issue_read) next.phase = PH_WAIT;
    else if (issue_amo) next.phase = PH_AMO_WAIT;
    else if (to_glookup) next.phase = PH_GLOOKUP;
    if (issue_read || issue_amo) next.mem_addr = issue_addr;
  end

  // Memory access
  always_comb begin
    mem_push_o = issue_read || issue_amo;
    mem_req_o = '0;
    mem_req_o.src = mem_src_id_t'(index_i);
    mem_req_o.core = ctx_i.core;
    mem_req_o.kind = issue_amo ? MEM_PTE_AMO : MEM_PTE_READ;
    mem_req_o.paddr = issue_addr;
    mem_req_o.compare = amo_compare;
    mem_req_o.swap = amo_swap;
  end

  // Result
  assign result_push_o = finish;
  assign result_o = make_result(next, finish_fault, epoch_i);

  // The G leaf cache keeps the leaves of guest page-table pages only
  always_comb begin
    g_leaf_install_o = g_install && ctx_i.purpose != GP_FINAL;
    g_leaf_install_key_o = '{
        regime: GuestCacheRegime,
        global_page: 1'b0,
        asid: '0,
        vmid: ctx_i.vmid,
        core: ctx_i.core,
        wide: ctx_i.g_wide,
        level: g_leaf.level,
        napot: g_leaf.napot,
        vpn: gpa_vpn
    };
    g_leaf_install_data_o = '{
        ppn: g_leaf.ppn,
        r: g_leaf.r,
        w: g_leaf.w,
        x: g_leaf.x,
        u: g_leaf.u,
        a: g_leaf.a,
        d: g_leaf.d,
        pbmt: g_leaf.pbmt
    };
  end

  assign next_o = next;

  // Cache fields the resolution does not need
  logic unused_fields;
  assign unused_fields = ^{valid_i, vs_key_i, vs_data_i, g_leaf_key_i, g_nonleaf_key_i,
                           g_nonleaf_data_i, g_pte};

`ifndef SYNTHESIS
  // The scheduler looked up in P1 the address that the step resolves. Compare the copy taken
  // before the resolution, because a failed D update in the same step replaces next.gpa.
  always_comb begin
    if (valid_i && op_i == OP_DECODE && chain) begin
      alp_walk_step_chain_address : assert final (gctx.gpa == decode_gpa(ctx_i));
    end
  end

  always_comb begin
    if (valid_i) begin
      alp_walk_step_one_outcome :
      assert final ($onehot({finish, issue_read, issue_amo, to_glookup}));
    end
  end
`endif

endmodule
