// Proof configuration
package alp_fv_pkg;

  // Shrink the cluster to one slice and two walkers and contexts
  function automatic alp_pkg::alp_cfg_t proof_cfg(alp_pkg::alp_cfg_t base, int unsigned cores);
    alp_pkg::alp_cfg_t cfg = base;
    cfg.NumCores = cores;
    cfg.NumSlices = 1;
    cfg.NumWalkers = 2;
    cfg.TagContexts = 2;
    return cfg;
  endfunction

endpackage
