// ============================================================================
// cfg_07_latency.sv : read latency zero
// ============================================================================

module cfg_07_latency;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.collar[0].latency         = 2'd0;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
