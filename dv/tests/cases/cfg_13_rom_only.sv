// ============================================================================
// cfg_13_rom_only.sv : no collar on the repair chain
// ============================================================================

module cfg_13_rom_only;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_MIN;
    cfg.collar[0].port_type       = PORT_ROM;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
