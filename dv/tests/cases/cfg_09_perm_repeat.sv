// ============================================================================
// cfg_09_perm_repeat.sv : two row bits from one physical bit
// ============================================================================

module cfg_09_perm_repeat;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0].depth           = 15'd1024;
    cfg.collar[0].mux             = 5'd4;
    cfg.collar[0].row_perm        = perm_identity();
    cfg.collar[0].row_perm[1]     = 4'd0;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
