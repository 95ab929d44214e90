// ============================================================================
// tb_ctrl_sig.sv : SIG_EXPECT register testbench on three builds
// ============================================================================

module tb_ctrl_sig;

  import sno_pkg::*;

  localparam int unsigned WATCHDOG = 40000;
  localparam int unsigned BENCHES = 3;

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

  // Three collars at M 144, sixteen collars, and the smallest M
  tb_ctrl_sig_bench #(
      .CFG(SNO_CFG_ROM)
  ) u_rom (
      .clk     (clk),
      .rst_n   (rst_n),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_ctrl_sig_bench #(
      .CFG(SNO_CFG_DEFAULT)
  ) u_default (
      .clk     (clk),
      .rst_n   (rst_n),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_ctrl_sig_bench #(
      .CFG(SNO_CFG_MIN)
  ) u_min (
      .clk     (clk),
      .rst_n   (rst_n),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  initial begin
    int total;
    int cycles;
    cycles = 0;
    while (done !== '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) $fatal(1, "tb_ctrl_sig: watchdog after %0d cycles", cycles);
    end
    total = 0;
    foreach (errors[bench]) total += errors[bench];
    if (total != 0) $fatal(1, "tb_ctrl_sig: %0d errors", total);
    $display("PASS tb_ctrl_sig: %0d register windows in %0d cycles", BENCHES, cycles);
    $finish;
  end

endmodule
