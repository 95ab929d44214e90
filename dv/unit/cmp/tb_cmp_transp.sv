// ============================================================================
// tb_cmp_transp.sv : transparent signature testbench over several MISR widths
// ============================================================================

module tb_cmp_transp;

  import sno_pkg::*;
  import tb_sno_ref_pkg::*;

  localparam int unsigned WATCHDOG = 200000;

  // ==========================================================================
  // Builds
  // ==========================================================================

  // One controller whose collars have widths 8, 9 and the widest, each at
  // read latency 1 to 3, so the MISR is the widest rounded up to 16
  function automatic sno_cfg_t narrow_cfg(int unsigned widest);
    sno_cfg_t    cfg;
    int unsigned widths[3];
    widths = '{8, 9, widest};
    for (int i = 0; i < int'(MAX_COLLARS); i++) cfg.collar[i] = '0;
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'd9;
    cfg.ring_stages      = 2'd0;
    cfg.spare_rows       = 3'd1;
    cfg.spare_cols       = 2'd0;
    cfg.fail_list        = 5'd0;
    for (int latency = 1; latency <= 3; latency++) begin
      for (int w = 0; w < 3; w++) begin
        cfg.collar[(latency-1)*3+w] = collar_entry(sno_port_type_e'(w), 64, widths[w], latency, 4,
                                                   perm_identity(), 1'(latency % 2), 1);
      end
    end
    return cfg;
  endfunction

  localparam int unsigned NARROW_BENCHES = 3;
  localparam int unsigned NARROW_WIDEST[NARROW_BENCHES] = '{20, 40, 72};

  // The sweep build holds widths 8, 9, 72 and 144 at every read latency
  localparam int unsigned SWEEP_BENCHES = 3;
  localparam int unsigned ALL = SWEEP_BENCHES + NARROW_BENCHES;

  // ==========================================================================
  // Benches
  // ==========================================================================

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

  for (genvar bench = 0; bench < SWEEP_BENCHES; bench++) begin : g_sweep
    tb_cmp_transp_bench #(
        .CFG(SWEEP_CFG),
        .IDX(bench)
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[bench]),
        .errors_o(errors[bench])
    );
  end

  for (genvar bench = 0; bench < NARROW_BENCHES; bench++) begin : g_narrow
    tb_cmp_transp_bench #(
        .CFG(narrow_cfg(NARROW_WIDEST[bench])),
        .IDX(0)
    ) u_bench (
        .clk     (clk),
        .rst_n   (rst_n),
        .done_o  (done[SWEEP_BENCHES+bench]),
        .errors_o(errors[SWEEP_BENCHES+bench])
    );
  end

  initial begin
    int total;
    int cycles;
    cycles = 0;
    while (done !== '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "tb_cmp_transp: watchdog after %0d cycles", cycles);
    end
    total = 0;
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_cmp_transp: %0d errors", total);
    $display("PASS tb_cmp_transp: %0d comparators of the sweep build and %0d narrow builds in %0d cycles",
             SWEEP_BENCHES, NARROW_BENCHES, cycles);
    $finish;
  end

endmodule
