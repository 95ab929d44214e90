// ============================================================================
// cfg_00_cam.sv : CAM collars at the limits of every field
// ============================================================================

module cfg_00_cam;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;

    // Largest CAM at the longest search latency
    cfg.collar[0]                 = cam_entry(128, 144, 3, 4);

    // Smallest CAM
    cfg.collar[1]                 = cam_entry(16, 8, 1, 0);

    // Entries not a power of two
    cfg.collar[16]                = cam_entry(100, 9, 2, 1);
    cfg.collar[17]                = cam_entry(17, 143, 1, 1);
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
