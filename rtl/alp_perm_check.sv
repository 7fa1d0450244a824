// Leaf permission check
module alp_perm_check
  import alp_pkg::*;
#(
    // Taken for the common parameter list only
    /* verilator lint_off UNUSEDPARAM */
    parameter alp_cfg_t Cfg = AlpDefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    parameter type xlate_ctx_t = alp_pkg::xlate_ctx_t,
    parameter type vs_perm_t = alp_pkg::vs_perm_t,
    parameter type g_perm_t = alp_pkg::g_perm_t
) (
    // Only the privilege, SUM and MXR fields take part
    /* verilator lint_off UNUSEDSIGNAL */
    input  xlate_ctx_t ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  access_e    access_i,
    input  logic       hlvx_i,
    input  regime_e    regime_i,
    input  vs_perm_t   vs_perm_i,
    input  g_perm_t    g_perm_i,
    output logic       vs_ok_o,
    output logic       g_ok_o,
    output logic       dirty_ok_o
);

  logic has_vs;
  logic has_g;
  logic fetch;
  logic store;
  logic vs_sum;
  logic vs_mxr;
  logic user_ok;
  logic vs_type_ok;
  logic g_type_ok;

  assign has_vs  = regime_i == REGIME_SINGLE || regime_i == REGIME_TWO;
  assign has_g   = regime_i == REGIME_TWO || regime_i == REGIME_GONLY;
  assign fetch   = access_i == ACC_FETCH;
  assign store   = access_i == ACC_STORE || access_i == ACC_AMO;

  // Guest SUM is vsstatus.SUM, guest MXR is either MXR bit
  assign vs_sum  = (regime_i == REGIME_TWO) ? ctx_i.vs_sum : ctx_i.sum;
  assign vs_mxr  = (regime_i == REGIME_TWO) ? (ctx_i.vs_mxr || ctx_i.mxr) : ctx_i.mxr;

  // Check U against the privilege, never fetch from U pages in S
  assign user_ok = (ctx_i.priv == PRIV_U) ? vs_perm_i.u : (!vs_perm_i.u || (vs_sum && !fetch));

  // Check the access type, HLVX reads need X
  always_comb begin
    if (fetch) begin
      vs_type_ok = vs_perm_i.x;
      g_type_ok  = g_perm_i.x;
    end else if (store) begin
      vs_type_ok = vs_perm_i.w && vs_perm_i.r;
      g_type_ok  = g_perm_i.w && g_perm_i.r;
    end else if (hlvx_i) begin
      vs_type_ok = vs_perm_i.x;
      g_type_ok  = g_perm_i.x;
    end else begin
      vs_type_ok = vs_perm_i.r || (vs_mxr && vs_perm_i.x);
      g_type_ok  = g_perm_i.r || (ctx_i.mxr && g_perm_i.x);
    end
  end

  // G-stage U = 0 is a walk fault, so only the type is checked here
  assign vs_ok_o = !has_vs || (user_ok && vs_type_ok);
  assign g_ok_o = !has_g || g_type_ok;
  assign dirty_ok_o = !store || ((!has_vs || vs_perm_i.d) && (!has_g || g_perm_i.d));

endmodule
