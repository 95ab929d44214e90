// ============================================================================
// cfg_03_spare_rows.sv : five spare rows
// ============================================================================

module cfg_03_spare_rows;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.spare_rows                = 3'd5;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
