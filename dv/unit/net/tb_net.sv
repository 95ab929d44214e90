// ============================================================================
// tb_net.sv : test network unit testbench
// ============================================================================

module tb_net;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned RINGS = 3;

  logic                        clk;
  logic            [RINGS-1:0] done;
  int unsigned                 errors [RINGS];
  longint unsigned             cycles;

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Three rings run side by side: plain wires, the default single stage and
  // the deepest repeater setting
  tb_net_ring #(
      .STAGES(0)
  ) u_ring_wire (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_net_ring #(
      .STAGES(1)
  ) u_ring_default (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_net_ring #(
      .STAGES(3)
  ) u_ring_deep (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  // Watchdog
  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES) $fatal(1, "tb_net: watchdog expired after %0d cycles", cycles);
  end

  initial begin
    int unsigned total;
    wait (&done);
    total = 0;
    for (int r = 0; r < int'(RINGS); r++) total += errors[r];
    if (total == 0) $display("PASS tb_net: %0d cycles", cycles);
    else $fatal(1, "FAIL tb_net: %0d errors", total);
    $finish;
  end

endmodule
