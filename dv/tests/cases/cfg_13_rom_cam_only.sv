// ============================================================================
// cfg_13_rom_cam_only.sv : ROM and CAM collars only, no chain stage
// ============================================================================

module cfg_13_rom_cam_only;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_MIN;
    cfg.collars_per_ctrl          = 5'd2;
    cfg.collar[0].port_type       = PORT_ROM;
    cfg.collar[1]                 = cam_entry(16, 8, 1, 1);
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
