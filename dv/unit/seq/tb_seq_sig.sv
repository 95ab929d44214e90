// ============================================================================
// tb_seq_sig.sv : sequencer signature pass testbench
// ============================================================================

module tb_seq_sig;

  import sno_pkg::*;
  import tb_seq_pkg::*;

  localparam sno_cfg_t CFG = SNO_CFG_ROM;
  localparam int unsigned CTRLS = 2;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned START_LATENCY = 3;
  localparam int unsigned ALG_SIG = 5;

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
      $fatal(1, "FAIL tb_seq_sig: watchdog expired after %0d cycles", cycles);
  end

  // ==========================================================================
  // Devices under test, one per controller of the build
  // ==========================================================================

  // Both sequencers take the same register writes, so their pair lists stay
  // equal. Only the controller under test gets the start and restart pulses.
  logic                        pair_we;
  logic         [         3:0] pair_index;
  logic         [        31:0] pair_wdata;
  logic         [         4:0] pair_count;
  logic         [   CTRLS-1:0] collar_start;
  logic         [COLLAR_W-1:0] collar;
  logic                        scramble_en;
  logic                        hold;
  logic                        abort;
  logic                        transparent;
  logic                        sig_valid;
  logic         [         1:0] read_copies_m1;
  logic         [   CTRLS-1:0] restart;

  logic                        pair_word_ok_each  [CTRLS];
  logic         [        31:0] pair_rdata_each    [CTRLS];
  logic                        sig_named_each     [CTRLS];
  sno_refusal_e                refusal_each       [CTRLS];
  sno_seq_op_t                 op_each            [CTRLS];
  logic         [  ADDR_W-1:0] sweep_each         [CTRLS];
  logic                        check_each         [CTRLS];
  logic                        bira_each          [CTRLS];
  logic                        first_each         [CTRLS];
  logic                        last_each          [CTRLS];
  logic                        done_each          [CTRLS];
  logic                        busy_each          [CTRLS];
  logic                        restore_each       [CTRLS];
  logic                        pair_na_each       [CTRLS];
  logic                        interact_na_each   [CTRLS];
  logic         [  PAIR_W-1:0] resume_pair_each   [CTRLS];
  logic         [  ELEM_W-1:0] resume_element_each[CTRLS];
  logic         [REPEAT_W-1:0] resume_repeat_each [CTRLS];
  logic         [ OPIDX_W-1:0] resume_op_each     [CTRLS];
  logic         [  ADDR_W-1:0] resume_sweep_each  [CTRLS];

  for (genvar c = 0; c < CTRLS; c++) begin : g_dut
    sno_seq #(
        .CFG(CFG),
        .IDX(c)
    ) u_dut (
        .clk_i            (clk),
        .rst_n_i          (rst_n),
        .prog_we_i        (1'b0),
        .prog_index_i     ('0),
        .prog_wdata_i     ('0),
        .prog_word_ok_o   (),
        .prog_rdata_o     (),
        .pair_we_i        (pair_we),
        .pair_index_i     (pair_index),
        .pair_wdata_i     (pair_wdata),
        .pair_word_ok_o   (pair_word_ok_each[c]),
        .pair_rdata_o     (pair_rdata_each[c]),
        .prog_len_i       ('0),
        .prog_len_we_i    (1'b0),
        .pair_count_i     (pair_count),
        .commit_i         (1'b0),
        .commit_busy_o    (),
        .prog_state_o     (),
        .reject_o         (),
        .needs_program_o  (),
        .transp_ok_o      (),
        .transp_rule_o    (),
        .transp_refusal_o (refusal_each[c]),
        .sig_named_o      (sig_named_each[c]),
        .collar_start_i   (collar_start[c]),
        .collar_i         (collar),
        .scramble_en_i    (scramble_en),
        .hold_i           (hold),
        .abort_i          (abort),
        .transparent_i    (transparent),
        .sig_valid_i      (sig_valid),
        .restore_o        (restore_each[c]),
        .read_copies_m1_i (read_copies_m1),
        .restart_i        (restart[c]),
        .restart_element_i('0),
        .restart_sweep_i  ('0),
        .op_o             (op_each[c]),
        .op_sweep_o       (sweep_each[c]),
        .op_check_o       (check_each[c]),
        .op_bira_o        (bira_each[c]),
        .op_first_o       (first_each[c]),
        .op_last_o        (last_each[c]),
        .done_o           (done_each[c]),
        .busy_o           (busy_each[c]),
        .pair_na_o        (pair_na_each[c]),
        .interact_na_o    (interact_na_each[c]),
        .resume_pair_o    (resume_pair_each[c]),
        .resume_element_o (resume_element_each[c]),
        .resume_repeat_o  (resume_repeat_each[c]),
        .resume_op_o      (resume_op_each[c]),
        .resume_sweep_o   (resume_sweep_each[c])
    );
  end

  // Outputs of the controller under test
  int unsigned              sel;
  sno_seq_op_t              op;
  logic        [ADDR_W-1:0] op_sweep;
  logic                     op_check;
  logic                     op_bira;
  logic                     op_first;
  logic                     op_last;
  logic                     done;
  logic                     busy;
  logic                     restore;
  logic                     pair_na;
  logic                     interact_na;

  assign op          = op_each[sel];
  assign op_sweep    = sweep_each[sel];
  assign op_check    = check_each[sel];
  assign op_bira     = bira_each[sel];
  assign op_first    = first_each[sel];
  assign op_last     = last_each[sel];
  assign done        = done_each[sel];
  assign busy        = busy_each[sel];
  assign restore     = restore_each[sel];
  assign pair_na     = pair_na_each[sel];
  assign interact_na = interact_na_each[sel];

  function automatic void fail(string text);
    errors++;
    $error("tb_seq_sig: %s", text);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  // ==========================================================================
  // Register shadow
  // ==========================================================================

  logic [31:0] pair_shadow[   MAX_PAIRS];
  logic [31:0] no_prog    [MAX_ELEMENTS];

  task automatic reset_dut();
    pair_we        = 1'b0;
    pair_index     = '0;
    pair_wdata     = '0;
    pair_count     = 5'd1;
    collar_start   = '0;
    collar         = '0;
    scramble_en    = 1'b1;
    hold           = 1'b0;
    abort          = 1'b0;
    transparent    = 1'b0;
    sig_valid      = 1'b0;
    read_copies_m1 = '0;
    restart        = '0;
    sel            = 0;
    rst_n          = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    foreach (pair_shadow[p]) pair_shadow[p] = '0;
    foreach (no_prog[e]) no_prog[e] = '0;
    pair_shadow[0] = 32'(ALG_MATS_PLUS);
  endtask

  function automatic logic [31:0] pair_word(int unsigned alg, int unsigned bg, int unsigned k,
                                            bit col_fast, bit main_b);
    return 32'(alg) | (32'(bg) << 4) | (32'(k) << 8) | (32'(col_fast) << 12) | (32'(main_b) << 13);
  endfunction

  task automatic write_pair(int unsigned index, logic [31:0] word, bit expect_ok);
    pair_index = 4'(index);
    pair_wdata = word;
    #1;
    for (int c = 0; c < int'(CTRLS); c++) begin
      if (pair_word_ok_each[c] !== expect_ok)
        fail($sformatf(
             "PAIR word %08h legal=%0b on controller %0d, expected %0b",
             word,
             pair_word_ok_each[c],
             c,
             expect_ok
             ));
    end
    // The store must keep its entry even when the strobe comes with a refused word.
    pair_we = 1'b1;
    @(negedge clk);
    pair_we = 1'b0;
    if (expect_ok) pair_shadow[index] = word;
    #1;
    for (int c = 0; c < int'(CTRLS); c++) begin
      if (pair_rdata_each[c] !== pair_shadow[index])
        fail($sformatf(
             "PAIR[%0d] reads %08h after writing %08h, expected %08h",
             index,
             pair_rdata_each[c],
             word,
             pair_shadow[index]
             ));
    end
  endtask

  task automatic set_pairs(logic [31:0] words[$]);
    pair_count = 5'(words.size());
    foreach (words[p]) write_pair(p, words[p], 1'b1);
  endtask

  // ==========================================================================
  // Expected stream
  // ==========================================================================

  typedef struct {
    bit          gap;
    sno_seq_op_t op;
    int unsigned sweep;
    bit          check;
  } sig_item_t;

  seq_reference    reference = new();
  transp_reference tref = new();
  sig_item_t       stream            [$];
  bit              expect_pair_na;

  function automatic sno_collar_cfg_t entry_of(int unsigned ctrl, int unsigned local_index);
    return CFG.collar[collar_index(ctrl, local_index, CFG)];
  endfunction

  // The pass reads the logical addresses 0 to n-1 and back. With scrambling
  // off the macro address is row x mux + position, so the row and position
  // of address a are a div mux and a mod mux.
  function automatic void push_signature(sno_collar_cfg_t entry, int unsigned pair, bit main_b);
    sig_item_t   item;
    int unsigned n;
    int unsigned a;
    n = int'(entry.depth);
    for (int unsigned k = 0; k < 2 * n; k++) begin
      a                  = k < n ? k : 2 * n - 1 - k;
      item.gap           = 1'b0;
      item.check         = 1'b0;
      item.sweep         = a;
      item.op            = '0;
      item.op.valid      = 1'b1;
      item.op.addr       = ADDR_W'(a);
      item.op.row        = ROW_W'(a / int'(entry.mux));
      item.op.col        = COL_W'(a % int'(entry.mux));
      item.op.main_b     = main_b && entry.port_type == PORT_DP;
      item.op.element    = ELEM_W'(k < n ? 0 : 1);
      item.op.pair       = PAIR_W'(pair);
      item.op.bg         = BG_SOLID;
      item.op.pass       = PASS_NORMAL;
      item.op.pass_first = k == 0;
      item.op.pass_last  = k == 2 * n - 1;
      item.op.signature  = 1'b1;
      stream.push_back(item);
    end
  endfunction

  // Expected cycles of one collar: a ROM runs one pass, and other collars
  // run their pair list with SIGNATURE pairs as passes of their own.
  function automatic void build_stream(int unsigned ctrl, int unsigned local_index, bit transp,
                                       bit valid, bit scramble);
    sno_collar_cfg_t        entry;
    seq_geometry            geometry;
    sig_item_t              item;
    logic            [31:0] word;
    entry          = entry_of(ctrl, local_index);
    geometry       = new(entry);
    stream         = {};
    expect_pair_na = 1'b0;
    if (entry.port_type == PORT_ROM) begin
      push_signature(entry, 0, 1'b0);
    end else begin
      tref.geometry = geometry;
      tref.latency  = int'(entry.latency);
      tref.scramble = scramble;
      tref.entries  = pair_shadow;
      for (int unsigned p = 0; p < int'(pair_count); p++) begin
        word = pair_shadow[p];
        if (word[13] && entry.port_type == PORT_SP) begin
          expect_pair_na = 1'b1;
        end else if (word[2:0] == 3'(ALG_SIG)) begin
          if (transp && valid) push_signature(entry, p, word[13]);
          else expect_pair_na = 1'b1;
        end else if (transp) begin
          if (flip_zero(word[6:4], word[11:8], int'(entry.width))) begin
            expect_pair_na = 1'b1;
            continue;
          end
          tref.items = {};
          tref.build_pair(p, word, no_prog, 0);
          foreach (tref.items[n]) begin
            item.gap   = tref.items[n].gap;
            item.op    = tref.items[n].op;
            item.sweep = tref.items[n].sweep;
            item.check = 1'b0;
            stream.push_back(item);
          end
        end else begin
          reference.items = {};
          reference.build_pair(geometry, scramble, p, word, no_prog, 0);
          foreach (reference.items[n]) begin
            item.gap   = reference.items[n].gap;
            item.op    = reference.items[n].op;
            item.sweep = reference.items[n].sweep;
            item.check = 1'b1;
            stream.push_back(item);
          end
        end
      end
    end
    for (int n = stream.size() - 1; n >= 0; n--) begin
      if (!stream[n].gap) begin
        stream[n].op.last = 1'b1;
        break;
      end
    end
  endfunction

  // Position of read k of the signature pass of a pair in the stream
  function automatic int signature_read(int unsigned pair, int unsigned k);
    foreach (stream[n]) begin
      if (!stream[n].gap && stream[n].op.signature && stream[n].op.pair == PAIR_W'(pair) &&
          stream[n].op.pass_first)
        return n + k;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Collar run
  // ==========================================================================

  typedef struct {
    int          hold_at;
    int unsigned hold_cycles;
    int          abort_at;
  } run_plan_t;

  localparam run_plan_t PLAN_PLAIN = '{hold_at: -1, hold_cycles: 0, abort_at: -1};

  int unsigned cover_signature_reads;
  int unsigned cover_hold_in_pass;
  int unsigned cover_cut_pass;
  int unsigned cover_direction_hold;

  task automatic check_resume(sig_item_t item, string where);
    if (resume_pair_each[sel] !== item.op.pair || resume_element_each[sel] !== item.op.element ||
        resume_repeat_each[sel] !== '0 || resume_op_each[sel] !== item.op.op ||
        resume_sweep_each[sel] !== ADDR_W'(item.sweep)) begin
      fail($sformatf(
           "%s: resume point %0d/%0d/%0d/%0d/%0d, expected %0d/%0d/0/%0d/%0d",
           where,
           resume_pair_each[sel],
           resume_element_each[sel],
           resume_repeat_each[sel],
           resume_op_each[sel],
           resume_sweep_each[sel],
           item.op.pair,
           item.op.element,
           item.op.op,
           item.sweep
           ));
    end
  endtask

  task automatic run_collar(int unsigned ctrl, int unsigned local_index, bit transp, bit valid,
                            bit scramble, run_plan_t plan, string name);
    sno_collar_cfg_t entry;
    sig_item_t       item;
    int unsigned     position;
    int unsigned     first_cycle;
    int unsigned     expected_first;
    bit              open;
    string           text;
    entry = entry_of(ctrl, local_index);
    build_stream(ctrl, local_index, transp, valid, scramble);

    sel                = ctrl;
    transparent        = transp;
    sig_valid          = valid;
    collar             = COLLAR_W'(local_index);
    scramble_en        = scramble;
    collar_start[ctrl] = 1'b1;
    @(negedge clk);
    collar_start = '0;

    // A transparent session loads the first pass one cycle later.
    expected_first = START_LATENCY + (transp ? 1 : 0);
    first_cycle    = 1;
    while (!op.valid && !done && first_cycle <= expected_first + 2) begin
      @(negedge clk);
      first_cycle++;
    end
    if (stream.size() != 0 && first_cycle != expected_first)
      fail($sformatf(
           "%s: first operation %0d cycles after start, expected %0d",
           name,
           first_cycle,
           expected_first
           ));

    position = 0;
    open     = 1'b0;
    while (position < stream.size()) begin
      item = stream[position];
      if (item.gap) begin
        if (op.valid) fail($sformatf("%s: operation where item %0d is idle", name, position));
      end else begin
        text = op_mismatch(op, item.op);
        if (op_sweep !== ADDR_W'(item.sweep)) text = {text, " sweep"};
        if (op_check !== item.check || op_bira !== item.check) text = {text, " check/bira"};
        if (op_first !== 1'b1 || op_last !== 1'b1) text = {text, " first/last"};
        // The pair fields are compared only with pair_en set, and a signature
        // read must carry them as zero as well.
        if (item.op.signature &&
            (op.pair_addr !== item.op.pair_addr || op.pair_desc !== item.op.pair_desc))
          text = {text, " pair fields"};
        if (text != "") begin
          fail($sformatf(
               "%s item %0d pair %0d element %0d sweep %0d: mismatch in%s (seen valid %0b we %0b addr %0d row %0d col %0d desc %h pass %s marks %0b%0b sig %0b, expected addr %0d row %0d col %0d marks %0b%0b sig %0b)",
               name,
               position,
               item.op.pair,
               item.op.element,
               item.sweep,
               text,
               op.valid,
               op.we,
               op.addr,
               op.row,
               op.col,
               op.desc,
               op.pass.name(),
               op.pass_first,
               op.pass_last,
               op.signature,
               item.op.addr,
               item.op.row,
               item.op.col,
               item.op.pass_first,
               item.op.pass_last,
               item.op.signature
               ));
          if (errors > 10) $fatal(1, "FAIL tb_seq_sig: too many mismatches");
        end
        if (op.valid && op.signature) cover_signature_reads++;
      end
      if (restore) fail($sformatf("%s: restore_o set at item %0d", name, position));
      position++;

      // Abort ahead of the next read
      if (int'(position) == plan.abort_at && position < stream.size()) begin
        open  = !stream[position].gap && stream[position].op.signature &&
            !stream[position].op.pass_first;
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        repeat (4) begin
          if (op.valid || done || busy || restore)
            fail($sformatf("%s: operation, done, busy or restore after an abort", name));
          @(negedge clk);
        end
        if (open) cover_cut_pass++;
        transparent = 1'b0;
        return;
      end

      // Hold ahead of the next read
      if (int'(position) == plan.hold_at && position < stream.size()) begin
        hold = 1'b1;
        repeat (plan.hold_cycles) begin
          @(negedge clk);
          if (op.valid) fail($sformatf("%s: operation issued under hold", name));
          if (!busy || done) fail($sformatf("%s: busy low or done under hold", name));
          check_resume(stream[position], name);
        end
        hold = 1'b0;
        if (stream[position].op.signature && !stream[position].op.pass_first) cover_hold_in_pass++;
        if (stream[position].op.signature && stream[position].op.element == 1 &&
            stream[position].sweep == entry.depth - 1)
          cover_direction_hold++;
      end
      @(negedge clk);
    end

    // Completion
    if (op.valid) fail($sformatf("%s: operation issued after the last one", name));
    if (!done) fail($sformatf("%s: done low in the cycle after the last operation", name));
    if (busy || restore) fail($sformatf("%s: busy or restore after the last operation", name));
    if (pair_na !== expect_pair_na)
      fail($sformatf("%s: pair_na %0b, expected %0b", name, pair_na, expect_pair_na));
    if (interact_na !== 1'b0) fail($sformatf("%s: interact_na set", name));
    if (entry.port_type == PORT_ROM) begin
      item            = '{default: 0};
      item.op         = '0;
      item.op.element = ELEM_W'(1);
      check_resume(item, {name, " after the pass"});
    end
    @(negedge clk);
    transparent = 1'b0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Every word of the SIGNATURE code point, the flag of a named pair and the
  // session refusal
  task automatic test_words();
    logic        [31:0] accepted;
    bit                 named;
    int unsigned        checked;
    checked = 0;
    write_pair(1, pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0), 1'b1);
    write_pair(1, pair_word(ALG_SIG, 0, 0, 1'b0, 1'b1), 1'b1);
    accepted = pair_shadow[1];
    for (int bg = 1; bg < 8; bg++) write_pair(1, pair_word(ALG_SIG, bg, 0, 1'b0, 1'b0), 1'b0);
    for (int k = 1; k < 16; k++) write_pair(1, pair_word(ALG_SIG, 0, k, 1'b0, 1'b0), 1'b0);
    write_pair(1, pair_word(ALG_SIG, 0, 0, 1'b1, 1'b0), 1'b0);
    write_pair(1, pair_word(ALG_SIG, 5, 2, 1'b1, 1'b1), 1'b0);
    write_pair(1, pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0) | 32'h8, 1'b0);
    write_pair(1, pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0) | 32'h80, 1'b0);
    for (int b = 14; b < 32; b++)
      write_pair(1, pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0) | (32'h1 << b), 1'b0);
    if (pair_shadow[1] !== accepted) fail("the shadow lost the last accepted word");
    for (int alg = 6; alg < 8; alg++) write_pair(1, pair_word(alg, 0, 0, 1'b0, 1'b0), 1'b0);
    for (int alg = 0; alg < 5; alg++) write_pair(2, pair_word(alg, 5, 3, 1'b1, 1'b1), 1'b1);

    // Random lists: sig_named_o follows the pairs below the count, and only
    // BWE, a user pair without a form or a bad background refuses a session.
    for (int trial = 0; trial < 300; trial++) begin
      pair_count = 5'($urandom_range(0, 16));
      if ($urandom_range(0, 2) == 0) begin
        write_pair($urandom_range(0, 15), pair_word(ALG_SIG, 0, 0, 1'b0, $urandom_range(0, 1)),
                   1'b1);
      end else begin
        write_pair($urandom_range(0, 15), pair_word(
                   $urandom_range(
                       1, 4
                   ),
                   $urandom_range(
                       0, 3
                   ) == 0 ? $urandom_range(
                       0, 5
                   ) : 0,
                   $urandom_range(
                       0, 8
                   ),
                   $urandom_range(
                       0, 1
                   ),
                   $urandom_range(
                       0, 1)
                   ), 1'b1);
      end
      #1;
      named = 1'b0;
      for (int p = 0; p < int'(pair_count); p++) if (pair_shadow[p][2:0] == 3'(ALG_SIG)) named = 1;
      for (int c = 0; c < int'(CTRLS); c++) begin
        if (sig_named_each[c] !== named)
          fail($sformatf(
               "sig_named %0b with %0d pairs, expected %0b", sig_named_each[c], pair_count, named));
        if (refusal_each[c] !== sno_refusal_e'(refusal_cause(pair_shadow, pair_count, 1'b0)))
          fail($sformatf(
               "refusal %0d with %0d pairs, expected %0d",
               refusal_each[c],
               pair_count,
               refusal_cause(
                   pair_shadow, pair_count, 1'b0
               )
               ));
      end
      if (named) checked++;
    end
    if (checked == 0) fail("no random list named a SIGNATURE pair");

    // A list of SIGNATURE pairs alone is no refusal.
    set_pairs('{pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0), pair_word(ALG_SIG, 0, 0, 1'b0, 1'b1)});
    #1;
    if (refusal_each[0] !== REFUSE_NONE || !sig_named_each[0])
      fail("a list of SIGNATURE pairs is refused or not named");
    $display("tb_seq_sig: pair words done, %0d lists naming SIGNATURE, %0d errors", checked,
             errors);
  endtask

  // ROM collars in every kind of session, whatever the pair list holds
  task automatic test_rom();
    run_plan_t plan;

    // No pair, March pairs that would set pair_na or interact_na on the pair
    // list, and SIGNATURE pairs, in normal and transparent sessions
    pair_count = 5'd0;
    run_collar(0, 0, 1'b0, 1'b0, 1'b1, PLAN_PLAIN, "ROM 64x8, no pair");
    set_pairs('{pair_word(2, 1, 0, 1'b1, 1'b1), pair_word(1, 5, 4, 1'b0, 1'b0),
              pair_word(3, 0, 0, 1'b1, 1'b0)});
    run_collar(0, 0, 1'b0, 1'b0, 1'b1, PLAN_PLAIN, "ROM 64x8, March pairs");
    run_collar(0, 0, 1'b1, 1'b0, 1'b1, PLAN_PLAIN, "ROM 64x8, transparent March pairs");
    set_pairs('{pair_word(ALG_SIG, 0, 0, 1'b0, 1'b1), pair_word(2, 0, 0, 1'b0, 1'b0),
              pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0)});
    run_collar(0, 2, 1'b1, 1'b1, 1'b1, PLAN_PLAIN, "ROM 1536x9, SIGNATURE pairs");
    run_collar(0, 2, 1'b1, 1'b0, 1'b0, PLAN_PLAIN, "ROM 1536x9, no valid entry");
    run_collar(0, 2, 1'b0, 1'b1, 1'b1, PLAN_PLAIN, "ROM 1536x9, normal session");

    // The repeat-read filter does not apply, and a restart after the pass
    // is not taken.
    read_copies_m1 = 2'd2;
    pair_count     = 5'd1;
    run_collar(0, 0, 1'b0, 1'b0, 1'b1, PLAN_PLAIN, "ROM 64x8, three reads a group");
    restart[sel] = 1'b1;
    @(negedge clk);
    restart = '0;
    repeat (4) begin
      if (op.valid || !done || busy) fail("a restart after a ROM pass was taken");
      @(negedge clk);
    end
    read_copies_m1   = '0;

    // Held in the middle, at the direction change and before the last read
    plan             = PLAN_PLAIN;
    plan.hold_at     = 23;
    plan.hold_cycles = 5;
    run_collar(0, 0, 1'b0, 1'b0, 1'b1, plan, "ROM 64x8, held in the up sweep");
    plan.hold_at     = 64;
    plan.hold_cycles = 1;
    run_collar(0, 0, 1'b1, 1'b0, 1'b1, plan, "ROM 64x8, held at the direction change");
    plan.hold_at     = 127;
    plan.hold_cycles = 3;
    run_collar(0, 0, 1'b0, 1'b0, 1'b0, plan, "ROM 64x8, held before the last read");

    // Aborted in the middle and just before the last read, then run whole
    plan          = PLAN_PLAIN;
    plan.abort_at = 90;
    run_collar(0, 2, 1'b0, 1'b0, 1'b1, plan, "ROM 1536x9, aborted");
    plan.abort_at = 127;
    run_collar(0, 0, 1'b1, 1'b0, 1'b1, plan, "ROM 64x8, aborted before the last read");
    run_collar(0, 0, 1'b0, 1'b0, 1'b1, PLAN_PLAIN, "ROM 64x8 after an abort");

    // The widest and deepest ROM, held across the direction change
    plan             = PLAN_PLAIN;
    plan.hold_at     = 16384;
    plan.hold_cycles = 7;
    run_collar(1, 0, 1'b1, 1'b1, 1'b1, plan, "ROM 16384x144");
    $display("tb_seq_sig: ROM collars done, %0d errors", errors);
  endtask

  // SIGNATURE pairs beside transparent March pairs on every RAM port type
  task automatic test_pairs();
    run_plan_t plan;

    // 2P collar at RL 1: passes in both orders around a March C- pair
    set_pairs('{pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0), pair_word(2, 0, 0, 1'b0, 1'b0),
              pair_word(ALG_SIG, 0, 0, 1'b0, 1'b1), pair_word(1, 5, 2, 1'b1, 1'b0)});
    run_collar(1, 2, 1'b1, 1'b1, 1'b1, PLAN_PLAIN, "2P, SIGNATURE and March C-");
    // Two passes of 2n, March C- at 18n and MATS+ at 10n from the cost table
    if (stream.size() != 2 * 512 + 18 * 256 + 10 * 256)
      fail($sformatf("2P session of %0d cycles in the model", stream.size()));
    run_collar(1, 2, 1'b1, 1'b0, 1'b1, PLAN_PLAIN, "2P, no valid entry");
    if (!expect_pair_na) fail("the model did not skip SIGNATURE pairs without an entry");

    // A session that is not transparent skips the SIGNATURE pairs and runs
    // the others as before.
    run_collar(1, 2, 1'b0, 1'b1, 1'b1, PLAN_PLAIN, "2P, normal session");

    // DP collar at RL 3: reads on the main port
    set_pairs('{pair_word(ALG_SIG, 0, 0, 1'b0, 1'b1), pair_word(1, 0, 0, 1'b0, 1'b1),
              pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0)});
    run_collar(1, 1, 1'b1, 1'b1, 1'b0, PLAN_PLAIN, "DP, main port B");

    // SP collar: main port B is not applicable
    set_pairs('{pair_word(ALG_SIG, 0, 0, 1'b0, 1'b1), pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0)});
    run_collar(0, 1, 1'b1, 1'b1, 1'b1, PLAN_PLAIN, "SP, SIGNATURE pairs");
    if (!expect_pair_na) fail("the model did not skip port B on a single-port collar");

    // Held inside a pass that follows a March test pass, then aborted in a
    // pass: no restore sweep runs.
    set_pairs('{pair_word(1, 0, 0, 1'b1, 1'b0), pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0),
              pair_word(ALG_SIG, 0, 0, 1'b0, 1'b0)});
    build_stream(1, 2, 1'b1, 1'b1, 1'b1);
    plan             = PLAN_PLAIN;
    plan.hold_at     = signature_read(1, 300);
    plan.hold_cycles = 4;
    run_collar(1, 2, 1'b1, 1'b1, 1'b1, plan, "2P, held in a pass");
    build_stream(1, 2, 1'b1, 1'b1, 1'b1);
    plan          = PLAN_PLAIN;
    plan.abort_at = signature_read(2, 100);
    run_collar(1, 2, 1'b1, 1'b1, 1'b1, plan, "2P, aborted in a pass");
    run_collar(1, 2, 1'b1, 1'b1, 1'b1, PLAN_PLAIN, "2P after an abort");
    build_stream(1, 2, 1'b1, 1'b1, 1'b1);
    plan          = PLAN_PLAIN;
    plan.abort_at = signature_read(1, 0);
    run_collar(1, 2, 1'b1, 1'b1, 1'b1, plan, "2P, aborted before a pass");
    $display("tb_seq_sig: SIGNATURE pairs done, %0d errors", errors);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string test;
    errors                = 0;
    cover_signature_reads = 0;
    cover_hold_in_pass    = 0;
    cover_cut_pass        = 0;
    cover_direction_hold  = 0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    reset_dut();
    if (test == "all" || test == "words") test_words();
    if (test == "all" || test == "rom") test_rom();
    if (test == "all" || test == "pairs") test_pairs();
    $display(
        "tb_seq_sig: seen %0d signature reads, %0d holds inside a pass, %0d at the direction change, %0d passes cut",
        cover_signature_reads, cover_hold_in_pass, cover_direction_hold, cover_cut_pass);
    if ((test == "all" || test == "rom") &&
        (cover_signature_reads == 0 || cover_hold_in_pass == 0 || cover_cut_pass == 0 ||
         cover_direction_hold == 0))
      fail("ROM runs missed reads, holds or cut passes");
    if (test == "pairs" && (cover_hold_in_pass == 0 || cover_cut_pass == 0))
      fail("pair runs missed holds or cut passes");
    if (errors == 0) $display("PASS tb_seq_sig %s: %0d cycles", test, cycles);
    else $fatal(1, "FAIL tb_seq_sig %s: %0d errors", test, errors);
    $finish;
  end

endmodule
