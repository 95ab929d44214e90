// ============================================================================
// tb_collar.sv : collar unit testbench over every port type
// ============================================================================

module tb_collar;

  import sno_pkg::*;
  import tb_sno_ref_pkg::*;

  localparam int unsigned WATCHDOG = 40000;

  // SP, 2P and DP collars of the default build at RL 1 to 3, widths up to
  // 144, mirrored and plain
  localparam int unsigned BENCHES = 10;
  localparam int unsigned GIDX_LIST[BENCHES] = '{2, 8, 19, 21, 0, 1, 7, 35, 9, 14};
  localparam int unsigned ALL = BENCHES + SWEEP_COLLARS;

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
    tb_collar_bench #(
        .GIDX(GIDX_LIST[bench])
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[bench]),
        .errors_o(errors[bench])
    );
  end

  // Every port type at every read latency and sweep width
  for (genvar gidx = 0; gidx < SWEEP_COLLARS; gidx++) begin : g_sweep
    tb_collar_bench #(
        .CFG (SWEEP_CFG),
        .GIDX(gidx)
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[BENCHES+gidx]),
        .errors_o(errors[BENCHES+gidx])
    );
  end

  // The sweep build must hold each combination exactly once
  function automatic int sweep_gaps();
    int count[3][4][SWEEP_WIDTH_COUNT];
    int gaps;
    foreach (count[p, l, w]) count[p][l][w] = 0;
    for (int gidx = 0; gidx < int'(SWEEP_COLLARS); gidx++) begin
      for (int w = 0; w < int'(SWEEP_WIDTH_COUNT); w++) begin
        if (SWEEP_CFG.collar[gidx].width == WIDTH_W'(SWEEP_WIDTHS[w]))
          count[SWEEP_CFG.collar[gidx].port_type][SWEEP_CFG.collar[gidx].latency][w]++;
      end
    end
    gaps = 0;
    for (int p = 0; p < 3; p++) begin
      for (int l = 1; l <= int'(SWEEP_LATENCIES); l++) begin
        for (int w = 0; w < int'(SWEEP_WIDTH_COUNT); w++) begin
          if (count[p][l][w] != 1) begin
            $error("tb_collar: %0d sweep collars of type %0d, RL %0d, width %0d", count[p][l][w],
                   p, l, SWEEP_WIDTHS[w]);
            gaps++;
          end
        end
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
      if (cycles > WATCHDOG) $fatal(1, "tb_collar: watchdog after %0d cycles", cycles);
    end
    total = sweep_gaps();
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_collar: %0d errors", total);
    $display("PASS tb_collar: %0d collars of the default build and %0d sweep collars in %0d cycles",
             BENCHES, SWEEP_COLLARS, cycles);
    $finish;
  end

endmodule
