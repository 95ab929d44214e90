// ============================================================================
// cfg_06_cam_width_low.sv : CAM word of 7 bits
// ============================================================================

module cfg_06_cam_width_low;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0]                 = cam_entry(64, 7, 1, 1);
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
