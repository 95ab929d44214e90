// ============================================================================
// cfg_10_fail_list.sv : fail list longer than 2 R C
// ============================================================================

module cfg_10_fail_list;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.spare_rows                = 3'd2;
    cfg.spare_cols                = 2'd1;
    cfg.fail_list                 = 5'd5;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
