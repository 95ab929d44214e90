// ============================================================================
// tb_cmp_cam.sv : comparator testbench on the CAM build
// ============================================================================

module tb_cmp_cam;

  import sno_pkg::*;

  localparam sno_cfg_t CFG = SNO_CFG_CAM;
  localparam int unsigned BENCHES = int'(CFG.num_ctrl);
  localparam int unsigned WATCHDOG = 60000;

  logic               clk;
  logic               rst_n;
  logic [BENCHES-1:0] done;
  int                 errors[BENCHES];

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
    tb_cmp_cam_bench #(
        .CFG(CFG),
        .IDX(bench)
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
      if (cycles > WATCHDOG) $fatal(1, "tb_cmp_cam: watchdog after %0d cycles", cycles);
    end
    total = 0;
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_cmp_cam: %0d errors", total);
    $display("PASS tb_cmp_cam: %0d comparators of the CAM build in %0d cycles", BENCHES, cycles);
    $finish;
  end

endmodule
