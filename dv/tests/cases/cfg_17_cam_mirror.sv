// ============================================================================
// cfg_17_cam_mirror.sv : CAM with mirrored columns
// ============================================================================

module cfg_17_cam_mirror;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0]                 = cam_entry(64, 32, 1, 1);
    cfg.collar[0].mirror          = 1'b1;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
