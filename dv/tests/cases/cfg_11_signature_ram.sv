// ============================================================================
// cfg_11_signature_ram.sv : ROM signature on a single-port collar
// ============================================================================

module cfg_11_signature_ram;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[2].rom_signature   = 144'h1;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
