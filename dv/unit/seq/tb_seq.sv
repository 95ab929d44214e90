// ============================================================================
// tb_seq.sv : sequencer, address and background unit testbench
// ============================================================================

module tb_seq;

  import sno_pkg::*;
  import tb_seq_pkg::*;

  localparam sno_cfg_t CFG = SNO_CFG_DEFAULT;
  localparam int unsigned IDX = 0;
  localparam longint unsigned WATCHDOG_CYCLES = 20_000_000;
  localparam int unsigned START_LATENCY = 3;
  localparam int unsigned COMMIT_LIMIT = REG_RSP_MAX - 4;

  // ==========================================================================
  // Clock, reset and watchdog
  // ==========================================================================

  logic            clk;
  logic            rst_n;
  longint unsigned cycles;
  int unsigned     errors;

  initial clk = 1'b0;
  always #5 clk = !clk;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == WATCHDOG_CYCLES)
      $fatal(1, "FAIL tb_seq: watchdog expired after %0d cycles", cycles);
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                           prog_we;
  logic            [         3:0] prog_index;
  logic            [        31:0] prog_wdata;
  logic                           prog_word_ok;
  logic            [        31:0] prog_rdata;
  logic                           pair_we;
  logic            [         3:0] pair_index;
  logic            [        31:0] pair_wdata;
  logic                           pair_word_ok;
  logic            [        31:0] pair_rdata;
  logic            [         4:0] prog_len;
  logic                           prog_len_we;
  logic            [         4:0] pair_count;
  logic                           commit;
  logic                           commit_busy;
  sno_prog_state_e                prog_state;
  sno_reject_e                    reject;
  logic                           needs_program;
  logic                           collar_start;
  logic            [COLLAR_W-1:0] collar;
  logic                           scramble_en;
  logic                           hold;
  logic                           abort;
  logic                           transparent;
  logic                           restore;
  logic                           transp_ok;
  sno_trule_e                     transp_rule;
  sno_refusal_e                   transp_refusal;
  logic                           sig_named;
  logic            [         1:0] read_copies_m1;
  logic                           restart;
  logic            [  ELEM_W-1:0] restart_element;
  logic            [  ADDR_W-1:0] restart_sweep;
  logic                           op_check;
  logic                           op_bira;
  logic                           op_first;
  logic                           op_last;
  sno_seq_op_t                    op;
  logic            [  ADDR_W-1:0] op_sweep;
  logic                           done;
  logic                           busy;
  logic                           pair_na;
  logic                           interact_na;
  logic            [  PAIR_W-1:0] resume_pair;
  logic            [  ELEM_W-1:0] resume_element;
  logic            [REPEAT_W-1:0] resume_repeat;
  logic            [ OPIDX_W-1:0] resume_op;
  logic            [  ADDR_W-1:0] resume_sweep;

  sno_seq #(
      .CFG(CFG),
      .IDX(IDX)
  ) u_dut (
      .clk_i            (clk),
      .rst_n_i          (rst_n),
      .prog_we_i        (prog_we),
      .prog_index_i     (prog_index),
      .prog_wdata_i     (prog_wdata),
      .prog_word_ok_o   (prog_word_ok),
      .prog_rdata_o     (prog_rdata),
      .pair_we_i        (pair_we),
      .pair_index_i     (pair_index),
      .pair_wdata_i     (pair_wdata),
      .pair_word_ok_o   (pair_word_ok),
      .pair_rdata_o     (pair_rdata),
      .prog_len_i       (prog_len),
      .prog_len_we_i    (prog_len_we),
      .pair_count_i     (pair_count),
      .commit_i         (commit),
      .commit_busy_o    (commit_busy),
      .prog_state_o     (prog_state),
      .reject_o         (reject),
      .needs_program_o  (needs_program),
      .transp_ok_o      (transp_ok),
      .transp_rule_o    (transp_rule),
      .transp_refusal_o (transp_refusal),
      .sig_named_o      (sig_named),
      .collar_start_i   (collar_start),
      .collar_i         (collar),
      .scramble_en_i    (scramble_en),
      .hold_i           (hold),
      .abort_i          (abort),
      .transparent_i    (transparent),
      .sig_valid_i      (1'b0),
      .restore_o        (restore),
      .read_copies_m1_i (read_copies_m1),
      .restart_i        (restart),
      .restart_element_i(restart_element),
      .restart_sweep_i  (restart_sweep),
      .op_check_o       (op_check),
      .op_bira_o        (op_bira),
      .op_first_o       (op_first),
      .op_last_o        (op_last),
      .op_o             (op),
      .op_sweep_o       (op_sweep),
      .done_o           (done),
      .busy_o           (busy),
      .pair_na_o        (pair_na),
      .interact_na_o    (interact_na),
      .resume_pair_o    (resume_pair),
      .resume_element_o (resume_element),
      .resume_repeat_o  (resume_repeat),
      .resume_op_o      (resume_op),
      .resume_sweep_o   (resume_sweep)
  );

  // Background expander, driven directly
  sno_desc_t               bg_desc;
  logic      [WIDTH_W-1:0] bg_width;
  logic                    bg_mirror;
  logic      [ DATA_W-1:0] bg_data;
  logic      [ DATA_W-1:0] bg_expect;
  logic      [ DATA_W-1:0] bg_mask;

  sno_bg u_bg (
      .desc_i  (bg_desc),
      .width_i (bg_width),
      .mirror_i(bg_mirror),
      .data_o  (bg_data),
      .expect_o(bg_expect),
      .mask_o  (bg_mask)
  );

  // ==========================================================================
  // Gap check
  // ==========================================================================

  // Set by the monitor for each cycle between the first and the last
  // operation of a pair list, with whether an idle cycle is expected there.
  logic in_list;
  logic gap_allowed;

  a_no_bubble :
  assert property (@(posedge clk) disable iff (!rst_n) in_list && !op.valid |-> gap_allowed)
  else $error("tb_seq: idle cycle inside a pair list where no pause or hold was expected");

  // ==========================================================================
  // Register shadow
  // ==========================================================================

  logic [31:0] prog_shadow[MAX_ELEMENTS];
  logic [31:0] pair_shadow[MAX_PAIRS];

  function automatic void fail(string text);
    errors++;
    $error("tb_seq: %s", text);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  task automatic reset_dut();
    prog_we         = 1'b0;
    prog_index      = '0;
    prog_wdata      = '0;
    pair_we         = 1'b0;
    pair_index      = '0;
    pair_wdata      = '0;
    prog_len        = '0;
    prog_len_we     = 1'b0;
    pair_count      = 5'd1;
    commit          = 1'b0;
    collar_start    = 1'b0;
    collar          = '0;
    scramble_en     = 1'b1;
    hold            = 1'b0;
    abort           = 1'b0;
    transparent     = 1'b0;
    read_copies_m1  = '0;
    restart         = 1'b0;
    restart_element = '0;
    restart_sweep   = '0;
    in_list         = 1'b0;
    gap_allowed     = 1'b0;
    rst_n           = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    foreach (prog_shadow[e]) prog_shadow[e] = '0;
    foreach (pair_shadow[p]) pair_shadow[p] = '0;
    pair_shadow[0] = 32'(ALG_MATS_PLUS);
  endtask

  // Register block behavior: write only when the word is legal
  task automatic write_prog(int unsigned index, logic [31:0] word, bit expect_ok);
    prog_index = 4'(index);
    prog_wdata = word;
    #1;
    if (prog_word_ok !== expect_ok) begin
      fail($sformatf("PROG word %08h legal=%0b, expected %0b", word, prog_word_ok, expect_ok));
    end
    prog_we = prog_word_ok;
    @(negedge clk);
    prog_we = 1'b0;
    if (prog_word_ok) prog_shadow[index] = word;
  endtask

  task automatic write_pair(int unsigned index, logic [31:0] word, bit expect_ok);
    pair_index = 4'(index);
    pair_wdata = word;
    #1;
    if (pair_word_ok !== expect_ok) begin
      fail($sformatf("PAIR word %08h legal=%0b, expected %0b", word, pair_word_ok, expect_ok));
    end
    pair_we = pair_word_ok;
    @(negedge clk);
    pair_we = 1'b0;
    if (pair_word_ok) pair_shadow[index] = word;
  endtask

  task automatic write_prog_len(int unsigned length);
    prog_len    = 5'(length);
    prog_len_we = 1'b1;
    @(negedge clk);
    prog_len_we = 1'b0;
  endtask

  task automatic load_program(seq_program generator);
    for (int e = 0; e < int'(generator.length); e++) write_prog(e, generator.words[e], 1'b1);
    write_prog_len(generator.length);
  endtask

  task automatic run_commit(sno_prog_state_e expect_state, sno_reject_e expect_reason);
    int unsigned waited;
    commit = 1'b1;
    #1;
    if (!commit_busy) fail("commit_busy low in the cycle of the commit pulse");
    @(negedge clk);
    commit = 1'b0;
    waited = 1;
    while (commit_busy) begin
      @(negedge clk);
      waited++;
      if (waited > COMMIT_LIMIT) begin
        fail($sformatf("commit still busy after %0d cycles", waited));
        break;
      end
    end
    if (prog_state !== expect_state || reject !== expect_reason) begin
      fail($sformatf(
           "commit gave %s/%s, expected %s/%s",
           prog_state.name(),
           reject.name(),
           expect_state.name(),
           expect_reason.name()
           ));
    end
  endtask

  // ==========================================================================
  // Collar run against the reference
  // ==========================================================================

  seq_reference reference = new();

  // Features seen, so a random test that missed one fails
  int unsigned  cover_pair_write;
  int unsigned  cover_pause;
  int unsigned  cover_hold;
  int unsigned  cover_repeat;
  int unsigned  cover_col_fast;
  int unsigned  cover_down;
  int unsigned  cover_interact_na;
  int unsigned  cover_main_b;

  // Operations of the last run, kept when capture is set
  bit           capture;
  sno_seq_op_t  captured_op       [$];
  int unsigned  captured_sweep    [$];

  // hold_rate: one cycle in hold_rate gets hold, 0 for none
  task automatic run_collar(int unsigned local_index, bit scramble, int unsigned hold_rate,
                            output int unsigned ops_seen);
    seq_geometry geometry;
    seq_item_t   item;
    int unsigned position;
    int unsigned first_cycle;
    bit          hold_before;
    string       text;
    geometry = new(CFG.collar[collar_index(IDX, local_index, CFG)]);
    reference.build(geometry, scramble, pair_shadow, int'(pair_count), prog_shadow, int'(prog_len));
    ops_seen = 0;
    captured_op.delete();
    captured_sweep.delete();
    if (reference.interact_na) cover_interact_na++;

    collar       = COLLAR_W'(local_index);
    scramble_en  = scramble;
    collar_start = 1'b1;
    @(negedge clk);
    collar_start = 1'b0;

    // Start latency
    first_cycle  = 1;
    while (!op.valid && !done && first_cycle <= START_LATENCY + 2) begin
      if (!busy && !done) fail("busy low between start and the first operation");
      @(negedge clk);
      first_cycle++;
    end
    if (reference.items.size() != 0 && first_cycle != START_LATENCY) begin
      fail($sformatf(
           "first operation %0d cycles after start, expected %0d", first_cycle, START_LATENCY));
    end

    // Item by item
    position    = 0;
    hold_before = 1'b0;
    in_list     = reference.items.size() != 0;
    while (position < reference.items.size()) begin
      if (hold_before) begin
        gap_allowed = 1'b1;
        if (op.valid)
          fail($sformatf("operation issued in the cycle after hold (item %0d)", position));
        item = reference.items[position];
        cover_hold++;
        if (!item.gap && (resume_pair !== item.op.pair || resume_element !== item.op.element ||
                          resume_repeat !== REPEAT_W'(item.repeat_index) ||
                          resume_op !== item.op.op || resume_sweep !== ADDR_W'(item.sweep))) begin
          fail($sformatf(
               "resume point %0d/%0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d/%0d",
               resume_pair,
               resume_element,
               resume_repeat,
               resume_op,
               resume_sweep,
               item.op.pair,
               item.op.element,
               item.repeat_index,
               item.op.op,
               item.sweep
               ));
        end
      end else begin
        item        = reference.items[position];
        gap_allowed = item.gap;
        position++;
        if (item.gap) begin
          cover_pause++;
          if (op.valid)
            fail($sformatf("operation issued in a pause cycle (item %0d)", position - 1));
        end else begin
          if (op.pair_en) cover_pair_write++;
          if (item.repeat_index != 0) cover_repeat++;
          if (op.main_b) cover_main_b++;
          if (pair_shadow[op.pair][12]) cover_col_fast++;
          if (position > 1 && !reference.items[position-2].gap &&
              reference.items[position-2].op.element == item.op.element &&
              reference.items[position-2].sweep == item.sweep + 1) begin
            cover_down++;
          end
          if (capture) begin
            captured_op.push_back(op);
            captured_sweep.push_back(op_sweep);
          end
          text = op_mismatch(op, item.op);
          if (op_sweep !== ADDR_W'(item.sweep)) text = {text, " sweep"};
          if (text != "") begin
            fail($sformatf(
                 "item %0d pair %0d element %0d op %0d sweep %0d: mismatch in%s (seen we %0b addr %0d row %0d col %0d pair_en %0b pair_addr %0d desc %h/%h, expected we %0b addr %0d row %0d col %0d pair_en %0b pair_addr %0d desc %h/%h)",
                 position - 1,
                 item.op.pair,
                 item.op.element,
                 item.op.op,
                 item.sweep,
                 text,
                 op.we,
                 op.addr,
                 op.row,
                 op.col,
                 op.pair_en,
                 op.pair_addr,
                 op.desc,
                 op.pair_desc,
                 item.op.we,
                 item.op.addr,
                 item.op.row,
                 item.op.col,
                 item.op.pair_en,
                 item.op.pair_addr,
                 item.op.desc,
                 item.op.pair_desc
                 ));
            if (errors > 10) $fatal(1, "FAIL tb_seq: too many mismatches");
          end
          ops_seen++;
        end
      end
      hold_before = 1'b0;
      if (hold_rate != 0 && position < reference.items.size()) begin
        hold_before = $urandom_range(0, hold_rate - 1) == 0;
      end
      hold = hold_before;
      @(negedge clk);
    end
    hold        = 1'b0;
    in_list     = 1'b0;
    gap_allowed = 1'b0;

    // Completion
    if (op.valid) fail("operation issued after the last one");
    if (!done) fail("done low in the cycle after the last operation");
    if (busy) fail("busy high after the last operation");
    if (pair_na !== reference.pair_na)
      fail($sformatf("pair_na %0b, expected %0b", pair_na, reference.pair_na));
    if (interact_na !== reference.interact_na) begin
      fail($sformatf("interact_na %0b, expected %0b", interact_na, reference.interact_na));
    end
    repeat (2) begin
      @(negedge clk);
      if (op.valid || !done) fail("done not held or operation issued after done");
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  function automatic logic [31:0] pair_word(int unsigned alg, int unsigned bg, int unsigned k,
                                            bit col_fast, bit main_b);
    return 32'(alg) | (32'(bg) << 4) | (32'(k) << 8) | (32'(col_fast) << 12) | (32'(main_b) << 13);
  endfunction

  task automatic check_captured(int unsigned index, int unsigned element, int unsigned op_index,
                                int unsigned sweep, int unsigned row, int unsigned col,
                                int unsigned addr);
    sno_seq_op_t seen;
    seen = captured_op[index];
    if (seen.element != ELEM_W'(element) || seen.op != OPIDX_W'(op_index) ||
        captured_sweep[index] != ADDR_W'(sweep) || seen.row != ROW_W'(row) ||
        seen.col != COL_W'(col) || seen.addr != ADDR_W'(addr)) begin
      fail($sformatf(
           "operation %0d: element %0d op %0d sweep %0d row %0d col %0d addr %0d, expected %0d %0d %0d %0d %0d %0d",
           index,
           seen.element,
           seen.op,
           captured_sweep[index],
           seen.row,
           seen.col,
           seen.addr,
           element,
           op_index,
           sweep,
           row,
           col,
           addr
           ));
    end
  endtask

  // Built-in algorithms on several geometries; the op count of one pair is cost x depth.
  task automatic test_builtin();
    int unsigned collars[$] = '{0, 1, 4, 3, 5, 8, 15, 11};
    int unsigned seen;
    int unsigned depth;
    int unsigned bg;
    for (int alg = 1; alg <= 4; alg++) begin
      foreach (collars[n]) begin
        bg = $urandom_range(0, 5);
        write_pair(0, pair_word(alg, bg, $urandom_range(0, 8), $urandom_range(0, 1), 1'b0), 1'b1);
        pair_count = 5'd1;
        run_collar(collars[n], $urandom_range(0, 3) != 0, 0, seen);
        depth = int'(CFG.collar[collar_index(IDX, collars[n], CFG)].depth);
        if (seen != builtin_cost(alg) * depth) begin
          fail($sformatf(
               "alg %0d collar %0d: %0d operations, expected %0d",
               alg,
               collars[n],
               seen,
               builtin_cost(
                   alg
               ) * depth
               ));
        end
      end
    end

    // The 1,536-word collar in every order, with scrambling on and off
    for (int order = 0; order < 2; order++) begin
      for (int scramble = 0; scramble < 2; scramble++) begin
        write_pair(0, pair_word(2, 1, 0, 1'(order), 1'b0), 1'b1);
        run_collar(0, 1'(scramble), 0, seen);
        if (seen != 10 * 1536) fail($sformatf("March C- on collar 0: %0d operations", seen));
      end
    end
    // Direction change on the 1,536-word collar (rows 384, mux 4), worked by
    // hand from the sweep table: index 1535 is row 383, position 3.
    write_pair(0, pair_word(1, 0, 0, 1'b0, 1'b0), 1'b1);
    capture = 1'b1;
    run_collar(0, 1'b0, 0, seen);
    capture = 1'b0;
    if (captured_op.size() != 5 * 1536) fail("MATS+ capture on collar 0 has the wrong length");
    else begin
      check_captured(4607, 1, 1, 1535, 383, 3, 1535);
      check_captured(4608, 2, 0, 1535, 383, 3, 1535);
      check_captured(4610, 2, 0, 1534, 382, 3, 382 * 4 + 3);
      check_captured(4608 + 2 * 384, 2, 0, 1535 - 384, 383, 2, 383 * 4 + 2);
      check_captured(5 * 1536 - 1, 2, 1, 0, 0, 0, 0);
      if (!captured_op[5*1536-1].last) fail("last not set on the final MATS+ operation");
    end
    $display("tb_seq: built-in algorithms done, %0d errors", errors);
  endtask

  // Pair lists: every background, intra-word k, orders, main port B on every port type
  task automatic test_pairs();
    int unsigned seen;
    int unsigned collars[$] = '{6, 2, 14, 13, 12, 9};
    for (int trial = 0; trial < 6; trial++) begin
      pair_count = 5'(2 + $urandom_range(0, 3));
      for (int p = 0; p < int'(pair_count); p++) begin
        write_pair(p, pair_word(
                   $urandom_range(
                       1, 3
                   ),
                   $urandom_range(
                       0, 5
                   ),
                   $urandom_range(
                       0, 8
                   ),
                   $urandom_range(
                       0, 1
                   ),
                   $urandom_range(
                       0, 2) == 0
                   ), 1'b1);
      end
      run_collar(collars[trial], $urandom_range(0, 1), 0, seen);
    end

    // Every pair main port B on a single-port collar
    pair_count = 5'd2;
    write_pair(0, pair_word(1, 0, 0, 1'b0, 1'b1), 1'b1);
    write_pair(1, pair_word(2, 1, 0, 1'b0, 1'b1), 1'b1);
    run_collar(6, 1'b1, 0, seen);
    if (seen != 0 || !pair_na) fail("pairs on port B of a single-port collar were not skipped");
    $display("tb_seq: pair lists done, %0d errors", errors);
  endtask

  // User programs with repeat, pause and interaction on SP, 2P and DP collars
  task automatic test_user(int unsigned trials, int unsigned hold_rate);
    seq_program generator;
    int unsigned seen;
    int unsigned collars[$] = '{6, 15, 8, 13, 10, 14, 9, 5, 3, 2};
    int unsigned local_index;
    generator = new();
    for (int trial = 0; trial < int'(trials); trial++) begin
      generator.randomize_program(6, 1'b1);
      load_program(generator);
      run_commit(PROG_COMMITTED, REJECT_NONE);
      pair_count = 5'(1 + $urandom_range(0, 2));
      for (int p = 0; p < int'(pair_count); p++) begin
        write_pair(p, pair_word(
                   $urandom_range(
                       0, 2
                   ) == 0 ? $urandom_range(
                       1, 2
                   ) : 0,
                   $urandom_range(
                       0, 5
                   ),
                   $urandom_range(
                       0, 8
                   ),
                   $urandom_range(
                       0, 1
                   ),
                   $urandom_range(
                       0, 3) == 0
                   ), 1'b1);
      end
      if (!needs_program && (pair_shadow[0][2:0] == 0)) fail("needs_program low with a user pair");
      local_index = collars[$urandom_range(0, collars.size()-1)];
      run_collar(local_index, $urandom_range(0, 1), hold_rate, seen);
    end
    $display("tb_seq: user programs done, %0d errors", errors);
  endtask

  // Pause, repeat and interaction in one program, held often
  task automatic hold_program(int unsigned local_index);
    seq_program  generator;
    int unsigned seen;
    generator = new();
    generator.words[0] = generator.march_word(2, 1'b0, 1, '{2});
    generator.words[1] = generator.pause_word(5);
    generator.words[2] = generator.march_word(1, 1'b1, 3, '{0, 3, 1, 2});
    generator.words[3] = generator.pause_word(1);
    generator.words[4] = generator.pause_word(2);
    generator.words[5] = generator.march_word(0, 1'b1, 1, '{0, 3, 1});
    generator.length = 6;
    load_program(generator);
    run_commit(PROG_COMMITTED, REJECT_NONE);
    pair_count = 5'd2;
    write_pair(0, pair_word(0, 1, 0, 1'b1, 1'b0), 1'b1);
    write_pair(1, pair_word(0, 5, 3, 1'b0, 1'b1), 1'b1);
    run_collar(local_index, 1'b1, 5, seen);
  endtask

  // Hold in the middle of elements, including pauses and repeats
  task automatic test_hold();
    int unsigned seen;
    write_pair(0, pair_word(3, 1, 0, 1'b0, 1'b0), 1'b1);
    pair_count = 5'd1;
    run_collar(3, 1'b1, 17, seen);
    if (seen != 22 * 256) fail($sformatf("March SS with hold: %0d operations", seen));
    write_pair(0, pair_word(2, 2, 0, 1'b1, 1'b0), 1'b1);
    run_collar(15, 1'b1, 3, seen);
    hold_program(13);
    hold_program(6);
    hold_program(5);
    test_user(6, 9);
    $display("tb_seq: hold and resume done, %0d errors", errors);
  endtask

  // Abort in the middle of a run, then a clean run
  task automatic test_abort();
    int unsigned seen;
    write_pair(0, pair_word(2, 0, 0, 1'b0, 1'b0), 1'b1);
    pair_count   = 5'd1;
    collar       = 4'd2;
    collar_start = 1'b1;
    @(negedge clk);
    collar_start = 1'b0;
    repeat (100) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    repeat (3) begin
      if (op.valid || done || busy) fail("operation, done or busy after abort");
      @(negedge clk);
    end
    run_collar(2, 1'b1, 0, seen);
    $display("tb_seq: abort done, %0d errors", errors);
  endtask

  // ==========================================================================
  // Diagnosis: repeat reads, stop at a group boundary, restart
  // ==========================================================================

  typedef struct {
    sno_seq_op_t op;
    int unsigned sweep;
    int unsigned repeat_index;
    bit          check;
    bit          bira;
    bit          first;
    bit          last;
  } diag_entry_t;

  int unsigned cover_group_hold;
  int unsigned cover_quiet;
  int unsigned cover_restart;
  int unsigned cover_bira_quiet;

  // Each read of the reference goes out `reads` times back to back.
  function automatic void expand_reads(int unsigned reads, ref diag_entry_t stream[$]);
    diag_entry_t entry;
    int unsigned copies;
    stream.delete();
    foreach (reference.items[n]) begin
      if (reference.items[n].gap) continue;
      copies = reference.items[n].op.we ? 1 : (reads < 2 ? 1 : reads);
      for (int unsigned copy = 0; copy < copies; copy++) begin
        entry.op           = reference.items[n].op;
        entry.op.last      = reference.items[n].op.last && copy == copies - 1;
        entry.sweep        = reference.items[n].sweep;
        entry.repeat_index = reference.items[n].repeat_index;
        entry.check        = 1'b1;
        entry.bira         = 1'b1;
        entry.first        = copy == 0;
        entry.last         = copy == copies - 1;
        stream.push_back(entry);
      end
    end
  endfunction

  // A restart at position `position` replays the pair of that position from
  // its first operation, quiet up to the target, which is the first operation
  // of a random address in that pair. BIRA input stays off up to the later of
  // the target and the resume point, which is `position`. Every other restart
  // takes a target at or before the resume point where the pair has one.
  function automatic void plan_restart(ref diag_entry_t stream[$], input int unsigned position);
    diag_entry_t replay[$];
    int unsigned pair;
    int unsigned pair_start;
    int unsigned pair_end;
    int unsigned targets[$];
    int unsigned target;
    pair       = stream[position].op.pair;
    pair_start = position;
    while (pair_start > 0 && stream[pair_start-1].op.pair == pair) pair_start--;
    pair_end = position;
    while (pair_end + 1 < stream.size() && stream[pair_end+1].op.pair == pair) pair_end++;
    for (int unsigned n = pair_start; n <= pair_end; n++) begin
      if (stream[n].op.op == 0 && stream[n].repeat_index == 0 && stream[n].first)
        targets.push_back(n);
    end
    target = targets[$urandom_range(0, targets.size()-1)];
    if (cover_restart % 2 == 1 && targets[0] <= position) begin
      do target = targets[$urandom_range(0, targets.size()-1)]; while (target > position);
    end
    restart_element = stream[target].op.element;
    restart_sweep = ADDR_W'(stream[target].sweep);
    for (int unsigned n = pair_start; n < stream.size(); n++) begin
      replay.push_back(stream[n]);
      if (n < target) begin
        replay[$].check   = 1'b0;
        replay[$].op.last = 1'b0;
      end
      replay[$].bira = n >= target && n >= position;
    end
    while (stream.size() > position) void'(stream.pop_back());
    foreach (replay[n]) stream.push_back(replay[n]);
  endfunction

  task automatic run_diag(int unsigned local_index, bit scramble, int unsigned reads,
                          int unsigned hold_rate, int restart_after);
    seq_geometry geometry;
    diag_entry_t stream       [$];
    diag_entry_t next;
    int unsigned position;
    int unsigned hold_left;
    bit          hold_applied;
    bit          restarting;
    bit          restarted;
    bit          mid_group;
    int unsigned waited;
    geometry = new(CFG.collar[collar_index(IDX, local_index, CFG)]);
    reference.build(geometry, scramble, pair_shadow, int'(pair_count), prog_shadow, int'(prog_len));
    expand_reads(reads, stream);
    read_copies_m1 = 2'(reads < 2 ? 0 : reads - 1);

    collar         = COLLAR_W'(local_index);
    scramble_en    = scramble;
    collar_start   = 1'b1;
    @(negedge clk);
    collar_start = 1'b0;

    position     = 0;
    hold_left    = 0;
    hold_applied = 1'b0;
    restarting   = 1'b0;
    restarted    = restart_after < 0;
    mid_group    = 1'b0;
    waited       = 0;
    while (position < stream.size() && waited < 2 * stream.size() + 10000) begin
      waited++;
      if (op.valid) begin
        next = stream[position];
        if (hold_applied && op_first)
          fail($sformatf("new group issued under hold at %0d", position));
        if (op_mismatch(
                op, next.op
            ) != "" || op_sweep !== ADDR_W'(next.sweep) || op_check !== next.check ||
                op_bira !== next.bira || op_first !== next.first || op_last !== next.last) begin
          fail($sformatf(
               "diag op %0d: pair %0d element %0d op %0d sweep %0d check %b bira %b first %b last %b, expected %0d %0d %0d %0d %b %b %b %b (%s)",
               position,
               op.pair,
               op.element,
               op.op,
               op_sweep,
               op_check,
               op_bira,
               op_first,
               op_last,
               next.op.pair,
               next.op.element,
               next.op.op,
               next.sweep,
               next.check,
               next.bira,
               next.first,
               next.last,
               op_mismatch(
                   op, next.op
               )
               ));
          if (errors > 10) $fatal(1, "FAIL tb_seq: too many mismatches");
        end
        if (!op_check) cover_quiet++;
        if (op_check && !op_bira) cover_bira_quiet++;
        mid_group = !op_last;
        position++;
      end else if (hold_applied && position < stream.size()) begin
        // Parked: the resume point is the next operation, or a pause before it
        next = stream[position];
        if (!next.first) fail($sformatf("parked inside a group at %0d", position));
        if (resume_pair !== next.op.pair ||
            (resume_element == next.op.element &&
             (resume_repeat !== REPEAT_W'(next.repeat_index) || resume_op !== next.op.op ||
              resume_sweep !== ADDR_W'(next.sweep))) || resume_element > next.op.element)
          fail($sformatf(
               "resume point %0d/%0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d/%0d",
               resume_pair,
               resume_element,
               resume_repeat,
               resume_op,
               resume_sweep,
               next.op.pair,
               next.op.element,
               next.repeat_index,
               next.op.op,
               next.sweep
               ));
        if (restarting) begin
          restarting = 1'b0;
          restarted  = 1'b1;
          plan_restart(stream, position);
          cover_restart++;
          restart = 1'b1;
          @(negedge clk);
          restart   = 1'b0;
          hold_left = 0;
        end
      end

      // Next hold
      if (restart != 1'b0) fail("restart left high");
      if (hold_left != 0) begin
        hold_left--;
      end else if (!restarted && int'(position) >= restart_after) begin
        restarting = 1'b1;
        hold_left  = 3;
      end else if (hold_rate != 0 && $urandom_range(0, hold_rate - 1) == 0) begin
        hold_left = $urandom_range(1, 4);
      end
      hold = hold_left != 0 || restarting;
      if (hold && mid_group) cover_group_hold++;
      hold_applied = hold;
      @(negedge clk);
    end
    hold = 1'b0;
    @(negedge clk);
    if (position != stream.size())
      fail($sformatf("diag run ended after %0d of %0d ops", position, stream.size()));
    if (op.valid) fail("operation issued after the last one");
    if (!done) fail("done low after the last operation");
    read_copies_m1 = '0;
  endtask

  // Abort in the middle of a group finishes the group first
  task automatic diag_abort();
    int unsigned extra;
    write_pair(0, pair_word(2, 0, 0, 1'b0, 1'b0), 1'b1);
    pair_count     = 5'd1;
    read_copies_m1 = 2'd2;
    collar         = 4'd2;
    collar_start   = 1'b1;
    @(negedge clk);
    collar_start = 1'b0;
    repeat (300) @(negedge clk);
    while (!(op.valid && !op.we && op_first)) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    extra = 0;
    while (op.valid) begin
      if (op_first) fail("new group issued after abort");
      extra++;
      @(negedge clk);
    end
    if (extra != 2) fail($sformatf("abort let %0d reads of the group out, expected 2", extra));
    repeat (3) begin
      if (op.valid || done || busy) fail("operation, done or busy after abort");
      @(negedge clk);
    end
    read_copies_m1 = '0;
  endtask

  task automatic test_diag();
    // Repeat reads with holds, built-ins
    pair_count = 5'd1;
    write_pair(0, pair_word(2, 1, 0, 1'b0, 1'b0), 1'b1);
    run_diag(3, 1'b1, 3, 6, -1);
    write_pair(0, pair_word(3, 0, 0, 1'b1, 1'b0), 1'b1);
    run_diag(5, 1'b0, 2, 9, -1);
    // Restart from a stop, with and without repeat reads
    write_pair(0, pair_word(2, 2, 0, 1'b0, 1'b0), 1'b1);
    run_diag(0, 1'b1, 0, 0, 1700);
    run_diag(4, 1'b1, 4, 11, 900);
    // Bit-write-enable test with repeat reads and a restart
    write_pair(0, pair_word(4, 3, 0, 1'b0, 1'b0), 1'b1);
    run_diag(2, 1'b0, 2, 7, 700);
    // User program with pauses and element repeats over two pairs
    hold_diag_program();
    run_diag(13, 1'b1, 3, 5, 2500);
    run_diag(6, 1'b0, 2, 8, 400);
    run_diag(5, 1'b1, 4, 0, -1);
    diag_abort();
    if (cover_group_hold == 0 || cover_quiet == 0 || cover_restart < 4 || cover_bira_quiet == 0)
      fail($sformatf(
           "diag missed holds inside groups (%0d), quiet reads (%0d), restarts (%0d) or checked ops kept from BIRA (%0d)",
           cover_group_hold,
           cover_quiet,
           cover_restart,
           cover_bira_quiet
           ));
    $display(
        "tb_seq: diag done, %0d holds inside groups, %0d quiet ops, %0d checked ops kept from BIRA, %0d restarts, %0d errors",
        cover_group_hold, cover_quiet, cover_bira_quiet, cover_restart, errors);
  endtask

  task automatic hold_diag_program();
    seq_program generator;
    generator = new();
    generator.words[0] = generator.march_word(2, 1'b0, 1, '{2});
    generator.words[1] = generator.pause_word(5);
    generator.words[2] = generator.march_word(1, 1'b1, 3, '{0, 3, 1, 2});
    generator.words[3] = generator.pause_word(2);
    generator.words[4] = generator.march_word(0, 1'b0, 2, '{0, 3, 1, 2});
    generator.length = 5;
    load_program(generator);
    run_commit(PROG_COMMITTED, REJECT_NONE);
    pair_count = 5'd2;
    write_pair(0, pair_word(0, 1, 0, 1'b1, 1'b0), 1'b1);
    write_pair(1, pair_word(0, 5, 3, 1'b0, 1'b1), 1'b1);
  endtask

  // Loader: legality, commit reasons and state changes
  task automatic test_loader();
    seq_program generator;
    logic [31:0] word;
    logic [31:0] legal_march;
    logic [31:0] legal_pause;
    int unsigned waited;
    generator   = new();
    legal_march = generator.march_word(0, 1'b0, 1, '{2});
    legal_pause = generator.pause_word(10);

    // Reset values
    for (int p = 0; p < int'(MAX_PAIRS); p++) begin
      pair_index = 4'(p);
      #1;
      if (pair_rdata !== (p == 0 ? 32'h1 : 32'h0))
        fail($sformatf("PAIR[%0d] reset %08h", p, pair_rdata));
    end
    for (int e = 0; e < int'(MAX_ELEMENTS); e++) begin
      prog_index = 4'(e);
      #1;
      if (prog_rdata !== '0) fail($sformatf("PROG[%0d] reset %08h", e, prog_rdata));
    end
    if (prog_state !== PROG_EMPTY || reject !== REJECT_NONE) fail("generator state after reset");
    if (needs_program) fail("needs_program after reset");

    // Reserved element encodings
    write_prog(0, legal_march, 1'b1);
    write_prog(0, legal_march & 32'h3FFF_FFFF, 1'b0);
    write_prog(0, legal_march | 32'hC000_0000, 1'b0);
    write_prog(0, legal_march | 32'h3000_0000, 1'b0);
    for (int b = 16; b < 20; b++) write_prog(0, legal_march | (32'h1 << b), 1'b0);
    write_prog(0, legal_pause, 1'b1);
    for (int b = 24; b < 30; b++) write_prog(0, legal_pause | (32'h1 << b), 1'b0);
    write_prog(1, legal_march | 32'h2000_0000 | 32'h0800_0000 | 32'h07F0_FFFF, 1'b1);
    prog_index = 4'd0;
    #1;
    if (prog_rdata !== legal_pause) fail("an illegal PROG word changed the store");

    // The store refuses an illegal word even when the write strobe is high.
    prog_index = 4'd0;
    prog_wdata = 32'h0;
    prog_we    = 1'b1;
    @(negedge clk);
    prog_we = 1'b0;
    #1;
    if (prog_rdata !== legal_pause) fail("the store took an illegal word");

    // Reserved pair encodings
    for (int alg = 0; alg < 8; alg++) write_pair(1, pair_word(alg, 0, 0, 0, 0), alg <= 5);
    for (int bg = 0; bg < 8; bg++) write_pair(1, pair_word(1, bg, 0, 0, 0), bg <= 5);
    for (int k = 0; k < 16; k++) write_pair(1, pair_word(1, 5, k, 0, 0), k <= 8);
    write_pair(1, pair_word(1, 0, 0, 1, 1), 1'b1);
    write_pair(1, 32'h8, 1'b0);
    write_pair(1, 32'h80, 1'b0);
    for (int b = 14; b < 32; b++) write_pair(1, 32'h1 | (32'h1 << b), 1'b0);

    // LENGTH comes first
    write_prog(0, 32'h8000_0000, 1'b1);
    write_prog_len(0);
    run_commit(PROG_REJECTED, REJECT_LENGTH);
    for (int length = 17; length < 32; length += 7) begin
      write_prog_len(length);
      run_commit(PROG_REJECTED, REJECT_LENGTH);
    end

    // FIRST: a pause, a read first
    write_prog_len(1);
    run_commit(PROG_REJECTED, REJECT_FIRST);
    write_prog(0, generator.march_word(0, 1'b0, 1, '{0, 2}), 1'b1);
    run_commit(PROG_REJECTED, REJECT_FIRST);

    // READ_VALUE within a pass, across elements, and only on the second pass
    write_prog(0, generator.march_word(0, 1'b0, 1, '{2, 1}), 1'b1);
    run_commit(PROG_REJECTED, REJECT_READ_VALUE);
    write_prog(0, generator.march_word(0, 1'b0, 1, '{3}), 1'b1);
    write_prog(1, legal_pause, 1'b1);
    write_prog(2, generator.march_word(1, 1'b0, 1, '{0, 2}), 1'b1);
    write_prog_len(3);
    run_commit(PROG_REJECTED, REJECT_READ_VALUE);
    write_prog(0, generator.march_word(0, 1'b0, 1, '{2}), 1'b1);
    write_prog(1, generator.march_word(0, 1'b0, 2, '{0, 3}), 1'b1);
    write_prog_len(2);
    run_commit(PROG_REJECTED, REJECT_READ_VALUE);
    write_prog(1, generator.march_word(0, 1'b0, 1, '{0, 3}), 1'b1);
    run_commit(PROG_COMMITTED, REJECT_NONE);
    write_prog_len(1);
    write_prog(0, generator.march_word(0, 1'b0, 16, '{2, 0, 3, 1}), 1'b1);
    if (prog_state !== PROG_EMPTY) fail("PROG write did not make the generator EMPTY");
    run_commit(PROG_COMMITTED, REJECT_NONE);

    // A reserved word left from reset inside the generator
    reset_dut();
    write_prog(0, legal_march, 1'b1);
    write_prog_len(2);
    run_commit(PROG_REJECTED, REJECT_WORD);

    // Random programs, legal and with one read flipped
    for (int trial = 0; trial < 40; trial++) begin
      generator.randomize_program(16, 1'b1);
      load_program(generator);
      if (prog_state !== PROG_EMPTY) fail("PROG_LEN write did not make the generator EMPTY");
      run_commit(PROG_COMMITTED, REJECT_NONE);
      for (int attempt = 0; attempt < 20; attempt++) begin
        int unsigned e;
        int unsigned k;
        e    = $urandom_range(0, generator.length - 1);
        word = generator.words[e];
        if (word[31:30] != 2'd1) continue;
        k = $urandom_range(0, int'(word[22:20]));
        if (word[2*k+1]) continue;
        word[2*k] = !word[2*k];
        generator.words[e] = word;
        write_prog(e, word, 1'b1);
        if (read_value_ok(generator.words, generator.length))
          run_commit(PROG_COMMITTED, REJECT_NONE);
        else run_commit(PROG_REJECTED, REJECT_READ_VALUE);
        break;
      end
    end

    // PROG_LEN write during a commit abandons it.
    generator.randomize_program(16, 1'b0);
    load_program(generator);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    write_prog_len(generator.length);
    waited = 0;
    while (commit_busy && waited < 4) begin
      @(negedge clk);
      waited++;
    end
    if (commit_busy || prog_state !== PROG_EMPTY) fail("PROG_LEN write did not cancel the commit");

    // needs_program follows the pairs in use
    pair_count = 5'd2;
    write_pair(0, pair_word(1, 0, 0, 0, 0), 1'b1);
    write_pair(1, pair_word(2, 0, 0, 0, 0), 1'b1);
    write_pair(2, pair_word(0, 0, 0, 0, 0), 1'b1);
    #1;
    if (needs_program) fail("needs_program with no user pair in use");
    pair_count = 5'd3;
    #1;
    if (!needs_program) fail("needs_program low with pair 2 a user generator");
    $display("tb_seq: loader done, %0d errors", errors);
  endtask

  // Background expander against the table
  function automatic logic expected_bit(sno_desc_t desc, int unsigned width, bit mirror,
                                        int unsigned mux, int unsigned position, int unsigned row,
                                        int unsigned b);
    int unsigned column;
    bit          p;
    bit          q;
    bit          value;
    if (b >= width) return 1'b0;
    column = b * mux + position;
    if (mirror && desc.mirror_en && b < width / 2) column = b * mux + (mux - 1 - position);
    p = column % 2;
    q = row % 2;
    case (int'(desc.bg))
      0: value = 0;
      1: value = q ^ p;
      2: value = !(q ^ p);
      3: value = q;
      4: value = p;
      5: value = desc.intra_k == 0 ? 1'b0 : 1'((b >> (desc.intra_k - 1)) & 1);
      default: value = 0;
    endcase
    return value ^ desc.invert;
  endfunction

  function automatic logic expected_mask_bit(sno_desc_t desc, int unsigned width, int unsigned b);
    if (b >= width) return 1'b0;
    case (int'(desc.wmask))
      1: return b % 2 == 0;
      2: return b % 2 == 1;
      default: return 1'b1;
    endcase
  endfunction

  task automatic test_bg();
    int unsigned widths   [$] = '{8, 9, 64, 144};
    int unsigned muxes    [$] = '{4, 8, 16};
    int unsigned mux;
    int unsigned position;
    int unsigned row;
    int unsigned checked;
    logic        expected;
    logic        expected_mask;
    logic        expected_read;
    checked = 0;
    foreach (widths[w]) begin
      for (int mirror = 0; mirror < 2; mirror++) begin
        for (int bg = 0; bg < 8; bg++) begin
          for (int k = 0; k <= int'(INTRA_MAX); k++) begin
            if (bg != 5 && k > 0) break;
            for (int trial = 0; trial < 24; trial++) begin
              mux                = muxes[$urandom_range(0, 2)];
              position           = $urandom_range(0, mux - 1);
              row                = $urandom_range(0, 4095);
              bg_desc            = '0;
              bg_desc.bg         = sno_bg_e'(bg);
              bg_desc.intra_k    = 4'(k);
              bg_desc.row_parity = row[0];
              bg_desc.col_parity = position[0];
              bg_desc.invert     = trial[0];
              bg_desc.mirror_en  = trial[1];
              bg_desc.wmask      = sno_wmask_e'(trial / 8);
              bg_width           = WIDTH_W'(widths[w]);
              bg_mirror          = 1'(mirror);
              #1;
              for (int b = 0; b < int'(DATA_W); b++) begin
                expected = expected_bit(bg_desc, widths[w], 1'(mirror), mux, position, row, b);
                expected_mask = expected_mask_bit(bg_desc, widths[w], b);
                expected_read = b < widths[w] && (expected ^ (bg_desc.invert && !expected_mask));
                if (bg_mask[b] !== expected_mask || bg_expect[b] !== expected_read) begin
                  fail($sformatf(
                       "background %0d wmask %0d invert %0b width %0d bit %0d: mask %b expect %b, expected %b %b",
                       bg,
                       bg_desc.wmask,
                       bg_desc.invert,
                       widths[w],
                       b,
                       bg_mask[b],
                       bg_expect[b],
                       expected_mask,
                       expected_read
                       ));
                end
                if (bg_data[b] !== expected) begin
                  fail($sformatf(
                       "background %0d k %0d width %0d mirror %0d/%0d bit %0d: %b, expected %b",
                       bg,
                       k,
                       widths[w],
                       mirror,
                       bg_desc.mirror_en,
                       b,
                       bg_data[b],
                       expected
                       ));
                end
              end
              checked++;
            end
          end
        end
      end
    end
    $display("tb_seq: background expander done, %0d words, %0d errors", checked, errors);
  endtask


  // ==========================================================================
  // Transparent passes, aborts and the restore sweep
  // ==========================================================================

  typedef struct {
    int          abort_at;
    int unsigned hold_rate;
    int unsigned hold_lead;
    bit          hold_after;
    int          second_abort;
  } transp_plan_t;

  localparam transp_plan_t PLAN_PLAIN = '{abort_at: -1, hold_rate: 0, hold_lead: 0,
                                          hold_after: 1'b0, second_abort: -1};

  transp_reference tref = new();

  int unsigned cover_spacing_idle;
  int unsigned cover_sweep;
  int unsigned cover_no_sweep;
  int unsigned cover_sweep_hold;
  int unsigned cover_second_abort;
  int unsigned cover_fs_leave;
  int unsigned cover_fs_find;
  int unsigned cover_flat;
  int unsigned cover_finish_ops;

  function automatic int unsigned latency_of(int unsigned local_index);
    return int'(CFG.collar[collar_index(IDX, local_index, CFG)].latency);
  endfunction

  // Runs one collar in a transparent session and checks every cycle against
  // the reference. The sweep flag tells whether an abort led to a sweep.
  task automatic run_transp(int unsigned local_index, bit scramble, transp_plan_t plan,
                            output bit swept);
    seq_geometry     geometry;
    transp_item_t    stream      [$];
    transp_item_t    tail        [$];
    transp_item_t    item;
    int unsigned     latency;
    int unsigned     position;
    int unsigned     first_cycle;
    int unsigned     lead;
    longint unsigned origin_cycle;
    longint unsigned abort_cycle;
    bit              hold_before;
    bit              winding;
    bit              aborted;
    bit              sweep_seen;
    string           text;
    geometry = new(CFG.collar[collar_index(IDX, local_index, CFG)]);
    latency  = latency_of(local_index);
    tref.build(geometry, latency, scramble, pair_shadow, int'(pair_count), prog_shadow,
               int'(prog_len));
    stream = tref.items;
    swept  = 1'b0;
    if (tref.pair_na) cover_flat++;

    transparent  = 1'b1;
    collar       = COLLAR_W'(local_index);
    scramble_en  = scramble;
    collar_start = 1'b1;
    @(negedge clk);
    collar_start = 1'b0;

    // The first pass of a transparent collar loads one cycle later.
    first_cycle  = 1;
    while (!op.valid && !done && first_cycle <= START_LATENCY + 3) begin
      @(negedge clk);
      first_cycle++;
    end
    if (stream.size() != 0 && first_cycle != START_LATENCY + 1) begin
      fail($sformatf(
           "transparent: first operation %0d cycles after start, expected %0d",
           first_cycle,
           START_LATENCY + 1
           ));
    end

    position     = 0;
    lead         = 0;
    origin_cycle = 0;
    abort_cycle  = 0;
    hold_before  = 1'b0;
    winding      = 1'b0;
    aborted      = 1'b0;
    sweep_seen   = 1'b0;
    in_list      = stream.size() != 0;
    while (position < stream.size()) begin
      if (hold_before && !winding) begin
        gap_allowed = 1'b1;
        if (op.valid) fail($sformatf("transparent: operation issued under hold (item %0d)",
                                     position));
      end else begin
        // Spacing idles that a hold has already covered are not seen.
        while (stream[position].spacing && cycles - origin_cycle >= latency + 1) position++;
        item        = stream[position];
        gap_allowed = item.gap;
        position++;
        if (item.gap) begin
          if (op.valid) begin
            fail($sformatf("transparent: operation where an idle cycle was expected (item %0d, spacing %0b, pause %0b)",
                           position - 1, item.spacing, item.pause));
          end
          if (item.spacing) cover_spacing_idle++;
        end else begin
          text = op_mismatch(op, item.op);
          if (op_sweep !== ADDR_W'(item.sweep)) text = {text, " sweep"};
          if (op_check !== 1'b0 || op_bira !== 1'b0) text = {text, " check/bira"};
          if (op_first !== 1'b1 || op_last !== 1'b1) text = {text, " first/last"};
          if (text != "") begin
            fail($sformatf(
                 "transparent item %0d pass %s pair %0d element %0d op %0d sweep %0d: mismatch in%s (seen valid %0b pair %0d element %0d op %0d we %0b addr %0d desc %h pass %s marks %0b%0b last %0b, expected we %0b addr %0d desc %h marks %0b%0b last %0b)",
                 position - 1,
                 item.op.pass.name(),
                 item.op.pair,
                 item.op.element,
                 item.op.op,
                 item.sweep,
                 text,
                 op.valid,
                 op.pair,
                 op.element,
                 op.op,
                 op.we,
                 op.addr,
                 op.desc,
                 op.pass.name(),
                 op.pass_first,
                 op.pass_last,
                 op.last,
                 item.op.we,
                 item.op.addr,
                 item.op.desc,
                 item.op.pass_first,
                 item.op.pass_last,
                 item.op.last
                 ));
            if (errors > 10) $fatal(1, "FAIL tb_seq: too many mismatches");
          end
          if (op.valid && op.we && op.desc.origin && cycles - origin_cycle < latency + 1) begin
            fail($sformatf("transparent: write %0d cycles after its origin read at RL %0d",
                           cycles - origin_cycle, latency));
          end
          if (!item.op.we && item.op.desc.origin) origin_cycle = cycles;
          if (item.op.pass == PASS_RESTORE) begin
            sweep_seen = 1'b1;
            if (!item.op.we && item.op.desc.invert) cover_fs_leave++;
            if (!item.op.we && !item.op.desc.invert) cover_fs_find++;
            if (hold) cover_sweep_hold++;
          end else if (winding) begin
            cover_finish_ops++;
          end
        end
      end
      if (restore !== winding) fail($sformatf("transparent: restore_o %0b, expected %0b (item %0d)",
                                              restore, winding, position));
      if (winding && !busy) fail("transparent: busy low during a restore");

      // Next cycle: holds, then the abort
      abort = 1'b0;
      hold  = 1'b0;
      if (winding && plan.second_abort >= 0 && cycles - abort_cycle == plan.second_abort) begin
        abort = 1'b1;
        cover_second_abort++;
      end
      if (!aborted && plan.abort_at >= 0 && position == plan.abort_at) begin
        if (lead < plan.hold_lead) begin
          hold = 1'b1;
          lead++;
        end else begin
          aborted     = 1'b1;
          abort       = 1'b1;
          hold        = plan.hold_lead != 0 || plan.hold_after;
          abort_cycle = cycles;
          if (tref.abort_items(position, tail)) begin
            winding = 1'b1;
            swept   = 1'b1;
            cover_sweep++;
            while (stream.size() > position) void'(stream.pop_back());
            foreach (tail[n]) stream.push_back(tail[n]);
            #1;
            if (restore !== 1'b1) fail("transparent: restore_o low in the cycle of the abort");
          end else begin
            cover_no_sweep++;
            while (stream.size() > position) void'(stream.pop_back());
          end
        end
      end else if (aborted) begin
        hold = plan.hold_after || (plan.hold_rate != 0 && $urandom_range(0, plan.hold_rate - 1) == 0);
      end else if (plan.hold_rate != 0 && position < stream.size()) begin
        hold = $urandom_range(0, plan.hold_rate - 1) == 0;
      end
      hold_before = hold;
      @(negedge clk);
    end
    abort       = 1'b0;
    hold        = 1'b0;
    in_list     = 1'b0;
    gap_allowed = 1'b0;

    // Completion
    if (op.valid) fail("transparent: operation issued after the last one");
    if (aborted) begin
      repeat (4) begin
        if (op.valid || done || busy || restore)
          fail("transparent: operation, done, busy or restore after an abort");
        @(negedge clk);
      end
      if (winding && !sweep_seen) fail("transparent: no sweep operation was seen");
    end else begin
      if (!done) fail("transparent: done low in the cycle after the last operation");
      if (busy || restore) fail("transparent: busy or restore high after the last operation");
      if (pair_na !== tref.pair_na)
        fail($sformatf("transparent: pair_na %0b, expected %0b", pair_na, tref.pair_na));
      if (interact_na !== 1'b0) fail("transparent: interact_na set");
      @(negedge clk);
    end
    transparent = 1'b0;
  endtask

  // Index of the first item that matches, from a given start
  function automatic int find_item(int unsigned from, sno_pass_e pass, int dir, bit first,
                                   bit pause);
    for (int unsigned n = from; n < tref.items.size(); n++) begin
      if (pause) begin
        if (tref.items[n].pause) return n;
        continue;
      end
      if (tref.items[n].gap || tref.items[n].op.pass != pass) continue;
      if (dir >= 0 && tref.items[n].dir != dir) continue;
      if (tref.items[n].address_first == first && tref.items[n].position > 3) return n;
    end
    return -1;
  endfunction

  // Index of the first operation of a pass, from a given start
  function automatic int pass_start(int unsigned from, sno_pass_e pass);
    for (int unsigned n = from; n < tref.items.size(); n++) begin
      if (!tref.items[n].gap && tref.items[n].op.pass == pass && tref.items[n].op.pass_first)
        return n;
    end
    return -1;
  endfunction

  // Build the reference of the next run, to pick abort points in it
  function automatic void plan_reference(int unsigned local_index, bit scramble);
    seq_geometry geometry;
    geometry = new(CFG.collar[collar_index(IDX, local_index, CFG)]);
    tref.build(geometry, latency_of(local_index), scramble, pair_shadow, int'(pair_count),
               prog_shadow, int'(prog_len));
  endfunction

  // Commit a program and check the rule the reference gives
  task automatic commit_transp(logic [31:0] words[MAX_ELEMENTS], int unsigned length);
    int unsigned rule;
    for (int e = 0; e < int'(length); e++) write_prog(e, words[e], 1'b1);
    write_prog_len(length);
    if (transp_ok !== 1'b0 || transp_rule !== TRULE_NONE)
      fail("transparent result not cleared by a program write");
    run_commit(PROG_COMMITTED, REJECT_NONE);
    rule = form_rule(words, length);
    if (transp_ok !== (rule == 0) || transp_rule !== sno_trule_e'(rule)) begin
      fail($sformatf("transparent rule %0d ok %0b, expected %0d", transp_rule, transp_ok, rule));
    end
  endtask

  // T1 to T6, one program breaking each, and programs that pass all
  task automatic transp_rules();
    seq_program  generator;
    logic [31:0] words[MAX_ELEMENTS];
    int unsigned length;
    int unsigned seen[7];
    generator = new();
    foreach (seen[r]) seen[r] = 0;

    // Each rule broken alone, and a form with a pause after the last read
    for (int rule = 0; rule <= 6; rule++) begin
      foreach (words[e]) words[e] = '0;
      words[0] = generator.march_word(2, 1'b0, 1, '{2});
      words[1] = generator.march_word(0, 1'b0, 1, '{0, 3});
      words[2] = generator.pause_word(3);
      words[3] = generator.march_word(1, 1'b0, 1, '{1, 2});
      words[4] = generator.march_word(2, 1'b0, 1, '{0});
      length   = 5;
      case (rule)
        1: words[0] = generator.march_word(2, 1'b0, 1, '{2, 0});
        2: words[3] = generator.march_word(1, 1'b0, 1, '{3, 1, 2});
        3: words[1] = generator.march_word(0, 1'b1, 1, '{0, 3});
        4: begin
          words[3] = generator.march_word(1, 1'b0, 1, '{1});
          words[4] = generator.march_word(2, 1'b0, 1, '{1});
        end
        5: begin
          words[1] = generator.pause_word(2);
          length   = 2;
        end
        6: begin
          words[4] = generator.march_word(2, 1'b0, 1, '{0, 2});
          words[5] = generator.pause_word(4);
          length   = 6;
        end
        default: begin
          words[5] = generator.pause_word(4);
          length   = 6;
        end
      endcase
      if (form_rule(words, length) != rule)
        fail($sformatf("rule program %0d gives rule %0d in the reference", rule,
                       form_rule(words, length)));
      commit_transp(words, length);
    end

    // First rule broken when several are
    words[0] = generator.march_word(2, 1'b1, 1, '{2});
    words[1] = generator.march_word(0, 1'b0, 1, '{2});
    length   = 2;
    commit_transp(words, length);

    // Random programs, with and without a form
    for (int trial = 0; trial < 60; trial++) begin
      if (trial % 2 == 0) begin
        transp_program(words, length);
      end else begin
        generator.randomize_program(10, trial % 3 == 0);
        words  = generator.words;
        length = generator.length;
      end
      seen[form_rule(words, length)]++;
      commit_transp(words, length);
    end

    // Not committed: both fields are zero
    write_prog_len(length);
    if (transp_ok !== 1'b0 || transp_rule !== TRULE_NONE) fail("transparent result while EMPTY");
    write_prog(0, generator.march_word(0, 1'b0, 1, '{0}), 1'b1);
    run_commit(PROG_REJECTED, REJECT_FIRST);
    if (transp_ok !== 1'b0 || transp_rule !== TRULE_NONE)
      fail("transparent result while REJECTED");
    if (seen[0] == 0) fail("no random program with a transparent form");
    $display("tb_seq: transparent rules done, random rule counts %0d/%0d/%0d/%0d/%0d/%0d/%0d",
             seen[0], seen[1], seen[2], seen[3], seen[4], seen[5], seen[6]);
  endtask

  // Refusal cause for random pair lists, checked the cycle after each write
  task automatic transp_refusals();
    seq_program  generator;
    logic [31:0] words[MAX_ELEMENTS];
    int unsigned length;
    int unsigned expected;
    int unsigned seen[3];
    bit          has_form;
    generator = new();
    foreach (seen[r]) seen[r] = 0;
    for (int trial = 0; trial < 200; trial++) begin
      // A program with a form, one without, and one left uncommitted
      if (trial % 25 == 0) begin
        if (trial % 50 == 0) begin
          transp_program(words, length);
        end else begin
          generator.randomize_program(8, 1'b1);
          words  = generator.words;
          length = generator.length;
        end
        for (int e = 0; e < int'(length); e++) write_prog(e, words[e], 1'b1);
        write_prog_len(length);
        if (trial % 75 != 0) run_commit(PROG_COMMITTED, REJECT_NONE);
      end
      pair_count = 5'($urandom_range(1, 16));
      write_pair($urandom_range(0, 15), pair_word(
                 $urandom_range(0, 3) == 0 ? $urandom_range(0, 4) : $urandom_range(1, 3),
                 $urandom_range(0, 2) == 0 ? $urandom_range(0, 5) : 5 * $urandom_range(0, 1),
                 $urandom_range(0, 8), $urandom_range(0, 1), $urandom_range(0, 1)), 1'b1);
      #1;
      has_form = prog_state == PROG_COMMITTED && form_rule(prog_shadow, int'(prog_len)) == 0;
      expected = refusal_cause(pair_shadow, int'(pair_count), has_form);
      seen[expected]++;
      if (transp_refusal !== sno_refusal_e'(expected)) begin
        fail($sformatf("refusal %0d for %0d pairs, expected %0d", transp_refusal, pair_count,
                       expected));
      end
    end
    if (seen[0] == 0 || seen[1] == 0 || seen[2] == 0) fail("refusal causes not all seen");
    $display("tb_seq: transparent refusals done, %0d/%0d/%0d", seen[0], seen[1], seen[2]);
  endtask

  task automatic set_pairs(logic [31:0] words[$]);
    pair_count = 5'(words.size());
    foreach (words[p]) write_pair(p, words[p], 1'b1);
  endtask

  // Built-in forms on collars at RL 1, 2 and 3, both orders, against the cost
  // table: prediction 3n, 5n and 13n, test 2(RL+2)n+n, 4(RL+2)n+n and
  // 4(RL+4)n+n.
  task automatic transp_builtin();
    int unsigned collars[$] = '{6, 1, 7, 14, 12, 0};
    int unsigned n;
    int unsigned rl;
    int unsigned predict;
    int unsigned test;
    bit          swept;
    foreach (collars[c]) begin
      for (int alg = 1; alg <= 3; alg++) begin
        set_pairs('{pair_word(alg, 0, 0, 1'(c % 2), 1'(c % 3 == 0)),
                    pair_word(alg, 5, 1 + (alg + c) % 4, 1'(1 - c % 2), 1'b0)});
        run_transp(collars[c], 1'(alg % 2), PLAN_PLAIN, swept);
        n  = int'(CFG.collar[collar_index(IDX, collars[c], CFG)].depth);
        rl = latency_of(collars[c]);
        case (alg)
          1: begin
            predict = 3 * n;
            test    = 2 * (rl + 2) * n + n;
          end
          2: begin
            predict = 5 * n;
            test    = 4 * (rl + 2) * n + n;
          end
          default: begin
            predict = 13 * n;
            test    = 4 * (rl + 4) * n + n;
          end
        endcase
        for (int p = 0; p < 2; p++) begin
          if (tref.predict_count[p] == 0) continue;
          if (tref.predict_count[p] != predict || tref.test_cycles[p] != test) begin
            fail($sformatf("alg %0d at RL %0d: %0d prediction reads and %0d test cycles, table gives %0d and %0d",
                           alg, rl, tref.predict_count[p], tref.test_cycles[p], predict, test));
          end
        end
      end
    end

    // Intra-word patterns past the width of an 8-bit and a 12-bit collar
    set_pairs('{pair_word(1, 5, 4, 1'b0, 1'b0), pair_word(2, 5, 3, 1'b1, 1'b0),
                pair_word(1, 5, 8, 1'b0, 1'b0)});
    run_transp(6, 1'b1, PLAN_PLAIN, swept);
    if (!pair_na || !tref.pair_na) fail("intra-word k = 4 on an 8-bit collar was not skipped");
    set_pairs('{pair_word(3, 5, 5, 1'b0, 1'b0), pair_word(1, 5, 4, 1'b1, 1'b0)});
    run_transp(12, 1'b0, PLAN_PLAIN, swept);
    if (!pair_na) fail("intra-word k = 5 on a 12-bit collar was not skipped");
    set_pairs('{pair_word(1, 5, 8, 1'b0, 1'b0)});
    run_transp(6, 1'b0, PLAN_PLAIN, swept);
    if (!pair_na) fail("a collar with every pair flat did not set pair_na");
    $display("tb_seq: transparent built-ins done, %0d errors", errors);
  endtask

  // User programs with pauses, repeats and p0 of 0 and 1
  task automatic transp_user(int unsigned trials, int unsigned hold_rate);
    int unsigned collars[$] = '{6, 1, 7, 14, 3, 9, 13, 15, 8, 12};
    logic [31:0] words[MAX_ELEMENTS];
    int unsigned length;
    bit          swept;
    transp_plan_t plan;
    plan           = PLAN_PLAIN;
    plan.hold_rate = hold_rate;
    for (int trial = 0; trial < int'(trials); trial++) begin
      transp_program(words, length);
      commit_transp(words, length);
      set_pairs('{pair_word(0, 0, 0, 1'($urandom_range(0, 1)), 1'b0),
                  pair_word($urandom_range(0, 3), 5, $urandom_range(1, 8), 1'($urandom_range(0, 1)),
                            1'($urandom_range(0, 1)))});
      run_transp(collars[trial%collars.size()], 1'($urandom_range(0, 1)), plan, swept);
    end
    $display("tb_seq: transparent user programs done, %0d errors", errors);
  endtask

  // One abort at a chosen point, then a clean run of the same collar
  task automatic transp_abort_at(int unsigned local_index, int position, int unsigned hold_lead,
                                 bit hold_after, int second_abort, bit expect_sweep,
                                 string name);
    transp_plan_t plan;
    bit           swept;
    if (position < 0) begin
      fail($sformatf("abort %s: no such point in the reference", name));
      return;
    end
    plan              = PLAN_PLAIN;
    plan.abort_at     = position;
    plan.hold_lead    = hold_lead;
    plan.hold_after   = hold_after;
    plan.second_abort = second_abort;
    run_transp(local_index, 1'b1, plan, swept);
    if (swept != expect_sweep)
      fail($sformatf("abort %s: sweep %0b, expected %0b", name, swept, expect_sweep));
    run_transp(local_index, 1'b1, PLAN_PLAIN, swept);
  endtask

  task automatic transp_aborts();
    logic [31:0] words[MAX_ELEMENTS];
    seq_program  generator;
    int          point;
    generator = new();

    // March C- at RL 2, two pairs, row-fast then column-fast
    set_pairs('{pair_word(2, 0, 0, 1'b0, 1'b0), pair_word(2, 5, 2, 1'b1, 1'b0)});
    plan_reference(1, 1'b1);
    point = find_item(0, PASS_TEST, 0, 1'b0, 1'b0);
    transp_abort_at(1, point, 0, 1'b0, -1, 1'b1, "inside an address of an up element");
    plan_reference(1, 1'b1);
    point = find_item(0, PASS_TEST, 1, 1'b0, 1'b0);
    transp_abort_at(1, point + 1, 0, 1'b0, -1, 1'b1, "inside an address of a down element");
    plan_reference(1, 1'b1);
    point = find_item(0, PASS_TEST, 1, 1'b1, 1'b0);
    transp_abort_at(1, point, 0, 1'b0, -1, 1'b1, "at an address boundary");
    plan_reference(1, 1'b1);
    point = find_item(0, PASS_PREDICT, -1, 1'b0, 1'b0);
    transp_abort_at(1, point + 7, 0, 1'b0, -1, 1'b0, "in a prediction pass");
    plan_reference(1, 1'b1);
    point = pass_start(0, PASS_TEST);
    transp_abort_at(1, point, 0, 1'b0, -1, 1'b0, "before the first operation of a test pass");
    plan_reference(1, 1'b1);
    point = pass_start(1, PASS_PREDICT);
    transp_abort_at(1, point, 0, 1'b0, -1, 1'b0, "between pairs");

    // Held between an origin read and its write at RL 3, then held through
    // the sweep, with a second abort in the sweep
    set_pairs('{pair_word(1, 0, 0, 1'b1, 1'b0)});
    plan_reference(7, 1'b1);
    point = find_item(0, PASS_TEST, 1, 1'b1, 1'b0);
    transp_abort_at(7, point + 2, 3, 1'b1, 9, 1'b1, "held between an origin read and its write");
    plan_reference(14, 1'b1);
    point = find_item(0, PASS_TEST, 0, 1'b1, 1'b0);
    transp_abort_at(14, point + 1, 1, 1'b1, 2, 1'b1, "held, with a second abort at once");

    // Pause inside the test pass of a user program with p0 = 1
    foreach (words[e]) words[e] = '0;
    words[0] = generator.march_word(2, 1'b0, 1, '{2, 3});
    words[1] = generator.march_word(1, 1'b0, 2, '{1, 3, 1});
    words[2] = generator.pause_word(6);
    words[3] = generator.march_word(0, 1'b0, 1, '{1, 2, 0, 3});
    words[4] = generator.march_word(2, 1'b0, 1, '{1, 1});
    commit_transp(words, 5);
    set_pairs('{pair_word(0, 0, 0, 1'b1, 1'b0)});
    plan_reference(3, 1'b1);
    point = find_item(0, PASS_TEST, -1, 1'b0, 1'b1);
    transp_abort_at(3, point + 2, 0, 1'b0, -1, 1'b1, "in a pause");
    plan_reference(9, 1'b0);
    point = find_item(0, PASS_TEST, 2, 1'b0, 1'b0);
    transp_abort_at(9, point + 1, 2, 1'b0, 40, 1'b1, "in an either element, held");
    $display("tb_seq: transparent aborts done, %0d errors", errors);
  endtask

  // Random programs, pairs, holds and abort points
  task automatic transp_random(int unsigned trials);
    int unsigned collars[$] = '{6, 1, 7, 14, 3, 9, 13, 15, 8, 12, 2, 5, 10, 11};
    logic [31:0] words[MAX_ELEMENTS];
    logic [31:0] entries[$];
    int unsigned length;
    int unsigned local_index;
    bit          scramble;
    bit          swept;
    transp_plan_t plan;
    for (int trial = 0; trial < int'(trials); trial++) begin
      transp_program(words, length);
      commit_transp(words, length);
      entries = {};
      for (int p = $urandom_range(1, 3); p > 0; p--) begin
        entries.push_back(pair_word($urandom_range(0, 3), $urandom_range(0, 1) * 5,
                                    $urandom_range(1, 8), 1'($urandom_range(0, 1)),
                                    $urandom_range(0, 3) == 0));
      end
      set_pairs(entries);
      local_index = collars[$urandom_range(0, collars.size() - 1)];
      scramble    = 1'($urandom_range(0, 1));
      plan_reference(local_index, scramble);
      plan           = PLAN_PLAIN;
      plan.hold_rate = $urandom_range(0, 1) ? 0 : $urandom_range(3, 12);
      if (tref.items.size() != 0 && $urandom_range(0, 3) != 0) begin
        plan.abort_at     = $urandom_range(1, tref.items.size() - 1);
        plan.hold_lead    = $urandom_range(0, 2) == 0 ? $urandom_range(1, 4) : 0;
        plan.hold_after   = $urandom_range(0, 2) == 0;
        plan.second_abort = $urandom_range(0, 1) ? $urandom_range(1, 30) : -1;
      end
      run_transp(local_index, scramble, plan, swept);
    end
    $display("tb_seq: transparent random runs done, %0d errors", errors);
  endtask

  task automatic test_transp(bit random_only);
    cover_spacing_idle = 0;
    cover_sweep        = 0;
    cover_no_sweep     = 0;
    cover_sweep_hold   = 0;
    cover_second_abort = 0;
    cover_fs_leave     = 0;
    cover_fs_find      = 0;
    cover_flat         = 0;
    cover_finish_ops   = 0;
    if (!random_only) begin
      transp_rules();
      transp_refusals();
      transp_builtin();
      transp_user(10, 0);
      transp_user(6, 7);
      transp_aborts();
    end else begin
      transp_rules();
      transp_random(40);
    end
    $display(
        "tb_seq: transparent seen %0d spacing idles, %0d sweeps, %0d aborts without sweep, %0d finishing ops, %0d sweep ops under hold, %0d second aborts, %0d/%0d sweep reads flipped/not, %0d runs with pair_na",
        cover_spacing_idle, cover_sweep, cover_no_sweep, cover_finish_ops, cover_sweep_hold,
        cover_second_abort, cover_fs_leave, cover_fs_find, cover_flat);
    if (cover_spacing_idle == 0 || cover_sweep == 0 || cover_no_sweep == 0 ||
        cover_fs_leave == 0 || cover_fs_find == 0 || cover_second_abort == 0 ||
        cover_finish_ops == 0 || (!random_only && (cover_sweep_hold == 0 || cover_flat == 0)))
      fail("transparent runs missed spacing idles, sweeps, flips, holds or second aborts");
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test;
    errors            = 0;
    capture           = 1'b0;
    cover_pair_write  = 0;
    cover_pause       = 0;
    cover_hold        = 0;
    cover_repeat      = 0;
    cover_col_fast    = 0;
    cover_down        = 0;
    cover_interact_na = 0;
    cover_main_b      = 0;
    cover_group_hold  = 0;
    cover_quiet       = 0;
    cover_restart     = 0;
    cover_bira_quiet  = 0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    bg_desc   = '0;
    bg_width  = '0;
    bg_mirror = 1'b0;
    reset_dut();
    if (test == "all" || test == "bg") test_bg();
    if (test == "all" || test == "loader") begin
      test_loader();
      reset_dut();
    end
    if (test == "all" || test == "builtin") test_builtin();
    if (test == "all" || test == "pairs") test_pairs();
    if (test == "all" || test == "user") test_user(16, 0);
    if (test == "all" || test == "hold") test_hold();
    if (test == "all" || test == "abort") test_abort();
    if (test == "all" || test == "diag") test_diag();
    if (test == "all" || test == "transp") test_transp(1'b0);
    if (test == "transp_rand") test_transp(1'b1);
    $display(
        "tb_seq: seen %0d paired writes, %0d pause cycles, %0d hold cycles, %0d repeat ops, %0d column-fast ops, %0d down steps, %0d port B ops, %0d interact_na runs",
        cover_pair_write, cover_pause, cover_hold, cover_repeat, cover_col_fast, cover_down,
        cover_main_b, cover_interact_na);
    if (test == "all" || test == "user" || test == "hold") begin
      if (cover_pair_write == 0 || cover_pause == 0 || cover_repeat == 0 || cover_interact_na == 0) begin
        fail("user programs missed paired writes, pauses, repeats or interact_na");
      end
    end
    if ((test == "all" || test == "hold") && cover_hold == 0) fail("no hold cycle was applied");
    if ((test == "all" || test == "builtin") && (cover_col_fast == 0 || cover_down == 0)) begin
      fail("built-in runs missed column-fast or down sweeps");
    end
    if (errors == 0) $display("PASS tb_seq %s: %0d cycles", test, cycles);
    else $fatal(1, "FAIL tb_seq %s: %0d errors", test, errors);
    $finish;
  end

endmodule
