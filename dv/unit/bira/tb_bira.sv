// ============================================================================
// tb_bira.sv : redundancy analysis unit testbench
// ============================================================================

module tb_bira;

  import sno_pkg::*;
  import tb_bira_pkg::*;

  localparam int GRID_ROWS = MAX_SPARE_ROWS + 1;
  localparam int GRID_COLS = MAX_SPARE_COLS + 1;
  localparam int GRID = GRID_ROWS * GRID_COLS;
  localparam int UNITS = GRID + 2;
  localparam int MEASURED = GRID + 1;
  localparam int SHORT = GRID + 1;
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

  // Maps and seed of a spare count. The seeds of 4/2, 0/0, 1/0 and 0/1 are
  // those of the first release, so their maps are unchanged.
  function automatic int unsigned grid_maps(int rows, int cols);
    if (rows == MAX_SPARE_ROWS && cols == MAX_SPARE_COLS) return 500;
    if (rows == 0 || cols == 0) return 100;
    return 150;
  endfunction

  function automatic int unsigned grid_seed(int rows, int cols);
    if (rows == 4 && cols == 2) return 42;
    if (rows == 0 && cols == 0) return 7;
    if (rows == 1 && cols == 0) return 23;
    if (rows == 0 && cols == 1) return 31;
    return 100 + 10 * rows + cols;
  endfunction

  // done_o bounds of the datasheet, at the spare counts it gives them for
  function automatic int unsigned grid_bound(int rows, int cols);
    if (rows == 2 && cols == 1) return 7;
    if (rows == 4 && cols == 2) return 28;
    return 0;
  endfunction

  function automatic string digit(int value);
    case (value)
      0:       return "0";
      1:       return "1";
      2:       return "2";
      3:       return "3";
      default: return "4";
    endcase
  endfunction

  function automatic string unit_name(int unit);
    if (unit == 0) return "2/1 F 4, directed";
    if (unit == SHORT) return "4/2 F 6";
    return $sformatf("%0d/%0d F %0d", (unit - 1) / GRID_COLS, (unit - 1) % GRID_COLS,
                     2 * ((unit - 1) / GRID_COLS) * ((unit - 1) % GRID_COLS));
  endfunction

  // ==========================================================================
  // Builds
  // ==========================================================================

  // Unit 0 and the grid of every spare count, each with the list at its
  // bound 2RC, make up the measured set. The last unit has a list shorter
  // than its bound and is reported on its own.
  tb_bira_unit #(
      .CFG     (SNO_CFG_DEFAULT),
      .NAME    ("2/1"),
      .MAPS    (1200),
      .SEED    (11),
      .DIRECTED(1'b1),
      .BOUND   (7)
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

  for (genvar rows = 0; rows < GRID_ROWS; rows++) begin : g_rows
    for (genvar cols = 0; cols < GRID_COLS; cols++) begin : g_cols
      localparam int UNIT = 1 + rows * GRID_COLS + cols;

      tb_bira_unit #(
          .CFG  (bira_cfg(rows, cols, 2 * rows * cols)),
          .NAME ({digit(rows), "/", digit(cols)}),
          .MAPS (grid_maps(rows, cols)),
          .SEED (grid_seed(rows, cols)),
          .BOUND(grid_bound(rows, cols))
      ) u_unit (
          .clk_i       (clk),
          .rst_n_i     (rst_n),
          .done_o      (unit_done[UNIT]),
          .maps_o      (maps[UNIT]),
          .repairable_o(repairable[UNIT]),
          .agreed_o    (agreed[UNIT]),
          .overflowed_o(overflowed[UNIT]),
          .errors_o    (errors[UNIT]),
          .max_cycles_o(max_cycles[UNIT])
      );
    end
  end

  tb_bira_unit #(
      .CFG (bira_cfg(4, 2, 6)),
      .NAME("4/2 list 6"),
      .MAPS(200),
      .SEED(99)
  ) u_short (
      .clk_i       (clk),
      .rst_n_i     (rst_n),
      .done_o      (unit_done[SHORT]),
      .maps_o      (maps[SHORT]),
      .repairable_o(repairable[SHORT]),
      .agreed_o    (agreed[SHORT]),
      .overflowed_o(overflowed[SHORT]),
      .errors_o    (errors[SHORT]),
      .max_cycles_o(max_cycles[SHORT])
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
          "unit %0d (%s): %0d maps, %0d repairable, %0d agreed, %0d overflowed, %0d errors, done in at most %0d cycles",
          unit, unit_name(unit), maps[unit], repairable[unit], agreed[unit], overflowed[unit],
          errors[unit], max_cycles[unit]);
      if (maps[unit] == 0) begin
        $error("unit %0d (%s) ran no map", unit, unit_name(unit));
        total_errors++;
      end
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
    $display("short list build: %0d of %0d repairable maps, %0d overflowed", agreed[SHORT],
             repairable[SHORT], overflowed[SHORT]);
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
