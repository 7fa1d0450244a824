// Permission check and response of one lookup
module alp_resp_check
  import alp_pkg::*;
  import alp_l1_pkg::*;
#(
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    parameter type lookup_req_t = alp_pkg::lookup_req_t,
    parameter type lookup_rsp_t = alp_pkg::lookup_rsp_t,
    parameter type l1_answer_t = alp_l1_pkg::l1_answer_t
) (
    // Request, canonical check and translation in stage 2
    input lookup_req_t req_i,
    input fault_e      range_i,
    input logic        replay_i,
    input l1_answer_t  answer_i,

    // Outcome
    output logic        respond_o,
    output logic        need_miss_o,
    output logic        walk_required_o,
    output lookup_rsp_t rsp_o
);

  regime_e regime;
  logic store;
  logic vs_ok;
  logic g_ok;
  logic dirty_ok;
  logic walk_fault;
  logic vs_store_fault;
  ppn_t va_page;
  ppn_t size_mask;

  // Guest-physical address for htval, the page offset from the request
  function automatic vaddr_t fault_gpa(logic implicit, vaddr_t gpa,
                                       logic [PageOffsetWidth-1:0] offset);
    if (implicit) return gpa;
    return {gpa[XlenWidth-1:PageOffsetWidth], offset};
  endfunction

  // Response fields of a fault, the stage is used before this point
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic lookup_rsp_t fault_response(lookup_rsp_t rsp, fault_t fault, access_e access,
                                                 vaddr_t vaddr);
    lookup_rsp_t result;
    result = rsp;
    result.fault = 1'b1;
    result.cause = alp_l1_cause(fault.kind, access);
    result.tval = vaddr;
    if (fault.kind == FAULT_GUEST) begin
      result.gpa = fault_gpa(fault.implicit, fault.gpa, vaddr[PageOffsetWidth-1:0]);
      result.implicit = fault.implicit;
      result.implicit_write = fault.implicit_write;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign regime = alp_regime(req_i.ctx);
  assign store = alp_l1_is_store(req_i.access);
  assign va_page = req_i.vaddr[PaWidth-1:PageOffsetWidth];
  assign size_mask = alp_l1_ppn_mask(answer_i.size);

  alp_perm_check #(
      .Cfg(Cfg)
  ) u_perm (
      .ctx_i(req_i.ctx),
      .access_i(req_i.access),
      .hlvx_i(req_i.hlvx),
      .regime_i(regime),
      .vs_perm_i(answer_i.vs_perm),
      .g_perm_i(answer_i.g_perm),
      .vs_ok_o(vs_ok),
      .g_ok_o(g_ok),
      .dirty_ok_o(dirty_ok)
  );

  // A store fault of the first stage (Svade, or its failed D update) goes ahead of the G-stage
  // check, and one of the G stage after it
  assign walk_fault = answer_i.fault.kind != FAULT_NONE;
  assign vs_store_fault = answer_i.store_fault.kind != FAULT_NONE &&
      answer_i.store_fault.stage == FAULT_AFTER_VS;

  // Apply the checks in the order of the ISA, a walk fault at the point where it arose
  always_comb begin
    fault_t own;
    respond_o = 1'b0;
    need_miss_o = 1'b0;
    walk_required_o = 1'b0;
    rsp_o = '0;
    rsp_o.tag = req_i.tag;
    own = '0;
    own.gpa = (regime == REGIME_GONLY) ? req_i.vaddr : {answer_i.gpa_vpn, {PageOffsetWidth{1'b0}}};

    if (range_i != FAULT_NONE) begin
      respond_o = 1'b1;
      own.kind = range_i;
      own.gpa = req_i.vaddr;
      rsp_o = fault_response(rsp_o, own, req_i.access, req_i.vaddr);
    end else if (replay_i ? answer_i.stale : !answer_i.hit) begin
      need_miss_o = 1'b1;
    end else if (walk_fault && answer_i.fault.stage == FAULT_AT_WALK) begin
      respond_o = 1'b1;
      rsp_o = fault_response(rsp_o, answer_i.fault, req_i.access, req_i.vaddr);
    end else if (!vs_ok) begin
      respond_o = 1'b1;
      own.kind = FAULT_PAGE;
      rsp_o = fault_response(rsp_o, own, req_i.access, req_i.vaddr);
    end else if (store && vs_store_fault) begin
      respond_o = 1'b1;
      rsp_o = fault_response(rsp_o, answer_i.store_fault, req_i.access, req_i.vaddr);
    end else if (walk_fault && answer_i.fault.stage == FAULT_AFTER_VS) begin
      respond_o = 1'b1;
      rsp_o = fault_response(rsp_o, answer_i.fault, req_i.access, req_i.vaddr);
    end else if (!g_ok) begin
      // Only a walk knows the guest-physical page of a two-stage hit
      if (regime == REGIME_GONLY || answer_i.gpa_valid || walk_fault) begin
        respond_o = 1'b1;
        own.kind = FAULT_GUEST;
        rsp_o = fault_response(rsp_o, own, req_i.access, req_i.vaddr);
      end else begin
        need_miss_o = 1'b1;
        walk_required_o = 1'b1;
      end
    end else if (store && answer_i.store_fault.kind != FAULT_NONE) begin
      respond_o = 1'b1;
      rsp_o = fault_response(rsp_o, answer_i.store_fault, req_i.access, req_i.vaddr);
    end else if (walk_fault) begin
      respond_o = 1'b1;
      rsp_o = fault_response(rsp_o, answer_i.fault, req_i.access, req_i.vaddr);
    end else if (!dirty_ok) begin
      need_miss_o = 1'b1;
    end else begin
      respond_o = 1'b1;
      rsp_o.paddr = {
        (answer_i.ppn & size_mask) | (va_page & ~size_mask), req_i.vaddr[PageOffsetWidth-1:0]
      };
      rsp_o.pbmt = answer_i.pbmt;
      rsp_o.tag_attr = answer_i.tag_attr;
    end
  end

endmodule
