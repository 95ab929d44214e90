// ============================================================================
// cfg_07_cam_latency.sv : CAM search latency zero
// ============================================================================

module cfg_07_cam_latency;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0]                 = cam_entry(64, 32, 0, 1);
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
