// ============================================================================
// cfg_14_cam_entries_high.sv : CAM of 129 entries
// ============================================================================

module cfg_14_cam_entries_high;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0]                 = cam_entry(129, 32, 1, 1);
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
