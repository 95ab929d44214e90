// ============================================================================
// cfg_06_cam_width_high.sv : CAM word of 145 bits
// ============================================================================

module cfg_06_cam_width_high;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0]                 = cam_entry(64, 145, 1, 1);
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
