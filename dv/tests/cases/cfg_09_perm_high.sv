// ============================================================================
// cfg_09_perm_high.sv : exchange of two row bits above the free bits
// ============================================================================

module cfg_09_perm_high;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    // 384 rows leave bits 0 to 6 free
    cfg.collar[0].depth           = 15'd1536;
    cfg.collar[0].mux             = 5'd4;
    cfg.collar[0].row_perm        = perm_identity();
    cfg.collar[0].row_perm[7]     = 4'd8;
    cfg.collar[0].row_perm[8]     = 4'd7;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
