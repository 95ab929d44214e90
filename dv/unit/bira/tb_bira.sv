// ============================================================================
// tb_bira.sv : redundancy analysis unit testbench
// ============================================================================

module tb_bira;

  import sno_pkg::*;
  import tb_bira_pkg::*;

  localparam int UNITS = 6;
  localparam int MEASURED = 5;
  localparam real AGREEMENT_MIN = 98.0;
  localparam longint WATCHDOG_CYCLES = 2_000_000;

  logic                    clk;
  logic                    rst_n;
  bit          [UNITS-1:0] unit_done;
  int unsigned             maps      [UNITS];
  int unsigned             repairable[UNITS];
  int unsigned             agreed    [UNITS];
  int unsigned             overflowed[UNITS];
  int unsigned             errors    [UNITS];
  int unsigned             max_cycles[UNITS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  end

  // ==========================================================================
  // Builds
  // ==========================================================================

  // Units 0 to 4 make up the measured set. Unit 5 has a list shorter than
  // its bound and is reported on its own.
  tb_bira_unit #(
      .CFG     (SNO_CFG_DEFAULT),
      .NAME    ("2/1"),
      .MAPS    (1200),
      .SEED    (11),
      .DIRECTED(1'b1),
      .BOUND   (10)
  ) u_default (
      .clk_i       (clk),
      .rst_n_i     (rst_n),
      .done_o      (unit_done[0]),
      .maps_o      (maps[0]),
      .repairable_o(repairable[0]),
      .agreed_o    (agreed[0]),
      .overflowed_o(overflowed[0]),
      .errors_o    (errors[0]),
      .max_cycles_o(max_cycles[0])
  );

  tb_bira_unit #(
      .CFG (bira_cfg(4, 2, 16)),
      .NAME("4/2"),
      .MAPS(500),
      .SEED(42)
  ) u_wide (
      .clk_i       (clk),
      .rst_n_i     (rst_n),
      .done_o      (unit_done[1]),
      .maps_o      (maps[1]),
      .repairable_o(repairable[1]),
      .agreed_o    (agreed[1]),
      .overflowed_o(overflowed[1]),
      .errors_o    (errors[1]),
      .max_cycles_o(max_cycles[1])
  );

  tb_bira_unit #(
      .CFG (bira_cfg(0, 0, 0)),
      .NAME("0/0"),
      .MAPS(100),
      .SEED(7)
  ) u_none (
      .clk_i       (clk),
      .rst_n_i     (rst_n),
      .done_o      (unit_done[2]),
      .maps_o      (maps[2]),
      .repairable_o(repairable[2]),
      .agreed_o    (agreed[2]),
      .overflowed_o(overflowed[2]),
      .errors_o    (errors[2]),
      .max_cycles_o(max_cycles[2])
  );

  tb_bira_unit #(
      .CFG (bira_cfg(1, 0, 0)),
      .NAME("1/0"),
      .MAPS(100),
      .SEED(23)
  ) u_row (
      .clk_i       (clk),
      .rst_n_i     (rst_n),
      .done_o      (unit_done[3]),
      .maps_o      (maps[3]),
      .repairable_o(repairable[3]),
      .agreed_o    (agreed[3]),
      .overflowed_o(overflowed[3]),
      .errors_o    (errors[3]),
      .max_cycles_o(max_cycles[3])
  );

  tb_bira_unit #(
      .CFG (bira_cfg(0, 1, 0)),
      .NAME("0/1"),
      .MAPS(100),
      .SEED(31)
  ) u_col (
      .clk_i       (clk),
      .rst_n_i     (rst_n),
      .done_o      (unit_done[4]),
      .maps_o      (maps[4]),
      .repairable_o(repairable[4]),
      .agreed_o    (agreed[4]),
      .overflowed_o(overflowed[4]),
      .errors_o    (errors[4]),
      .max_cycles_o(max_cycles[4])
  );

  tb_bira_unit #(
      .CFG (bira_cfg(4, 2, 6)),
      .NAME("4/2 list 6"),
      .MAPS(200),
      .SEED(99)
  ) u_short (
      .clk_i       (clk),
      .rst_n_i     (rst_n),
      .done_o      (unit_done[5]),
      .maps_o      (maps[5]),
      .repairable_o(repairable[5]),
      .agreed_o    (agreed[5]),
      .overflowed_o(overflowed[5]),
      .errors_o    (errors[5]),
      .max_cycles_o(max_cycles[5])
  );

  // ==========================================================================
  // Watchdog and summary
  // ==========================================================================

  initial begin
    longint cycles;
    cycles = 0;
    while (unit_done != '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES)
        $fatal(1, "watchdog: units done %b after %0d cycles", unit_done, cycles);
    end
  end

  initial begin
    int unsigned total_maps;
    int unsigned total_repairable;
    int unsigned total_agreed;
    int unsigned total_overflowed;
    int unsigned total_errors;
    real         percent;
    wait (unit_done == '1);
    @(posedge clk);
    total_maps       = 0;
    total_repairable = 0;
    total_agreed     = 0;
    total_overflowed = 0;
    total_errors     = 0;
    for (int unit = 0; unit < UNITS; unit++) begin
      $display(
          "unit %0d: %0d maps, %0d repairable, %0d agreed, %0d overflowed, %0d errors, done in at most %0d cycles",
          unit, maps[unit], repairable[unit], agreed[unit], overflowed[unit], errors[unit],
          max_cycles[unit]);
      total_errors += errors[unit];
      if (unit < MEASURED) begin
        total_maps += maps[unit];
        total_repairable += repairable[unit];
        total_agreed += agreed[unit];
        total_overflowed += overflowed[unit];
      end
    end
    percent = (total_repairable == 0) ? 0.0 : 100.0 * real'(total_agreed) / real'(total_repairable);
    $display("bira maps: %0d, overflowed: %0d", total_maps, total_overflowed);
    $display("bira agreement: %0d of %0d repairable maps (%0.2f%%)", total_agreed,
             total_repairable, percent);
    $display("short list build: %0d of %0d repairable maps, %0d overflowed", agreed[UNITS-1],
             repairable[UNITS-1], overflowed[UNITS-1]);
    if (total_maps < 2000) $error("only %0d maps were run", total_maps);
    if (percent < AGREEMENT_MIN)
      $error("agreement %0.2f%% is below %0.1f%%", percent, AGREEMENT_MIN);
    if (total_errors != 0) $error("%0d errors", total_errors);
    if (total_maps >= 2000 && percent >= AGREEMENT_MIN && total_errors == 0)
      $display("PASS tb_bira");
    else $display("FAIL tb_bira");
    $finish;
  end

endmodule
