// ============================================================================
// cfg_00_legal.sv : legal limits of every field
// ============================================================================

module cfg_00_legal;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;
    cfg.spare_rows                = 3'd4;
    cfg.spare_cols                = 2'd2;
    cfg.fail_list                 = 5'd16;

    // Largest collar, exchanging the lowest and highest free row bits
    cfg.collar[0].port_type       = PORT_DP;
    cfg.collar[0].depth           = 15'd16384;
    cfg.collar[0].width           = 8'd144;
    cfg.collar[0].latency         = 2'd3;
    cfg.collar[0].mux             = 5'd16;
    cfg.collar[0].row_perm        = perm_identity();
    cfg.collar[0].row_perm[0]     = 4'd9;
    cfg.collar[0].row_perm[9]     = 4'd0;

    // Smallest collar
    cfg.collar[1].port_type       = PORT_SP;
    cfg.collar[1].depth           = 15'd64;
    cfg.collar[1].width           = 8'd8;
    cfg.collar[1].latency         = 2'd1;
    cfg.collar[1].mux             = 5'd16;
    cfg.collar[1].row_perm        = perm_identity();
    cfg.collar[1].row_perm[0]     = 4'd1;
    cfg.collar[1].row_perm[1]     = 4'd0;

    // 384 rows leave bits 0 to 6 free, here reversed
    cfg.collar[2].depth           = 15'd1536;
    cfg.collar[2].mux             = 5'd4;
    cfg.collar[2].row_perm        = perm_identity();
    for (int i = 0; i < 7; i++) cfg.collar[2].row_perm[i] = PERM_W'(6 - i);
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
