// ============================================================================
// cfg_01_ctrl_count.sv : nine controllers
// ============================================================================

module cfg_01_ctrl_count;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.num_ctrl                  = 4'd9;
    cfg.collars_per_ctrl          = 5'd1;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
