// ============================================================================
// cfg_11_cam_signature.sv : CAM entry with a ROM constant
// ============================================================================

module cfg_11_cam_signature;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0]                 = cam_entry(64, 32, 1, 1);
    cfg.collar[0].rom_signature   = 144'h1;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
