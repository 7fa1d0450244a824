// Gate-level build configuration
`ifndef ALP_CORES
`define ALP_CORES 1
`endif
`ifndef ALP_SLICES
`define ALP_SLICES 1
`endif
`ifndef ALP_WALKERS
`define ALP_WALKERS 4
`endif
`ifndef ALP_DTLB
`define ALP_DTLB 16
`endif

package alp_gls_pkg;
  import alp_pkg::*;

  function automatic alp_cfg_t gls_cfg();
    alp_cfg_t cfg = AlpDefaultCfg;
    cfg.NumCores = `ALP_CORES;
    cfg.NumSlices = `ALP_SLICES;
    cfg.NumWalkers = `ALP_WALKERS;
    cfg.DtlbEntries = `ALP_DTLB;
    return cfg;
  endfunction

  localparam alp_cfg_t GlsCfg = gls_cfg();
  localparam int unsigned GlsCores = GlsCfg.NumCores;

endpackage
