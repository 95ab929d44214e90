// ============================================================================
// cfg_02_collar_count.sv : seventeen collars on one controller
// ============================================================================

module cfg_02_collar_count;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.num_ctrl                  = 4'd1;
    cfg.collars_per_ctrl          = 5'd17;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
