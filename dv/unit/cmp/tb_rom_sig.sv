// ============================================================================
// tb_rom_sig.sv : generated ROM signatures against the RTL MISR
// ============================================================================

// Every ROM of rtl/builds/*.roms, whose constants rtl/builds/rom_sig.py wrote
// to rtl/builds/*_sig.svh, is checked by a bench whose sno_misr has the M of
// its build, and that M must be sno_pkg::misr_width of the build.

module tb_rom_sig;

  import sno_pkg::*;

`include "sno_top_rom_sig.svh"
`include "sno_top_small_sig.svh"

  // The collars of SNO_CFG_ROM (interface spec 17.8), whose widths set M
  function automatic sno_cfg_t rom_build_cfg();
    sno_cfg_t cfg;
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.num_ctrl         = 4'd2;
    cfg.collars_per_ctrl = 5'd3;
    cfg.ring_stages      = 2'd1;
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    cfg.collar[0]        = collar_entry(PORT_ROM, 64, 8, 1, 4, perm_identity(), 1'b0, 1);
    cfg.collar[1]        = collar_entry(PORT_SP, 1536, 72, 2, 4, perm_identity(), 1'b0, 1);
    cfg.collar[2]        = collar_entry(PORT_ROM, 1536, 9, 3, 8, perm_identity(), 1'b0, 1);
    cfg.collar[3]        = collar_entry(PORT_ROM, 16384, 144, 1, 16, perm_identity(), 1'b0, 1);
    cfg.collar[4]        = collar_entry(PORT_DP, 1024, 32, 3, 8, perm_identity(), 1'b0, 1);
    cfg.collar[5]        = collar_entry(PORT_2P, 256, 16, 1, 8, perm_identity(), 1'b0, 1);
    return cfg;
  endfunction

  // The reduced build gains a 32-bit ROM, narrower than its widest collar
  localparam int unsigned ROM_BUILD_M = misr_width(rom_build_cfg());
  localparam int unsigned SMALL_BUILD_M = misr_width(SNO_CFG_SMALL);

  logic clk;
  logic rst_n;

  tb_rom_sig_bench #(
      .M(SNO_TOP_ROM_MISR_W)
  ) u_rom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_rom_sig_bench #(
      .M(SNO_TOP_SMALL_MISR_W)
  ) u_small (
      .clk  (clk),
      .rst_n(rst_n)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    int errors;
    errors = 0;
    rst_n  = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
    if (SNO_TOP_ROM_MISR_W != ROM_BUILD_M || SNO_TOP_SMALL_MISR_W != SMALL_BUILD_M) begin
      $display("FAIL tb_rom_sig: generated M %0d and %0d, sno_pkg::misr_width %0d and %0d",
               SNO_TOP_ROM_MISR_W, SNO_TOP_SMALL_MISR_W, ROM_BUILD_M, SMALL_BUILD_M);
      errors++;
    end
    if (SNO_TOP_ROM_ROMS != 3 || SNO_TOP_SMALL_ROMS != 1) begin
      $display("FAIL tb_rom_sig: a manifest has ROMs that the testbench does not check");
      errors++;
    end
    u_rom.check_rom("sno_top_rom d64_w8", "dv/tests/cases/rom_d64_w8.hex", 64, 8,
                    SNO_TOP_ROM_SIG_D64_W8);
    u_rom.check_rom("sno_top_rom d1536_w9", "dv/tests/cases/rom_d1536_w9.hex", 1536, 9,
                    SNO_TOP_ROM_SIG_D1536_W9);
    u_rom.check_rom("sno_top_rom d16384_w144", "dv/tests/cases/rom_d16384_w144.hex", 16384, 144,
                    SNO_TOP_ROM_SIG_D16384_W144);
    u_small.check_rom("sno_top_small d1024_w32", "dv/tests/cases/rom_d1024_w32.hex", 1024, 32,
                      SNO_TOP_SMALL_SIG_D1024_W32);
    errors += u_rom.errors + u_small.errors;
    if (errors != 0) $fatal(1, "tb_rom_sig: %0d errors", errors);
    $display("PASS tb_rom_sig: 4 ROM images, %0d passes through sno_misr of M = %0d and %0d",
             u_rom.passes + u_small.passes, SNO_TOP_ROM_MISR_W, SNO_TOP_SMALL_MISR_W);
    $finish;
  end

endmodule
