// ============================================================================
// cfg_05_depth_high.sv : collar of 16,400 words
// ============================================================================

module cfg_05_depth_high;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0].depth           = 15'd16400;
    cfg.collar[0].mux             = 5'd16;
    cfg.collar[0].row_perm        = perm_identity();
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
