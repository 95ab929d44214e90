// ============================================================================
// tb_cmp.sv : comparator unit testbench on two controllers
// ============================================================================

module tb_cmp;

  import tb_sno_ref_pkg::*;

  localparam int unsigned WATCHDOG = 60000;
  localparam int unsigned BENCHES = 2;
  localparam int unsigned IDX_LIST[BENCHES] = '{0, 3};

  // Each controller of the sweep build holds every read latency at every
  // sweep width
  localparam int unsigned SWEEP_BENCHES = 3;
  localparam int unsigned ALL = BENCHES + SWEEP_BENCHES;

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

  for (genvar bench = 0; bench < BENCHES; bench++) begin : g_bench
    tb_cmp_bench #(
        .IDX(IDX_LIST[bench])
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[bench]),
        .errors_o(errors[bench])
    );
  end

  for (genvar bench = 0; bench < SWEEP_BENCHES; bench++) begin : g_sweep
    tb_cmp_bench #(
        .CFG(SWEEP_CFG),
        .IDX(bench)
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[BENCHES+bench]),
        .errors_o(errors[BENCHES+bench])
    );
  end

  initial begin
    int total;
    int cycles;
    cycles = 0;
    while (done !== '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "tb_cmp: watchdog after %0d cycles", cycles);
    end
    total = 0;
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_cmp: %0d errors", total);
    $display("PASS tb_cmp: %0d comparators of the default build and %0d of the sweep build in %0d cycles",
             BENCHES, SWEEP_BENCHES, cycles);
    $finish;
  end

endmodule
