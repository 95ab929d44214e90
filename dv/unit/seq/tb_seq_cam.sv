// ============================================================================
// tb_seq_cam.sv : sequencer CAM match-line testbench
// ============================================================================

module tb_seq_cam;

  import sno_pkg::*;
  import tb_seq_pkg::*;

  localparam sno_cfg_t CFG = SNO_CFG_CAM;
  localparam int unsigned CTRLS = 2;
  localparam longint unsigned WATCHDOG_CYCLES = 5_000_000;
  localparam int unsigned START_LATENCY = 3;
  localparam int unsigned SWEEP_ELEMENT = 6;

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
      $fatal(1, "FAIL tb_seq_cam: watchdog expired after %0d cycles", cycles);
  end

  // ==========================================================================
  // Devices under test, one per controller of the build
  // ==========================================================================

  logic                       pair_we;
  logic        [         3:0] pair_index;
  logic        [        31:0] pair_wdata;
  logic        [         4:0] pair_count;
  logic        [   CTRLS-1:0] collar_start;
  logic        [COLLAR_W-1:0] collar;
  logic                       hold;
  logic                       abort;
  logic                       transparent;
  logic        [         1:0] read_copies_m1;
  logic        [   CTRLS-1:0] restart;

  sno_seq_op_t                op_each            [CTRLS];
  logic        [  ADDR_W-1:0] sweep_each         [CTRLS];
  logic                       check_each         [CTRLS];
  logic                       bira_each          [CTRLS];
  logic                       first_each         [CTRLS];
  logic                       last_each          [CTRLS];
  logic                       done_each          [CTRLS];
  logic                       busy_each          [CTRLS];
  logic                       restore_each       [CTRLS];
  logic                       pair_na_each       [CTRLS];
  logic                       interact_na_each   [CTRLS];
  logic        [  PAIR_W-1:0] resume_pair_each   [CTRLS];
  logic        [  ELEM_W-1:0] resume_element_each[CTRLS];
  logic        [REPEAT_W-1:0] resume_repeat_each [CTRLS];
  logic        [ OPIDX_W-1:0] resume_op_each     [CTRLS];
  logic        [  ADDR_W-1:0] resume_sweep_each  [CTRLS];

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
        .pair_word_ok_o   (),
        .pair_rdata_o     (),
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
        .transp_refusal_o (),
        .sig_named_o      (),
        .collar_start_i   (collar_start[c]),
        .collar_i         (collar),
        .scramble_en_i    (1'b1),
        .hold_i           (hold),
        .abort_i          (abort),
        .transparent_i    (transparent),
        .sig_valid_i      (1'b1),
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
    $error("tb_seq_cam: %s", text);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
    if (errors > 20) $fatal(1, "FAIL tb_seq_cam: too many errors");
  endfunction

  // ==========================================================================
  // Reset and pair list
  // ==========================================================================

  task automatic reset_dut();
    pair_we        = 1'b0;
    pair_index     = '0;
    pair_wdata     = '0;
    pair_count     = 5'd0;
    collar_start   = '0;
    collar         = '0;
    hold           = 1'b0;
    abort          = 1'b0;
    transparent    = 1'b0;
    read_copies_m1 = '0;
    restart        = '0;
    sel            = 0;
    rst_n          = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  function automatic logic [31:0] pair_word(int unsigned alg, int unsigned bg, int unsigned k,
                                            bit col_fast, bit main_b);
    return 32'(alg) | (32'(bg) << 4) | (32'(k) << 8) | (32'(col_fast) << 12) | (32'(main_b) << 13);
  endfunction

  task automatic set_pairs(logic [31:0] words[$]);
    pair_count = 5'(words.size());
    foreach (words[p]) begin
      pair_index = 4'(p);
      pair_wdata = words[p];
      pair_we    = 1'b1;
      @(negedge clk);
      pair_we = 1'b0;
    end
  endtask

  // ==========================================================================
  // CAM model
  // ==========================================================================

  // Stored words and valid bits of the collar under test. It starts with
  // random client content, which M1 overwrites before the first search.
  logic        [DATA_W-1:0] cam_word       [MAX_CAM_ENTRIES];
  bit                       cam_valid      [MAX_CAM_ENTRIES];
  int unsigned              cam_entries;
  int unsigned              cam_width;
  int unsigned              cover_searches;
  int unsigned              cover_hits;

  function automatic logic [DATA_W-1:0] width_mask(int unsigned width);
    logic [DATA_W-1:0] mask;
    for (int b = 0; b < int'(DATA_W); b++) mask[b] = b < int'(width);
    return mask;
  endfunction

  // Word of a descriptor: 0101... from bit 0 for BG_INTRA with k = 1, zeros
  // for BG_SOLID, each inverted by the invert bit
  function automatic logic [DATA_W-1:0] desc_word(sno_desc_t desc, int unsigned width);
    logic [DATA_W-1:0] word;
    for (int b = 0; b < int'(DATA_W); b++) word[b] = desc.bg == BG_INTRA ? b[0] : 1'b0;
    if (desc.invert) word = ~word;
    return word & width_mask(width);
  endfunction

  function automatic void cam_fill_random();
    for (int e = 0; e < int'(MAX_CAM_ENTRIES); e++) begin
      for (int b = 0; b < int'(DATA_W); b += 32) cam_word[e][b+:32] = $urandom();
      cam_word[e] &= width_mask(cam_width);
      cam_valid[e] = $urandom_range(0, 1);
    end
  endfunction

  // A write stores the word and valid bit. A search compares its key with
  // every valid entry and its pattern must give exactly the response of that
  // match set.
  function automatic void cam_apply(sno_seq_op_t item, string where);
    logic        [DATA_W-1:0] key;
    logic        [DATA_W-1:0] seen;
    logic        [DATA_W-1:0] expected;
    int unsigned              lowest;
    int unsigned              count;
    int unsigned              abits;
    if (item.addr >= ADDR_W'(item.we ? cam_entries : MAX_WIDTH)) begin
      fail($sformatf("%s: address %0d out of range", where, item.addr));
      return;
    end
    if (item.we) begin
      cam_word[item.addr]  = desc_word(item.desc, cam_width);
      cam_valid[item.addr] = item.desc.cam_valid;
      return;
    end
    key = desc_word(item.desc, cam_width);
    if (item.desc.cam_flip) key[item.addr] = !key[item.addr];
    key &= width_mask(cam_width);
    seen   = '0;
    lowest = 0;
    count  = 0;
    for (int e = int'(cam_entries) - 1; e >= 0; e--) begin
      if (cam_valid[e] && cam_word[e] == key) begin
        seen[e] = 1'b1;
        lowest  = e;
        count++;
      end
    end
    abits = cam_addr_bits(cam_entries);
    for (int b = 0; b < int'(abits); b++) seen[int'(cam_entries)+b] = count != 0 && lowest[b];
    seen[int'(cam_entries)+int'(abits)] = count != 0;
    seen[int'(cam_entries)+int'(abits)+1] = count > 1;
    expected = cam_expect(item.desc.cam_mode, item.addr, DEPTH_W'(cam_entries));
    if (seen !== expected)
      fail($sformatf(
           "%s: search %s at %0d expects %h, a good CAM answers %h",
           where,
           item.desc.cam_mode.name(),
           item.addr,
           expected,
           seen
           ));
    cover_searches++;
    if (count != 0) cover_hits++;
  endfunction

  function automatic bit cam_all_invalid();
    for (int e = 0; e < int'(cam_entries); e++) if (cam_valid[e]) return 1'b0;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Expected stream
  // ==========================================================================

  typedef struct {
    sno_seq_op_t op;
    int unsigned index;
  } cam_item_t;

  cam_item_t stream[$];

  function automatic cam_item_t make_item(int unsigned run, int unsigned element, int unsigned step,
                                          bit write, bit complement, bit valid, sno_cam_mode_e mode,
                                          int unsigned addr, bit flip, int unsigned index);
    cam_item_t item;
    item.op                = '0;
    item.op.valid          = 1'b1;
    item.op.we             = write;
    item.op.addr           = ADDR_W'(addr);
    item.op.row            = ROW_W'(addr);
    item.op.desc.bg        = run < 2 ? BG_INTRA : BG_SOLID;
    item.op.desc.intra_k   = run < 2 ? 4'd1 : 4'd0;
    item.op.desc.invert    = (run % 2 == 1) ^ complement;
    item.op.desc.wmask     = WMASK_ALL;
    item.op.desc.cam_valid = write && valid;
    item.op.desc.cam_mode  = write ? CAM_ALL : mode;
    item.op.desc.cam_flip  = flip;
    item.op.element        = ELEM_W'(element);
    item.op.op             = OPIDX_W'(step);
    item.op.pair           = PAIR_W'(run);
    item.op.bg             = item.op.desc.bg;
    item.op.pass           = PASS_NORMAL;
    item.index             = index;
    return item;
  endfunction

  function automatic void push(int unsigned run, int unsigned element, int unsigned step, bit write,
                               bit complement, bit valid, sno_cam_mode_e mode, int unsigned addr,
                               bit flip, int unsigned index);
    stream.push_back(make_item(run, element, step, write, complement, valid, mode, addr, flip, index
                     ));
  endfunction

  // CAM-ML as the table of the algorithm lists it
  function automatic void build_stream(int unsigned n, int unsigned w);
    stream = {};
    for (int unsigned run = 0; run < 4; run++) begin
      for (int unsigned i = 0; i < n; i++) push(run, 0, 0, 1, 0, 1, CAM_ALL, i, 0, i);
      push(run, 1, 0, 0, 0, 0, CAM_ALL, 0, 0, 0);
      for (int unsigned b = 0; b < w; b++) push(run, 2, 0, 0, 0, 0, CAM_NONE, b, 1, b);
      if (run < 2) continue;
      for (int unsigned i = 0; i < n; i++) begin
        push(run, 3, 0, 1, 1, 1, CAM_ALL, i, 0, i);
        push(run, 3, 1, 0, 1, 0, CAM_LOW, i, 0, i);
        if (i + 1 < n) push(run, 3, 2, 0, 0, 0, CAM_HIGH, i + 1, 0, i);
        else push(run, 3, 2, 0, 0, 0, CAM_NONE, i, 0, i);
      end
      for (int i = int'(n) - 1; i >= 0; i--) begin
        push(run, 4, 0, 1, 0, 1, CAM_ALL, i, 0, i);
        push(run, 4, 1, 0, 0, 0, CAM_HIGH, i, 0, i);
        if (i > 0) push(run, 4, 2, 0, 1, 0, CAM_LOW, i - 1, 0, i);
        else push(run, 4, 2, 0, 1, 0, CAM_NONE, i, 0, i);
      end
      for (int unsigned i = 0; i < n; i++) begin
        push(run, 5, 0, 1, 0, 0, CAM_ALL, i, 0, i);
        if (i + 1 < n) push(run, 5, 1, 0, 0, 0, CAM_HIGH, i + 1, 0, i);
        else push(run, 5, 1, 0, 0, 0, CAM_NONE, i, 0, i);
      end
    end
    stream[$].op.last = 1'b1;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  function automatic string flags_mismatch(bit search);
    string text;
    text = "";
    if (op_check !== search) text = {text, " check"};
    if (op_bira !== 1'b0) text = {text, " bira"};
    if (op_first !== 1'b1 || op_last !== 1'b1) text = {text, " first/last"};
    if (op_sweep !== op.addr) text = {text, " sweep"};
    if (op.pair_addr !== '0 || op.pair_desc !== '0) text = {text, " pair fields"};
    return text;
  endfunction

  task automatic check_item(cam_item_t item, int unsigned position, string name);
    string text;
    text = op_mismatch(op, item.op);
    if (op.valid) text = {text, flags_mismatch(!item.op.we)};
    if (text != "") begin
      fail($sformatf(
           "%s item %0d run %0d element %0d op %0d index %0d: mismatch in%s (seen valid %0b we %0b addr %0d element %0d op %0d pair %0d desc %h last %0b)",
           name,
           position,
           item.op.pair,
           item.op.element,
           item.op.op,
           item.index,
           text,
           op.valid,
           op.we,
           op.addr,
           op.element,
           op.op,
           op.pair,
           op.desc,
           op.last
           ));
    end
    if (op.valid) cam_apply(op, name);
  endtask

  task automatic check_resume(cam_item_t item, string where);
    if (resume_pair_each[sel] !== item.op.pair || resume_element_each[sel] !== item.op.element ||
        resume_repeat_each[sel] !== '0 || resume_op_each[sel] !== item.op.op ||
        resume_sweep_each[sel] !== ADDR_W'(item.index))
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
           item.index
           ));
  endtask

  // ==========================================================================
  // Collar run
  // ==========================================================================

  // hold_at and abort_at name the stream position ahead of which the hold or
  // abort is applied (0 aborts in the load cycle). done_abort aborts after
  // the last operation instead.
  typedef struct {
    int          hold_at;
    int unsigned hold_cycles;
    bit          hold_restart;
    int          abort_at;
    bit          abort_held;
    bit          done_abort;
    bit          sweep_noise;
  } run_plan_t;

  localparam run_plan_t PLAN_PLAIN = '{
      hold_at: -1,
      hold_cycles: 0,
      hold_restart: 0,
      abort_at: -1,
      abort_held: 0,
      done_abort: 0,
      sweep_noise: 0
  };

  int unsigned cover_holds;
  int unsigned cover_element_holds;
  int unsigned cover_sweeps;
  int unsigned cover_sweep_noise;
  int unsigned cover_full_runs;

  // The invalidate sweep: one idle cycle for the abort, then n writes of
  // cam_valid 0 at entries 0 to n-1, one per cycle, with the all-zero word
  // (solid, not inverted) and the pair of the interrupted run, then done. Hold, restart and a second abort are driven
  // through it when noise is asked for and must change nothing.
  task automatic check_sweep(int unsigned run, bit noise, string name);
    cam_item_t item;
    if (op.valid) fail($sformatf("%s: operation in the cycle after the abort", name));
    if (!restore || !busy || done) fail($sformatf("%s: sweep not flagged after the abort", name));
    for (int unsigned i = 0; i < cam_entries; i++) begin
      if (noise) begin
        hold         = $urandom_range(0, 1);
        abort        = $urandom_range(0, 3) == 0;
        restart[sel] = $urandom_range(0, 3) == 0;
        if (hold || abort || restart[sel]) cover_sweep_noise++;
      end
      @(negedge clk);
      item = make_item(run, SWEEP_ELEMENT, 0, 1, 0, 0, CAM_ALL, i, 0, i);
      item.op.desc.bg      = BG_SOLID;
      item.op.desc.intra_k = 4'd0;
      item.op.desc.invert  = 1'b0;
      item.op.bg           = BG_SOLID;
      check_item(item, i, {name, " sweep"});
      if (!busy || !restore || done)
        fail($sformatf("%s: busy or restore low, or done, in the sweep", name));
    end
    hold    = 1'b0;
    abort   = 1'b0;
    restart = '0;
    @(negedge clk);
    if (op.valid) fail($sformatf("%s: operation after the sweep", name));
    if (!done || busy || restore)
      fail($sformatf("%s: done low, busy or restore after the sweep", name));
    if (!cam_all_invalid()) fail($sformatf("%s: a valid entry is left after the sweep", name));
    cover_sweeps++;
    $display("tb_seq_cam: %s: sweep of %0d entries", name, cam_entries);
  endtask

  task automatic run_collar(int unsigned ctrl, int unsigned local_index, bit transp,
                            run_plan_t plan, string name);
    sno_collar_cfg_t entry;
    cam_item_t       item;
    int unsigned     position;
    int unsigned     first_cycle;
    int unsigned     issued;
    longint unsigned first_at;
    longint unsigned last_at;
    bit              gap;
    entry       = CFG.collar[collar_index(ctrl, local_index, CFG)];
    cam_entries = int'(entry.depth);
    cam_width   = int'(entry.width);
    cam_fill_random();
    build_stream(cam_entries, cam_width);
    if (stream.size() != 20 * cam_entries + 4 * cam_width + 4)
      fail($sformatf("%s: the model lists %0d operations", name, stream.size()));

    sel                = ctrl;
    transparent        = transp;
    collar             = COLLAR_W'(local_index);
    collar_start[ctrl] = 1'b1;
    @(negedge clk);
    collar_start = '0;

    // A transparent session gives pair_na and issues nothing.
    if (transp) begin
      repeat (6) begin
        if (op.valid) fail($sformatf("%s: operation in a transparent session", name));
        if (done) break;
        @(negedge clk);
      end
      if (!done || busy || restore) fail($sformatf("%s: no done in a transparent session", name));
      if (pair_na !== 1'b1) fail($sformatf("%s: pair_na low in a transparent session", name));
      transparent = 1'b0;
      @(negedge clk);
      return;
    end

    // Abort in the load cycle, before any operation
    if (plan.abort_at == 0) begin
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      check_sweep(0, plan.sweep_noise, name);
      return;
    end

    first_cycle = 1;
    while (!op.valid && !done && first_cycle <= START_LATENCY + 2) begin
      @(negedge clk);
      first_cycle++;
    end
    if (first_cycle != START_LATENCY)
      fail($sformatf(
           "%s: first operation %0d cycles after start, expected %0d",
           name,
           first_cycle,
           START_LATENCY
           ));

    position = 0;
    issued   = 0;
    gap      = 1'b0;
    first_at = cycles;
    last_at  = cycles;
    while (position < stream.size()) begin
      item = stream[position];
      check_item(item, position, name);
      if (!op.valid) gap = 1'b1;
      else begin
        issued++;
        last_at = cycles;
      end
      if (restore || pair_na || interact_na || !busy || done)
        fail($sformatf(
             "%s: restore, pair_na, interact_na or done set, or busy low, at item %0d",
             name,
             position
             ));
      position++;

      // Hold ahead of the next operation, with a restart pulse that must
      // act as a plain resume
      if (int'(position) == plan.hold_at && position < stream.size()) begin
        hold = 1'b1;
        repeat (plan.hold_cycles) begin
          @(negedge clk);
          if (op.valid) fail($sformatf("%s: operation issued under hold", name));
          if (!busy || done) fail($sformatf("%s: busy low or done under hold", name));
          check_resume(stream[position], name);
          if (plan.hold_restart) restart[sel] = 1'b1;
        end
        restart = '0;
        cover_holds++;
        if (stream[position].op.element != stream[position-1].op.element) cover_element_holds++;
        if (!plan.abort_held || plan.abort_at != plan.hold_at) hold = 1'b0;
        // A hold gap in the issue is expected, so the gap check restarts.
        first_at = cycles + 1;
        issued   = 0;
      end

      // Abort ahead of the next operation, under hold when asked for
      if (int'(position) == plan.abort_at && position < stream.size()) begin
        hold  = plan.abort_held;
        abort = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        check_sweep(stream[position].op.pair, plan.sweep_noise, name);
        hold = 1'b0;
        return;
      end
      @(negedge clk);
    end

    // Completion: every operation in consecutive cycles, done next
    if (plan.hold_at < 0) begin
      if (gap || issued != stream.size() || last_at - first_at + 1 != issued)
        fail($sformatf(
             "%s: %0d operations over %0d cycles, expected %0d without a gap",
             name,
             issued,
             last_at - first_at + 1,
             stream.size()
             ));
      cover_full_runs++;
    end
    if (op.valid) fail($sformatf("%s: operation issued after the last one", name));
    if (!done) fail($sformatf("%s: done low in the cycle after the last operation", name));
    if (busy || restore) fail($sformatf("%s: busy or restore after the last operation", name));
    if (pair_na !== 1'b0) fail($sformatf("%s: pair_na set", name));
    if (!cam_all_invalid()) fail($sformatf("%s: a valid entry is left after CAM-ML", name));

    // An abort after the last operation starts no sweep and drops done.
    if (plan.done_abort) begin
      abort = 1'b1;
      @(negedge clk);
      abort = 1'b0;
      repeat (4) begin
        if (op.valid || done || busy || restore)
          fail($sformatf("%s: operation, done, busy or restore after a late abort", name));
        @(negedge clk);
      end
    end
    @(negedge clk);
  endtask

  // Position of the first operation of an element of a run
  function automatic int position_of(int unsigned run, int unsigned element, int unsigned step,
                                     int unsigned index);
    foreach (stream[p]) begin
      if (stream[p].op.pair == PAIR_W'(run) && stream[p].op.element == ELEM_W'(element) &&
          stream[p].op.op == OPIDX_W'(step) && stream[p].index == index)
        return p;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Every CAM geometry of the build, whatever the pair list holds, and a
  // transparent session
  task automatic test_cam();
    run_plan_t plan;
    pair_count = 5'd0;
    run_collar(0, 0, 1'b0, PLAN_PLAIN, "CAM 16x8, no pair");
    set_pairs('{pair_word(2, 1, 0, 1'b1, 1'b1), pair_word(1, 5, 4, 1'b0, 1'b0),
              pair_word(5, 0, 0, 1'b0, 1'b0)});
    run_collar(0, 0, 1'b0, PLAN_PLAIN, "CAM 16x8, March and SIGNATURE pairs");
    run_collar(1, 0, 1'b0, PLAN_PLAIN, "CAM 48x9");
    run_collar(1, 1, 1'b0, PLAN_PLAIN, "CAM 128x144");
    run_collar(1, 1, 1'b1, PLAN_PLAIN, "CAM 128x144, transparent");
    run_collar(0, 0, 1'b1, PLAN_PLAIN, "CAM 16x8, transparent");
    run_collar(0, 0, 1'b0, PLAN_PLAIN, "CAM 16x8 after a transparent session");

    // The repeat-read filter does not apply, and restart acts as a resume.
    read_copies_m1 = 2'd3;
    run_collar(1, 0, 1'b0, PLAN_PLAIN, "CAM 48x9, four reads a group");
    build_stream(48, 9);
    plan              = PLAN_PLAIN;
    plan.hold_at      = position_of(2, 3, 0, 0);
    plan.hold_cycles  = 4;
    plan.hold_restart = 1'b1;
    run_collar(1, 0, 1'b0, plan, "CAM 48x9, restart at M4");
    read_copies_m1 = '0;

    // Held at each element change of a solid run and inside M3 and M5
    build_stream(16, 8);
    for (int unsigned element = 1; element < 6; element++) begin
      plan             = PLAN_PLAIN;
      plan.hold_at     = position_of(3, element, 0, element == 4 ? 15 : 0);
      plan.hold_cycles = 1 + element;
      run_collar(0, 0, 1'b0, plan, $sformatf("CAM 16x8, held at element %0d", element));
    end
    build_stream(16, 8);
    plan             = PLAN_PLAIN;
    plan.hold_at     = position_of(0, 2, 0, 5);
    plan.hold_cycles = 3;
    run_collar(0, 0, 1'b0, plan, "CAM 16x8, held in M3");
    build_stream(16, 8);
    plan             = PLAN_PLAIN;
    plan.hold_at     = position_of(2, 4, 2, 7);
    plan.hold_cycles = 2;
    run_collar(0, 0, 1'b0, plan, "CAM 16x8, held in M5");
    build_stream(16, 8);
    plan             = PLAN_PLAIN;
    plan.hold_at     = stream.size() - 1;
    plan.hold_cycles = 5;
    run_collar(0, 0, 1'b0, plan, "CAM 16x8, held before the last operation");
    $display("tb_seq_cam: CAM-ML runs done, %0d errors", errors);
  endtask

  // Aborts at every phase, then a whole run
  task automatic test_abort();
    run_plan_t plan;
    pair_count    = 5'd1;
    plan          = PLAN_PLAIN;
    plan.abort_at = 0;
    run_collar(0, 0, 1'b0, plan, "CAM 16x8, aborted in the load cycle");
    plan.abort_at = 1;
    run_collar(0, 0, 1'b0, plan, "CAM 16x8, aborted after the first write");
    build_stream(48, 9);
    plan.abort_at = position_of(1, 2, 0, 4);
    run_collar(1, 0, 1'b0, plan, "CAM 48x9, aborted in M3 of 1010");
    plan.abort_at    = position_of(2, 3, 1, 20);
    plan.sweep_noise = 1'b1;
    run_collar(1, 0, 1'b0, plan, "CAM 48x9, aborted in M4 with noise in the sweep");
    build_stream(128, 144);
    plan             = PLAN_PLAIN;
    plan.abort_at    = position_of(3, 4, 2, 64);
    plan.abort_held  = 1'b1;
    plan.hold_at     = plan.abort_at;
    plan.hold_cycles = 3;
    plan.sweep_noise = 1'b1;
    run_collar(1, 1, 1'b0, plan, "CAM 128x144, aborted under hold in M5");
    build_stream(16, 8);
    plan          = PLAN_PLAIN;
    plan.abort_at = stream.size() - 1;
    run_collar(0, 0, 1'b0, plan, "CAM 16x8, aborted before the last operation");
    plan            = PLAN_PLAIN;
    plan.done_abort = 1'b1;
    run_collar(0, 0, 1'b0, plan, "CAM 16x8, aborted after the last operation");
    run_collar(0, 0, 1'b0, PLAN_PLAIN, "CAM 16x8 after aborts");
    $display("tb_seq_cam: aborts done, %0d errors", errors);
  endtask

  // Random collars, holds and aborts
  task automatic test_rand(int unsigned trials);
    run_plan_t plan;
    int unsigned ctrl;
    int unsigned local_index;
    int unsigned choice;
    sno_collar_cfg_t entry;
    for (int unsigned trial = 0; trial < trials; trial++) begin
      choice      = $urandom_range(0, 2);
      ctrl        = choice == 0 ? 0 : 1;
      local_index = choice == 2 ? 1 : 0;
      entry       = CFG.collar[collar_index(ctrl, local_index, CFG)];
      build_stream(int'(entry.depth), int'(entry.width));
      pair_count     = 5'($urandom_range(0, 3));
      read_copies_m1 = 2'($urandom_range(0, 3));
      plan           = PLAN_PLAIN;
      if ($urandom_range(0, 1) == 1) begin
        plan.hold_at      = $urandom_range(1, stream.size() - 1);
        plan.hold_cycles  = $urandom_range(1, 6);
        plan.hold_restart = $urandom_range(0, 1);
      end
      if ($urandom_range(0, 2) != 0) begin
        plan.abort_at    = $urandom_range(0, stream.size() - 1);
        plan.abort_held  = plan.abort_at == plan.hold_at;
        plan.sweep_noise = $urandom_range(0, 1);
      end else begin
        plan.done_abort = $urandom_range(0, 1);
      end
      run_collar(ctrl, local_index, $urandom_range(0, 7) == 0, plan, $sformatf(
                 "random %0d (collar %0d.%0d, hold %0d, abort %0d)",
                 trial,
                 ctrl,
                 local_index,
                 plan.hold_at,
                 plan.abort_at
                 ));
    end
    read_copies_m1 = '0;
    $display("tb_seq_cam: %0d random runs done, %0d errors", trials, errors);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    string       test;
    int unsigned trials;
    errors              = 0;
    cover_searches      = 0;
    cover_hits          = 0;
    cover_holds         = 0;
    cover_element_holds = 0;
    cover_sweeps        = 0;
    cover_sweep_noise   = 0;
    cover_full_runs     = 0;
    if (!$value$plusargs("test=%s", test)) test = "all";
    if (!$value$plusargs("trials=%d", trials)) trials = 40;
    reset_dut();
    if (test == "all" || test == "cam") test_cam();
    if (test == "all" || test == "abort") test_abort();
    if (test == "all" || test == "rand") test_rand(trials);
    $display(
        "tb_seq_cam: seen %0d searches (%0d with a hit), %0d whole runs, %0d holds (%0d at an element change), %0d sweeps, %0d noisy sweep cycles",
        cover_searches, cover_hits, cover_full_runs, cover_holds, cover_element_holds,
        cover_sweeps, cover_sweep_noise);
    if ((test == "all" || test == "cam") &&
        (cover_searches == 0 || cover_hits == 0 || cover_full_runs == 0 ||
         cover_element_holds == 0))
      fail("CAM-ML runs missed searches, hits, whole runs or holds at an element change");
    if ((test == "all" || test == "abort") && (cover_sweeps == 0 || cover_sweep_noise == 0))
      fail("abort runs missed sweeps or noise in a sweep");
    if (test == "rand" && cover_sweeps == 0) fail("random runs missed sweeps");
    if (errors == 0) $display("PASS tb_seq_cam %s: %0d cycles", test, cycles);
    else $fatal(1, "FAIL tb_seq_cam %s: %0d errors", test, errors);
    $finish;
  end

endmodule
