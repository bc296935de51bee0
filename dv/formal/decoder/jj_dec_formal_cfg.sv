// =============================================================================
// jj_dec_formal_cfg.sv
// Reduced decoder configurations for the proofs
// =============================================================================

package jj_dec_formal_cfg;
  import jj_pkg::*;

  // 4-bit y and postcursors, metric error of error_width bits, path metric width by the rule
  // (3 x largest 4D metric below half the range)
  function automatic jj_cfg_t small_cfg(int variant, int depth, int error_width = 2);
    jj_cfg_t cfg;
    int      branch_max;
    cfg               = variant_cfg(variant);
    cfg.eq_w          = 4;
    cfg.eq_frac       = 1;
    cfg.dfe_coef_w    = 4;
    cfg.dfe_coef_frac = 2;
    cfg.bm_err_w      = error_width;
    cfg.bm_err_frac   = 1;
    cfg.surv_depth    = depth;
    branch_max        = 4 * ((1 << error_width) - 1) * ((1 << error_width) - 1);
    cfg.pm_w          = 2;
    while (3 * branch_max >= (1 << (cfg.pm_w - 1))) cfg.pm_w++;
    return cfg;
  endfunction

  function automatic jj_cfg_t proof_cfg(int variant, bit full_width, int depth);
    return full_width ? variant_cfg(variant) : small_cfg(variant, depth);
  endfunction

endpackage
