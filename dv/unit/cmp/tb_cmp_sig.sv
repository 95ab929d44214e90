// ============================================================================
// tb_cmp_sig.sv : signature pass testbench on the ROM builds
// ============================================================================

module tb_cmp_sig;

  import sno_pkg::*;

  localparam int unsigned WATCHDOG = 150000;

  // Both controllers of the ROM sweep build (M 144) and the reduced build
  // (M 128), each with ROM and RAM collars
  localparam int unsigned ROM_BENCHES = 2;
  localparam int unsigned ALL = ROM_BENCHES + 1;

  logic           clk;
  logic           rst_n;
  logic [ALL-1:0] done;
  int             errors[ALL];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #2 rst_n = 1'b1;
  end

  for (genvar bench = 0; bench < ROM_BENCHES; bench++) begin : g_rom
    tb_cmp_sig_bench #(
        .CFG(SNO_CFG_ROM),
        .IDX(bench)
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[bench]),
        .errors_o(errors[bench])
    );
  end

  tb_cmp_sig_bench #(
      .CFG(SNO_CFG_SMALL),
      .IDX(0)
  ) u_small (
      .clk     (clk),
      .rst_n   (rst_n),
      .done_o  (done[ROM_BENCHES]),
      .errors_o(errors[ROM_BENCHES])
  );

  initial begin
    int total;
    int cycles;
    cycles = 0;
    while (done !== '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "tb_cmp_sig: watchdog after %0d cycles", cycles);
    end
    total = 0;
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_cmp_sig: %0d errors", total);
    $display(
        "PASS tb_cmp_sig: %0d comparators of the ROM build and 1 of the reduced build in %0d cycles",
        ROM_BENCHES, cycles);
    $finish;
  end

endmodule
