// ============================================================================
// cfg_12_signature_wide.sv : ROM signature above the MISR width
// ============================================================================

module cfg_12_signature_wide;
  import sno_pkg::*;

  // Every collar is at most 32 bits wide, so M is 32.
  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_MIN;
    cfg.collars_per_ctrl          = 5'd2;
    cfg.collar[1]                 = collar_entry(PORT_ROM, 64, 32, 1, 4, perm_identity(), 1'b0, 1);
    cfg.collar[1].rom_signature   = 144'h1_0000_0000;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
