// ============================================================================
// cfg_06_width_low.sv : seven data bits
// ============================================================================

module cfg_06_width_low;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0].width           = 8'd7;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
