// ============================================================================
// tb_rom_sig.sv : generated ROM signatures against the RTL MISR
// ============================================================================

// Every ROM of rtl/builds/*.roms, whose constants rtl/builds/rom_sig.py wrote
// to rtl/sno_rom_pkg.sv, is checked by a bench whose sno_misr has the M of its
// build, and that M must be sno_pkg::misr_width of the build.

module tb_rom_sig;

  import sno_pkg::*;
  import sno_rom_pkg::*;

  localparam int unsigned ROM_BUILD_M = misr_width(SNO_CFG_ROM);
  localparam int unsigned SMALL_BUILD_M = misr_width(SNO_CFG_SMALL);

  function automatic int unsigned rom_count(sno_cfg_t cfg);
    int unsigned count;
    count = 0;
    for (int i = 0; i < int'(cfg.num_ctrl) * int'(cfg.collars_per_ctrl); i++) begin
      if (cfg.collar[i].port_type == PORT_ROM) count++;
    end
    return count;
  endfunction

  logic clk;
  logic rst_n;

  tb_rom_sig_bench #(
      .M(ROM_BUILD_M)
  ) u_rom (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_rom_sig_bench #(
      .M(SMALL_BUILD_M)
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
    if (rom_count(SNO_CFG_ROM) != 3 || rom_count(SNO_CFG_SMALL) != 1) begin
      $display("FAIL tb_rom_sig: a build has ROMs that the testbench does not check");
      errors++;
    end
    if (SNO_CFG_ROM.collar[0].rom_signature != SNO_TOP_ROM_SIG_D64_W8 ||
        SNO_CFG_ROM.collar[2].rom_signature != SNO_TOP_ROM_SIG_D1536_W9 ||
        SNO_CFG_ROM.collar[3].rom_signature != SNO_TOP_ROM_SIG_D16384_W144 ||
        SNO_CFG_SMALL.collar[2].rom_signature != SNO_TOP_SMALL_SIG_D1024_W32) begin
      $display("FAIL tb_rom_sig: a ROM collar of the builds holds another constant");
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
             u_rom.passes + u_small.passes, ROM_BUILD_M, SMALL_BUILD_M);
    $finish;
  end

endmodule
