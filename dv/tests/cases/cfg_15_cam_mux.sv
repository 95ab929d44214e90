// ============================================================================
// cfg_15_cam_mux.sv : CAM with a column mux
// ============================================================================

module cfg_15_cam_mux;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0]                 = cam_entry(64, 32, 1, 1);
    cfg.collar[0].mux             = 5'd4;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
