// ============================================================================
// cfg_16_cam_scramble.sv : CAM with a row scramble
// ============================================================================

module cfg_16_cam_scramble;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0]                 = cam_entry(64, 32, 1, 1);
    cfg.collar[0].row_perm        = perm_swap(0, 1);
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
