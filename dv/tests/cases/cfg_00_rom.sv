// ============================================================================
// cfg_00_rom.sv : ROM collars at the limits of every field
// ============================================================================

module cfg_00_rom;
  import sno_pkg::*;

  function automatic sno_cfg_t case_cfg();
    sno_cfg_t cfg;
    cfg = SNO_CFG_DEFAULT;

    // Largest ROM, signature filling all 144 MISR bits
    cfg.collar[0].port_type       = PORT_ROM;
    cfg.collar[0].depth           = 15'd16384;
    cfg.collar[0].width           = 8'd144;
    cfg.collar[0].latency         = 2'd3;
    cfg.collar[0].mux             = 5'd16;
    cfg.collar[0].row_perm        = perm_reverse(10);
    cfg.collar[0].rom_signature   = '1;

    // Smallest ROM with a zero signature, which an all-zero image gives
    cfg.collar[1].port_type       = PORT_ROM;
    cfg.collar[1].depth           = 15'd64;
    cfg.collar[1].width           = 8'd8;
    cfg.collar[1].latency         = 2'd1;
    cfg.collar[1].mux             = 5'd4;
    cfg.collar[1].row_perm        = perm_identity();
    cfg.collar[1].weight          = 8'd0;
    cfg.collar[1].rom_signature   = '0;

    // 384 rows at RL 2
    cfg.collar[16].port_type      = PORT_ROM;
    cfg.collar[16].depth          = 15'd1536;
    cfg.collar[16].width          = 8'd9;
    cfg.collar[16].latency        = 2'd2;
    cfg.collar[16].mux            = 5'd4;
    cfg.collar[16].row_perm       = perm_swap(0, 6);
    cfg.collar[16].rom_signature  = 144'h1;
    return cfg;
  endfunction

  sno_top #(.CFG(case_cfg())) u_top ();

endmodule
