// ============================================================================
// cfg_09_perm_cross.sv : exchange of a free and a fixed row bit
// ============================================================================

module cfg_09_perm_cross;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    // 384 rows leave bits 0 to 6 free
    cfg.collar[0].depth           = 15'd1536;
    cfg.collar[0].mux             = 5'd4;
    cfg.collar[0].row_perm        = perm_identity();
    cfg.collar[0].row_perm[0]     = 4'd7;
    cfg.collar[0].row_perm[7]     = 4'd0;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
