// ============================================================================
// cfg_04_port_type.sv : undefined port type
// ============================================================================

module cfg_04_port_type;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0].port_type       = sno_port_type_e'(3'd5);
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
