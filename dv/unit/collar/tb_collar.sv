// ============================================================================
// tb_collar.sv : collar unit testbench over every port type
// ============================================================================

module tb_collar;

  localparam int unsigned WATCHDOG = 40000;

  // SP, 2P and DP collars of the default build at RL 1 to 3, widths up to
  // 144, mirrored and plain
  localparam int unsigned BENCHES = 10;
  localparam int unsigned GIDX_LIST[BENCHES] = '{2, 8, 19, 21, 0, 1, 7, 35, 9, 14};

  logic clk;
  logic rst_n;
  logic [BENCHES-1:0] done;
  int errors[BENCHES];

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
    tb_collar_bench #(
        .GIDX(GIDX_LIST[bench])
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[bench]),
        .errors_o(errors[bench])
    );
  end

  initial begin
    int total;
    int cycles;
    cycles = 0;
    while (done !== '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "tb_collar: watchdog after %0d cycles", cycles);
    end
    total = 0;
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_collar: %0d errors", total);
    $display("PASS tb_collar: %0d collars in %0d cycles", BENCHES, cycles);
    $finish;
  end

endmodule
