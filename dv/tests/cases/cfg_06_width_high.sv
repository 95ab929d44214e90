// ============================================================================
// cfg_06_width_high.sv : 145 data bits
// ============================================================================

module cfg_06_width_high;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0].width           = 8'd145;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
