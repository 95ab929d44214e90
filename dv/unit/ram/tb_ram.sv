// ============================================================================
// tb_ram.sv : RAM wrapper unit testbench, flops and macros
// ============================================================================

module tb_ram;

  localparam int unsigned BENCHES = 6;
  localparam int unsigned DEPTHS[BENCHES] = '{32, 64, 64, 128, 100, 20};
  localparam int unsigned WIDTHS[BENCHES] = '{60, 79, 76, 79, 50, 250};

  logic               clk;
  logic [BENCHES-1:0] done;
  int                 errors[BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar bench = 0; bench < BENCHES; bench++) begin : g_bench
    tb_ram_bench #(
        .DEPTH(DEPTHS[bench]),
        .WIDTH(WIDTHS[bench])
    ) u_bench (
        .clk     (clk),
        .done_o  (done[bench]),
        .errors_o(errors[bench])
    );
  end

  initial begin
    int total;
    wait (done === '1);
    total = 0;
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_ram: %0d errors", total);
    $display("PASS tb_ram: %0d arrays", BENCHES);
    $finish;
  end

endmodule
