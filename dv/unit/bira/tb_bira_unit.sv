// ============================================================================
// tb_bira_unit.sv : one analysis build driven with random fail maps
// ============================================================================

module tb_bira_unit #(
    parameter sno_pkg::sno_cfg_t CFG      = sno_pkg::SNO_CFG_DEFAULT,
    parameter string             NAME     = "2/1",
    parameter int unsigned       MAPS     = 100,
    parameter int unsigned       SEED     = 1,
    parameter bit                DIRECTED = 1'b0,
    parameter int unsigned       BOUND    = 0
) (
    input  logic        clk_i,
    input  logic        rst_n_i,
    output bit          done_o,
    output int unsigned maps_o,
    output int unsigned repairable_o,
    output int unsigned agreed_o,
    output int unsigned overflowed_o,
    output int unsigned errors_o,
    output int unsigned max_cycles_o
);

  import sno_pkg::*;
  import tb_bira_pkg::*;

  localparam int SPARE_ROWS = int'(CFG.spare_rows);
  localparam int SPARE_COLS = int'(CFG.spare_cols);
  localparam int LIST_SIZE = int'(CFG.fail_list);
  localparam int DONE_LIMIT = 200;

  logic                      start;
  sno_repair_t               entry;
  logic        [WIDTH_W-1:0] width;
  logic                      fail_valid;
  logic        [  ROW_W-1:0] fail_row;
  logic        [  BIT_W-1:0] first_bit;
  logic        [  BIT_W-1:0] last_bit;
  logic        [  BIT_W-1:0] bit_count;
  logic                      finish;
  logic                      done;
  sno_bira_e                 status;
  sno_repair_t               repair;
  logic                      new_alloc;

  sno_bira #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .start_i     (start),
      .entry_i     (entry),
      .width_i     (width),
      .fail_valid_i(fail_valid),
      .fail_row_i  (fail_row),
      .first_bit_i (first_bit),
      .last_bit_i  (last_bit),
      .bit_count_i (bit_count),
      .finish_i    (finish),
      .done_o      (done),
      .status_o    (status),
      .repair_o    (repair),
      .new_alloc_o (new_alloc)
  );

  // ==========================================================================
  // Driver
  // ==========================================================================

  bira_random gaps;

  task automatic idle();
    start      = 1'b0;
    fail_valid = 1'b0;
    finish     = 1'b0;
    fail_row   = '0;
    first_bit  = '0;
    last_bit   = '0;
    bit_count  = '0;
  endtask

  // Inputs change on the falling edge, away from the sampling edge.
  task automatic begin_collar(bira_map map);
    @(negedge clk_i);
    idle();
    start = 1'b1;
    entry = map.entry;
    width = WIDTH_W'(map.width);
    @(negedge clk_i);
    start = 1'b0;
  endtask

  task automatic send_fails(bira_map map);
    foreach (map.records[i]) begin
      fail_valid = 1'b1;
      fail_row   = ROW_W'(map.records[i].row);
      first_bit  = BIT_W'(map.records[i].first);
      last_bit   = BIT_W'(map.records[i].last);
      bit_count  = BIT_W'(map.records[i].count);
      @(negedge clk_i);
      fail_valid = 1'b0;
      if (gaps.chance(10)) repeat (gaps.range(1, 3)) @(negedge clk_i);
    end
  endtask

  // A tight map takes finish in the cycle after its last fail, so the last
  // list write comes just before the cascade.
  task automatic run_map(bira_map map, output sno_bira_e result, output sno_repair_t allocation,
                         output bit allocated, output int cycles, input bit tight = 1'b0);
    begin_collar(map);
    send_fails(map);
    if (!tight && gaps.chance(30)) repeat (gaps.range(1, 2)) @(negedge clk_i);
    finish = 1'b1;
    @(negedge clk_i);
    finish = 1'b0;
    cycles = 1;
    while (!done) begin
      if (cycles > DONE_LIMIT)
        $fatal(1, "%s %s: no done within %0d cycles", NAME, map.name, DONE_LIMIT);
      @(negedge clk_i);
      cycles++;
    end
    result     = status;
    allocation = repair;
    allocated  = new_alloc;
    if (cycles > int'(max_cycles_o)) max_cycles_o = cycles;
    if (BOUND != 0 && cycles > int'(BOUND)) begin
      $error("%s: done %0d cycles after finish, more than %0d", map.name, cycles, BOUND);
      errors_o++;
    end
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================

  task automatic expect_row(bira_map map, sno_repair_t allocation, int row);
    bit found;
    found = 1'b0;
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (allocation.rows[k].state == SPARE_USED && int'(allocation.rows[k].row) == row)
        found = 1'b1;
    end
    if (!found) begin
      $error("%s: no USED spare row at %0d", map.name, row);
      errors_o++;
    end
  endtask

  task automatic expect_col(bira_map map, sno_repair_t allocation, int io);
    bit found;
    found = 1'b0;
    for (int k = 0; k < SPARE_COLS; k++) begin
      if (allocation.cols[k].state == SPARE_USED && int'(allocation.cols[k].io) == io) found = 1'b1;
    end
    if (!found) begin
      $error("%s: no USED spare column at IO %0d", map.name, io);
      errors_o++;
    end
  endtask

  task automatic expect_status(bira_map map, sno_bira_e result, sno_bira_e wanted);
    if (result != wanted) begin
      $error("%s: %s, expected %s", map.name, result.name(), wanted.name());
      errors_o++;
    end
  endtask

  task automatic directed();
    bira_map       map;
    bira_allocator model;
    sno_bira_e     result;
    sno_repair_t   allocation;
    bit            allocated;
    int            cycles;
    cell_t         open       [$];
    model = new();

    // List bound fixed at collar start, with finish right after the last
    // list write, which is the slowest case at 2/1
    map   = new("DR-07 bound", SPARE_ROWS, SPARE_COLS, 16);
    map.add(10, 5);
    map.add(20, 5);
    map.add(30, 1);
    map.add(30, 2);
    map.add(40, 7);
    map.add_record(10, 5, 5, 1);
    map.add_record(20, 5, 5, 1);
    map.add_record(30, 1, 2, 2);
    map.add_record(40, 7, 7, 1);
    run_map(map, result, allocation, allocated, cycles, 1'b1);
    map.open_cells(open);
    errors_o += check_result(map, result, allocation, allocated, model.fits(open, 2, 1), LIST_SIZE);
    expect_status(map, result, BIRA_REPAIRABLE);
    expect_row(map, allocation, 30);
    expect_row(map, allocation, 40);
    expect_col(map, allocation, 5);

    // Applied spare column on IO 0 crossed by a failing row
    map                     = new("crossing spare", SPARE_ROWS, SPARE_COLS, 16);
    map.entry.applied       = 1'b1;
    map.entry.cols[0].state = SPARE_USED;
    map.entry.cols[0].io    = '0;
    for (int io = 0; io < 16; io++) map.add(12, io);
    map.add_record(12, 0, 15, 16);
    run_map(map, result, allocation, allocated, cycles);
    map.open_cells(open);
    errors_o += check_result(map, result, allocation, allocated, model.fits(open, 2, 0), LIST_SIZE);
    expect_status(map, result, BIRA_REPAIRABLE);
    expect_row(map, allocation, 12);
    if (allocation.cols[0].state != SPARE_USED || allocation.cols[0].io != '0) begin
      $error("%s: spare column 0 is %s at IO %0d, expected USED at IO 0", map.name,
             allocation.cols[0].state.name(), allocation.cols[0].io);
      errors_o++;
    end

    // Stuck bit in an applied spare row
    map                     = new("bad spare row", SPARE_ROWS, SPARE_COLS, 16);
    map.entry.applied       = 1'b1;
    map.entry.rows[0].state = SPARE_USED;
    map.entry.rows[0].row   = ROW_W'(37);
    map.add(37, 3);
    map.add_record(37, 3, 3, 1);
    map.add_record(37, 3, 3, 1);
    run_map(map, result, allocation, allocated, cycles);
    map.open_cells(open);
    errors_o += check_result(map, result, allocation, allocated, model.fits(open, 1, 1), LIST_SIZE);
    expect_status(map, result, BIRA_REPAIRABLE);
    if (allocation.rows[0].state != SPARE_BAD || allocation.rows[1].state != SPARE_USED ||
        allocation.rows[1].row != ROW_W'(37) || !allocated) begin
      $error("%s: spare rows %s/%0d and %s/%0d, expected BAD and USED at 37", map.name,
             allocation.rows[0].state.name(), allocation.rows[0].row,
             allocation.rows[1].state.name(), allocation.rows[1].row);
      errors_o++;
    end

    // A new start drops the collar in progress
    map = new("restart", SPARE_ROWS, SPARE_COLS, 16);
    begin_collar(map);
    for (int row = 0; row < 8; row++) begin
      fail_valid = 1'b1;
      fail_row   = ROW_W'(row);
      first_bit  = BIT_W'(row);
      last_bit   = BIT_W'(row);
      bit_count  = BIT_W'(1);
      @(negedge clk_i);
    end
    fail_valid = 1'b0;
    map.add(50, 4);
    map.add_record(50, 4, 4, 1);
    run_map(map, result, allocation, allocated, cycles);
    map.open_cells(open);
    errors_o += check_result(map, result, allocation, allocated, model.fits(open, 2, 1), LIST_SIZE);
    expect_status(map, result, BIRA_REPAIRABLE);
  endtask

  // ==========================================================================
  // Random maps
  // ==========================================================================

  initial begin
    bira_generator generator;
    bira_allocator model;
    bira_map       map;
    sno_bira_e     result;
    sno_repair_t   allocation;
    bit            allocated;
    bit            repairable;
    int            cycles;
    cell_t         open       [$];
    int unsigned   seed;

    done_o       = 1'b0;
    maps_o       = 0;
    repairable_o = 0;
    agreed_o     = 0;
    overflowed_o = 0;
    errors_o     = 0;
    max_cycles_o = 0;
    entry        = '0;
    width        = WIDTH_W'(16);
    idle();

    seed = SEED;
    if ($value$plusargs("bira_seed=%d", seed)) seed = seed ^ SEED;
    generator = new(seed, SPARE_ROWS, SPARE_COLS);
    gaps      = new(seed + 32'h9E37_79B9);
    model     = new();

    @(posedge rst_n_i);
    if (DIRECTED) directed();

    for (int index = 0; index < int'(MAPS); index++) begin
      map = generator.make(index);
      map.name = {NAME, " ", map.name};
      map.open_cells(open);
      repairable = model.fits(open, map.free_rows(), map.free_cols());
      if (repairable != model.by_columns(open, map.free_rows(), map.free_cols())) begin
        $error("%s: the two reference searches disagree", map.name);
        errors_o++;
      end
      run_map(map, result, allocation, allocated, cycles);
      errors_o += check_result(map, result, allocation, allocated, repairable, LIST_SIZE);
      maps_o++;
      if (result == BIRA_OVERFLOWED) overflowed_o++;
      if (repairable) begin
        repairable_o++;
        if (result == BIRA_REPAIRABLE) agreed_o++;
        else if (result == BIRA_UNREPAIRABLE) begin
          $display("%s: UNREPAIRABLE, the allocator repairs it", map.name);
        end
      end
    end
    done_o = 1'b1;
  end

endmodule
