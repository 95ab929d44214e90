// ============================================================================
// tb_collar_rom.sv : collar unit testbench of the ROM build
// ============================================================================

module tb_collar_rom;

  import sno_pkg::*;
  import tb_sno_ref_pkg::*;

  localparam int unsigned WATCHDOG = 40000;

  logic                   clk;
  logic                   rst_n;
  logic [ROM_COLLARS-1:0] done;
  int                     errors[ROM_COLLARS];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
  end

  initial begin
    if (cfg_check(ROM_CFG) != CFG_OK)
      $fatal(1, "tb_collar_rom: configuration rejected, rule %0d", cfg_check(ROM_CFG));
  end

  for (genvar gidx = 0; gidx < ROM_COLLARS; gidx++) begin : g_bench
    tb_collar_bench #(
        .CFG (ROM_CFG),
        .GIDX(gidx)
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[gidx]),
        .errors_o(errors[gidx])
    );
  end

  // Every read latency must be held by a ROM
  function automatic int latency_gaps();
    int gaps;
    bit seen;
    gaps = 0;
    for (int latency = 1; latency <= 3; latency++) begin
      seen = 1'b0;
      for (int gidx = 0; gidx < int'(ROM_COLLARS); gidx++) begin
        if (ROM_CFG.collar[gidx].port_type == PORT_ROM &&
            int'(ROM_CFG.collar[gidx].latency) == latency)
          seen = 1'b1;
      end
      if (!seen) begin
        $error("tb_collar_rom: no ROM collar at RL %0d", latency);
        gaps++;
      end
    end
    return gaps;
  endfunction

  initial begin
    int total;
    int cycles;
    cycles = 0;
    while (done !== '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "tb_collar_rom: watchdog after %0d cycles", cycles);
    end
    total = latency_gaps();
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_collar_rom: %0d errors", total);
    $display("PASS tb_collar_rom: %0d collars in %0d cycles", ROM_COLLARS, cycles);
    $finish;
  end

endmodule
