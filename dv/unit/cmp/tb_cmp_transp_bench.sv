// ============================================================================
// tb_cmp_transp_bench.sv : comparator signature path against a MISR model
// ============================================================================

module tb_cmp_transp_bench #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    parameter int unsigned       IDX = 0
) (
    input  logic clk,
    input  logic rst_n,
    output logic done_o,
    output int   errors_o
);

  import sno_pkg::*;
  import tb_sno_ref_pkg::*;
  import tb_cmp_pkg::*;

  localparam int unsigned COLLARS = int'(CFG.collars_per_ctrl);

  // Widest collar of the build rounded up to a multiple of 16, at least 32
  function automatic int unsigned build_misr_width();
    int unsigned widest;
    widest = 32;
    for (int unsigned index = 0; index < CFG.num_ctrl * CFG.collars_per_ctrl; index++) begin
      if (int'(CFG.collar[index].width) > widest) widest = int'(CFG.collar[index].width);
    end
    return (widest + 15) / 16 * 16;
  endfunction

  localparam int unsigned M = build_misr_width();

  // ==========================================================================
  // Comparator
  // ==========================================================================

  logic                           clear;
  logic                           collar_start;
  logic          [  COLLAR_W-1:0] collar;
  sno_seq_op_t                    issue;
  sno_tbus_rsp_t                  tbus_rsp;
  logic                           pop;
  logic                           pop_valid;
  sno_fail_rec_t                  pop_rec;
  logic                           pop_hit;
  logic          [           5:0] fifo_count;
  logic          [   COUNT_W-1:0] fail_count;
  logic          [   COUNT_W-1:0] overflow_count;
  logic          [   COUNT_W-1:0] pop_count;
  logic                           fail_valid;
  sno_fail_rec_t                  fail_rec;
  logic          [    DATA_W-1:0] fail_syndrome;
  logic                           busy;
  logic                           fail_seen;
  logic                           sig_valid;
  logic          [  COLLAR_W-1:0] sig_collar;
  logic          [    PAIR_W-1:0] sig_pair;
  sno_bg_e                        sig_bg;
  logic          [MISR_MAX_W-1:0] sig_pred;
  logic          [MISR_MAX_W-1:0] sig_seen;

  // Transparent reads are never checked one by one, and no read of a
  // transparent session belongs to a repeat group.
  sno_cmp #(
      .CFG(CFG),
      .IDX(IDX)
  ) u_dut (
      .clk_i           (clk),
      .rst_n_i         (rst_n),
      .clear_i         (clear),
      .collar_start_i  (collar_start),
      .collar_i        (collar),
      .issue_i         (issue),
      .tbus_rsp_i      (tbus_rsp),
      .issue_check_i   (1'b0),
      .issue_first_i   (1'b1),
      .issue_last_i    (1'b1),
      .pop_i           (pop),
      .pop_valid_o     (pop_valid),
      .pop_rec_o       (pop_rec),
      .pop_hit_o       (pop_hit),
      .fifo_count_o    (fifo_count),
      .fail_count_o    (fail_count),
      .overflow_count_o(overflow_count),
      .pop_count_o     (pop_count),
      .fail_valid_o    (fail_valid),
      .fail_rec_o      (fail_rec),
      .fail_syndrome_o (fail_syndrome),
      .busy_o          (busy),
      .fail_seen_o     (fail_seen),
      .sig_valid_o     (sig_valid),
      .sig_collar_o    (sig_collar),
      .sig_pair_o      (sig_pair),
      .sig_bg_o        (sig_bg),
      .sig_pred_o      (sig_pred),
      .sig_seen_o      (sig_seen)
  );

  // ==========================================================================
  // Stimulus items
  // ==========================================================================

  typedef enum {
    ITEM_IDLE,
    ITEM_READ,
    ITEM_WRITE
  } item_kind_e;

  // One cycle of issue. A read returns its word a with the flip pattern
  // applied and the fault bits in error.
  typedef struct {
    item_kind_e kind;
    sno_pass_e  pass;
    bit         first;
    bit         last;
    bit         flip;
    word_t      content;
    word_t      error;
  } item_t;

  // The pair whose passes are being issued
  typedef struct {
    logic [PAIR_W-1:0] index;
    sno_bg_e           bg;
    int unsigned       intra_k;
    bit                port_b;
  } pair_t;

  typedef struct {
    int            due;
    sno_fail_rec_t rec;
    word_t         pred;
    word_t         seen;
  } expect_t;

  typedef struct {
    bit                  valid;
    logic [COLLAR_W-1:0] collar;
    logic [PAIR_W-1:0]   pair;
    sno_bg_e             bg;
    word_t               pred;
    word_t               seen;
  } sig_model_t;

  fifo_model     model;
  item_t         items        [$];
  pair_t         pair;
  word_t         response     [int];
  expect_t       expected     [$];
  int            read_ends    [$];
  int            cycle;
  int            errors;
  bit            last_pop;
  bit            last_hit;
  sno_fail_rec_t last_popped;
  bit            seen_model;
  sig_model_t    sig_model;
  word_t         state_model;
  word_t         pred_model;
  int            last_test_end;

  // Coverage of the run
  int            pairs_clean;
  int            pairs_failed;
  int            records_checked;
  int            overflow_records;
  int            pass_joins;
  int            cut_passes;
  int            restore_reads;
  int            stray_reads;
  int            intra_pairs;
  int            collar_pairs [MAX_COLLARS_PER_CTRL];

  function automatic void fail(string message);
    errors++;
    $error("cmp %0d cycle %0d: %s", IDX, cycle, message);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  function automatic sno_collar_cfg_t geometry(int unsigned index);
    return CFG.collar[IDX*COLLARS+index];
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int unsigned chunk = 0; chunk < DATA_W; chunk += 16) word[chunk+:16] = 16'($urandom);
    return word;
  endfunction

  // One to three bits, or a random burst, below the width
  function automatic word_t corruption(int unsigned width);
    word_t word;
    word = '0;
    if ($urandom_range(0, 3) == 0) word = random_word() & width_mask(width);
    while (word == '0) begin
      repeat ($urandom_range(1, 3)) word[$urandom_range(0, width-1)] = 1'b1;
    end
    return word;
  endfunction

  function automatic word_t flip_of(bit flip);
    return flip ? transp_flip(pair.bg, pair.intra_k, int'(geometry(collar).width)) : '0;
  endfunction

  // ==========================================================================
  // One cycle: drive, settle, check, update the reference
  // ==========================================================================

  task automatic step(input item_t item, input bit pop_in, input bit clear_in = 1'b0,
                      input bit start_in = 1'b0);
    sno_collar_cfg_t geom;
    sno_seq_op_t     op;
    word_t           data;
    word_t           word;
    expect_t         entry;
    bit              fail_now;
    bit              busy_model;
    bit              hit;
    sno_fail_rec_t   popped;
    geom = geometry(collar);
    @(negedge clk);

    // Operation in S2. Fields that a signature record must not carry are
    // random.
    op = '0;
    if (item.kind != ITEM_IDLE) begin
      op.valid           = 1'b1;
      op.we              = item.kind == ITEM_WRITE;
      op.addr            = ADDR_W'($urandom);
      op.row             = ROW_W'($urandom);
      op.col             = COL_W'($urandom);
      op.desc.bg         = pair.bg;
      op.desc.intra_k    = 4'(pair.intra_k);
      op.desc.row_parity = 1'($urandom);
      op.desc.col_parity = 1'($urandom);
      op.desc.invert     = item.flip;
      op.desc.wmask      = WMASK_ALL;
      op.desc.mirror_en  = 1'($urandom);
      op.desc.transp     = item.pass != PASS_NORMAL;
      op.desc.origin     = item.pass == PASS_TEST || item.pass == PASS_RESTORE ? 1'($urandom) : 1'b0;
      op.element         = ELEM_W'($urandom);
      op.op              = OPIDX_W'($urandom);
      op.pair            = pair.index;
      op.bg              = pair.bg;
      op.main_b          = pair.port_b;
      op.last            = 1'($urandom);
      op.pass            = item.pass;
      op.pass_first      = item.first;
      op.pass_last       = item.last;
    end

    // Read data in S4+RL, and the reference signature in issue order
    if (item.kind == ITEM_READ) begin
      data = item.content ^ flip_of(item.flip) ^ item.error;
      // The bits above the width must be ignored.
      if ($urandom_range(0, 3) == 0) data |= random_word() & ~width_mask(geom.width);
      response[cycle+2+int'(geom.latency)] = data;
      read_ends.push_back(cycle + 5 + int'(geom.latency));
      if (item.pass == PASS_RESTORE) restore_reads++;
      if (item.pass == PASS_PREDICT || item.pass == PASS_TEST) begin
        word = (data ^ flip_of(item.flip)) & width_mask(geom.width);
        if (item.first) state_model = '0;
        state_model = misr_next(state_model, word, M);
        if (item.first && last_test_end == cycle - 1) pass_joins++;
        if (item.last && item.pass == PASS_PREDICT) pred_model = state_model;
        if (item.last && item.pass == PASS_TEST) begin
          last_test_end = cycle;
          if (state_model != pred_model) begin
            entry.due           = cycle + 5 + int'(geom.latency);
            entry.rec           = '0;
            entry.rec.signature = 1'b1;
            entry.rec.collar    = collar;
            entry.rec.pair      = pair.index;
            entry.rec.bg        = pair.bg;
            entry.rec.port      = pair.port_b;
            entry.pred          = pred_model;
            entry.seen          = state_model;
            expected.push_back(entry);
            pairs_failed++;
          end else begin
            pairs_clean++;
          end
          if (pair.bg == BG_INTRA) intra_pairs++;
        end
      end
    end

    issue    = op;
    tbus_rsp = '0;
    if (response.exists(cycle)) begin
      tbus_rsp.rvalid = 1'b1;
      tbus_rsp.rdata  = response[cycle];
      response.delete(cycle);
    end
    pop          = pop_in;
    clear        = clear_in;
    collar_start = start_in;
    #1;

    // Signature record in the record stage of the last test read
    fail_now = expected.size() != 0 && expected[0].due == cycle;
    if (expected.size() != 0 && expected[0].due < cycle) fail("an expected record never came");
    if (fail_valid !== fail_now)
      fail($sformatf("fail_valid %b, expected %b", fail_valid, fail_now));
    if (fail_now) begin
      entry = expected.pop_front();
      records_checked++;
      if (model.records.size() == FIFO_DEPTH && !pop_in) overflow_records++;
      if (fail_rec !== entry.rec) fail($sformatf("record %p, expected %p", fail_rec, entry.rec));
      if (!sig_model.valid) begin
        sig_model.valid  = 1'b1;
        sig_model.collar = entry.rec.collar;
        sig_model.pair   = entry.rec.pair;
        sig_model.bg     = entry.rec.bg;
        sig_model.pred   = entry.pred;
        sig_model.seen   = entry.seen;
      end
    end

    // First mismatching pair since the clear, zero above M
    if (sig_valid !== sig_model.valid || sig_collar !== sig_model.collar ||
        sig_pair !== sig_model.pair || sig_bg !== sig_model.bg ||
        sig_pred !== MISR_MAX_W'(sig_model.pred) || sig_seen !== MISR_MAX_W'(sig_model.seen))
      fail($sformatf(
           "signature outputs valid %b collar %0d pair %0d bg %0d pred %h seen %h, expected %p",
           sig_valid,
           sig_collar,
           sig_pair,
           sig_bg,
           sig_pred,
           sig_seen,
           sig_model
           ));

    // Registered outputs show the cycle before
    if (pop_valid !== last_pop || pop_hit !== last_hit || pop_rec !== last_popped)
      fail($sformatf(
           "pop valid %b hit %b record %p, expected %b %b %p",
           pop_valid,
           pop_hit,
           pop_rec,
           last_pop,
           last_hit,
           last_popped
           ));
    if (32'(fifo_count) != model.records.size() || fail_count != model.fails ||
        overflow_count != model.overflows || pop_count != model.pops)
      fail($sformatf(
           "counts fifo %0d fail %0d overflow %0d pop %0d, expected %0d %0d %0d %0d",
           fifo_count,
           fail_count,
           overflow_count,
           pop_count,
           model.records.size(),
           model.fails,
           model.overflows,
           model.pops
           ));
    if (fail_seen !== seen_model)
      fail($sformatf("fail_seen %b, expected %b", fail_seen, seen_model));

    // A read is in flight from its issue to its record stage
    while (read_ends.size() != 0 && read_ends[0] < cycle) void'(read_ends.pop_front());
    busy_model = read_ends.size() != 0;
    if (busy !== busy_model) fail($sformatf("busy %b, expected %b", busy, busy_model));

    // Reference update
    hit = model.step(pop_in, fail_now && !clear_in, fail_now ? entry.rec : sno_fail_rec_t'('0),
                     popped);
    last_pop    = pop_in;
    last_hit    = hit;
    last_popped = popped;
    if (clear_in) begin
      model.clear();
      sig_model = '{valid: 1'b0, bg: BG_SOLID, default: '0};
    end
    if (start_in) seen_model = 1'b0;
    else if (fail_now) seen_model = 1'b1;
    cycle++;
  endtask

  function automatic item_t idle_item();
    return '{kind: ITEM_IDLE, pass: PASS_NORMAL, content: '0, error: '0, default: 1'b0};
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) step(idle_item(), 1'b0);
  endtask

  task automatic drain();
    while (read_ends.size() != 0 || expected.size() != 0) step(idle_item(), 1'b0);
    idle(2);
  endtask

  task automatic start_collar(int unsigned index);
    drain();
    collar = COLLAR_W'(index);
    step(idle_item(), 1'b0, 1'b0, 1'b1);
    idle(2);
  endtask

  task automatic clear_all();
    drain();
    step(idle_item(), 1'b0, 1'b1);
    idle(1);
  endtask

  // ==========================================================================
  // Pairs
  // ==========================================================================

  // Solid, or an intra-word pattern whose flip mask is not zero on the collar
  function automatic pair_t random_pair();
    pair_t       drawn;
    int unsigned width;
    width         = int'(geometry(collar).width);
    drawn.index   = PAIR_W'($urandom);
    drawn.port_b  = 1'($urandom);
    drawn.bg      = BG_SOLID;
    drawn.intra_k = 0;
    if ($urandom_range(0, 1) == 0) begin
      drawn.bg = BG_INTRA;
      do drawn.intra_k = $urandom_range(1, 8); while ((1 << (drawn.intra_k - 1)) >= width);
    end
    return drawn;
  endfunction

  function automatic item_t read_item(sno_pass_e pass, bit first, bit last, bit flip,
                                      word_t content, word_t error);
    return '{
        kind: ITEM_READ,
        pass: pass,
        first: first,
        last: last,
        flip: flip,
        content: content,
        error: error
    };
  endfunction

  function automatic item_t write_item(bit flip);
    return '{kind: ITEM_WRITE, pass: PASS_TEST, flip: flip, content: '0, error: '0, default: 1'b0};
  endfunction

  // A restore or plain read with random data and pass flags, which the
  // signature must ignore wherever it comes
  function automatic item_t stray_item();
    int unsigned width;
    width = int'(geometry(collar).width);
    return read_item($urandom_range(0, 1) ? PASS_RESTORE : PASS_NORMAL, 1'($urandom),
                     1'($urandom), 1'($urandom), random_word() & width_mask(width),
                     $urandom_range(0, 1) ? corruption(width) : '0);
  endfunction

  // The stream a sequencer issues for one pair: the prediction pass reads
  // every word, then the test pass reads the same words with flips, writes
  // and the idle cycles of its spacing rule between them. A fault hits the
  // test read numbered bad. A test pass cut off after cut reads has no last
  // read and is followed by a restore sweep. Stray reads are mixed in at
  // random places.
  task automatic issue_pair(int reads, int bad = -1, int cut = -1, int pop_percent = 0,
                            int strays = 0);
    word_t       contents[$];
    int unsigned width;
    int          test_reads;
    width      = int'(geometry(collar).width);
    pair       = random_pair();
    test_reads = cut >= 0 ? cut : reads;
    collar_pairs[collar]++;
    items.delete();
    for (int read = 0; read < reads; read++) begin
      contents.push_back(random_word() & width_mask(width));
      items.push_back(read_item(PASS_PREDICT, read == 0, read == reads - 1, 1'b0, contents[read],
                                '0));
    end
    for (int read = 0; read < test_reads; read++) begin
      if (read != 0) begin
        repeat ($urandom_range(0, 3)) begin
          if ($urandom_range(0, 1) == 0) items.push_back(idle_item());
          else items.push_back(write_item(1'($urandom)));
        end
      end
      items.push_back(read_item(PASS_TEST, read == 0, read == reads - 1, 1'($urandom),
                                contents[read], read == bad ? corruption(width) : '0));
    end
    if (cut >= 0) begin
      cut_passes++;
      for (int read = 0; read < reads; read++) begin
        items.push_back(read_item(PASS_RESTORE, read == 0, read == reads - 1, 1'($urandom),
                                  random_word() & width_mask(width),
                                  $urandom_range(0, 1) ? corruption(width) : '0));
        repeat (int'(geometry(collar).latency)) items.push_back(idle_item());
        items.push_back(write_item(1'b0));
      end
    end
    repeat (strays) items.insert($urandom_range(0, items.size()), stray_item());
    stray_reads += strays;
    foreach (items[index]) step(items[index], $urandom_range(0, 99) < pop_percent);
  endtask

  task automatic pops(int count);
    repeat (count) step(idle_item(), 1'b1);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned first_pair;
    process::self().srandom($urandom + IDX * 7919 + M);
    model = new();
    model.clear();
    cycle            = 0;
    errors           = 0;
    last_pop         = 1'b0;
    last_hit         = 1'b0;
    last_popped      = '0;
    seen_model       = 1'b0;
    sig_model        = '{valid: 1'b0, bg: BG_SOLID, default: '0};
    state_model      = '0;
    pred_model       = '0;
    last_test_end    = -10;
    pairs_clean      = 0;
    pairs_failed     = 0;
    records_checked  = 0;
    overflow_records = 0;
    pass_joins       = 0;
    cut_passes       = 0;
    restore_reads    = 0;
    stray_reads      = 0;
    intra_pairs      = 0;
    foreach (collar_pairs[index]) collar_pairs[index] = 0;
    pair         = '{index: '0, bg: BG_SOLID, intra_k: 0, port_b: 1'b0};
    done_o       = 1'b0;
    errors_o     = 0;
    clear        = 1'b0;
    collar_start = 1'b0;
    collar       = '0;
    issue        = '0;
    tbus_rsp     = '0;
    pop          = 1'b0;
    @(posedge rst_n);
    idle(2);

    // Every collar: a fault-free pair makes no record, a fault makes one
    // record and the first one sets the signature outputs
    for (int unsigned index = 0; index < COLLARS; index++) begin
      start_collar(index);
      step(idle_item(), 1'b0, 1'b1);
      issue_pair($urandom_range(1, 24));
      drain();
      if (fail_count != 0 || sig_valid) fail("a fault-free pair made a record");
      issue_pair($urandom_range(4, 24), $urandom_range(0, 3));
      drain();
      if (fail_count != 1 || fifo_count != 1 || !sig_valid || sig_collar != COLLAR_W'(index))
        fail($sformatf("one fault made %0d records, signature valid %b", fail_count, sig_valid));
      first_pair = sig_pair;
      issue_pair($urandom_range(1, 24), $urandom_range(0, 0));
      drain();
      if (fail_count != 2 || sig_pair != PAIR_W'(first_pair))
        fail("a second mismatching pair did not make its own record or changed the signature");
      pops(3);
    end

    // Back-to-back pairs, passes joined without an idle cycle, with pops
    for (int unsigned index = 0; index < COLLARS; index++) begin
      start_collar(index);
      repeat (12) begin
        int draw;
        draw = $urandom_range(0, 9);
        if (draw < 4) issue_pair($urandom_range(1, 16), -1, -1, 30, $urandom_range(0, 2));
        else if (draw < 8)
          issue_pair($urandom_range(1, 16), $urandom_range(0, 15), -1, 30, $urandom_range(0, 2));
        else issue_pair($urandom_range(2, 16), $urandom_range(0, 1), 1, 30);
      end
      drain();
      pops(FIFO_DEPTH + 2);
    end

    // A cut-off test pass, its restore sweep and stray reads inside fault-free
    // pairs change nothing
    start_collar(COLLARS - 1);
    clear_all();
    repeat (4) issue_pair($urandom_range(3, 12), 0, 2);
    repeat (6) issue_pair($urandom_range(1, 12), -1, -1, 0, $urandom_range(1, 6));
    drain();
    if (fail_count != 0 || sig_valid) fail("restore or stray reads made a record");

    // Signature fails past a full FIFO are counted as overflow
    clear_all();
    repeat (FIFO_DEPTH + 3) issue_pair($urandom_range(1, 3), 0);
    drain();
    if (fifo_count != 6'(FIFO_DEPTH) || overflow_count != 3 || fail_count != FIFO_DEPTH + 3)
      fail($sformatf(
           "full FIFO: fifo %0d overflow %0d fail %0d", fifo_count, overflow_count, fail_count));
    pops(FIFO_DEPTH + 2);

    // A clear empties the signature outputs
    clear_all();
    if (sig_valid || sig_pred != '0 || sig_seen != '0) fail("clear left the signature outputs");

    if (pairs_failed < 40 || pairs_clean < 20 || pass_joins < 40 || cut_passes < 4 ||
        restore_reads < 20 || stray_reads < 20 || overflow_records < 3 || intra_pairs < 20)
      fail($sformatf(
           "too little checked: %0d failing and %0d clean pairs, %0d joined passes, %0d cut passes, %0d restore and %0d stray reads, %0d overflows, %0d intra-word pairs",
           pairs_failed,
           pairs_clean,
           pass_joins,
           cut_passes,
           restore_reads,
           stray_reads,
           overflow_records,
           intra_pairs
           ));
    for (int unsigned index = 0; index < COLLARS; index++) begin
      if (collar_pairs[index] < 10)
        fail($sformatf("collar %0d: only %0d pairs", index, collar_pairs[index]));
    end
    $display(
        "build %0dx%0d cmp %0d, M %0d: %0d failing and %0d clean pairs, %0d records, %0d joined passes, %0d cut passes, %0d restore and %0d stray reads, %0d cycles, %0d errors",
        CFG.num_ctrl, CFG.collars_per_ctrl, IDX, M, pairs_failed, pairs_clean, records_checked,
        pass_joins, cut_passes, restore_reads, stray_reads, cycle, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
