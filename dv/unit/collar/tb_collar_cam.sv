// ============================================================================
// tb_collar_cam.sv : collar unit testbench of CAM collars
// ============================================================================

module tb_collar_cam;

  import sno_pkg::*;

  localparam int unsigned WATCHDOG = 60000;

  // CAM collars at both ends of the entry and width ranges and at every
  // search latency, beside one RAM collar that the bench leaves alone
  function automatic sno_cfg_t bench_cfg();
    sno_cfg_t cfg;
    cfg                  = SNO_CFG_CAM;
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'd6;
    cfg.collar[0]        = cam_entry(16, 8, 1, 1);
    cfg.collar[1]        = collar_entry(PORT_SP, 1536, 72, 2, 4, perm_reverse(7), 1'b0, 4);
    cfg.collar[2]        = cam_entry(48, 9, 3, 1);
    cfg.collar[3]        = cam_entry(128, 144, 2, 4);
    cfg.collar[4]        = cam_entry(17, 16, 2, 1);
    cfg.collar[5]        = cam_entry(100, 33, 1, 2);
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = bench_cfg();
  localparam int unsigned BENCHES = 5;
  localparam int unsigned GIDX_LIST[BENCHES] = '{0, 2, 3, 4, 5};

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

  initial begin
    if (cfg_check(CFG) != CFG_OK)
      $fatal(1, "tb_collar_cam: configuration rejected, rule %0d", cfg_check(CFG));
  end

  for (genvar bench = 0; bench < BENCHES; bench++) begin : g_bench
    tb_collar_cam_bench #(
        .CFG (CFG),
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
      if (cycles > WATCHDOG) $fatal(1, "tb_collar_cam: watchdog after %0d cycles", cycles);
    end
    total = 0;
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_collar_cam: %0d errors", total);
    $display("PASS tb_collar_cam: %0d CAM collars in %0d cycles", BENCHES, cycles);
    $finish;
  end

endmodule
