// ============================================================================
// cfg_03_spare_cols.sv : three spare columns
// ============================================================================

module cfg_03_spare_cols;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.spare_cols                = 2'd3;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
