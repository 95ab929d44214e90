// ============================================================================
// tb_cmp_sig_bench.sv : comparator signature passes against a MISR model
// ============================================================================

module tb_cmp_sig_bench #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_ROM,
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

  // Longest ROM pass still run with a cut-off pass and a fault
  localparam int unsigned SHORT_ROM = 2048;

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
  logic          [MISR_MAX_W-1:0] sig_expect;
  logic                           sig_hold;
  logic                           last_valid;
  logic                           last_mismatch;
  logic          [  COLLAR_W-1:0] last_collar;
  logic          [    PAIR_W-1:0] last_pair;
  logic          [MISR_MAX_W-1:0] last_sig;

  // Signature reads are never checked one by one.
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
      .sig_seen_o      (sig_seen),
      .sig_expect_i    (sig_expect),
      .sig_hold_o      (sig_hold),
      .last_valid_o    (last_valid),
      .last_mismatch_o (last_mismatch),
      .last_collar_o   (last_collar),
      .last_pair_o     (last_pair),
      .last_sig_o      (last_sig)
  );

  // ==========================================================================
  // Reference state
  // ==========================================================================

  // One cycle of issue. A read returns its content with the fault bits in
  // error.
  typedef struct {
    bit    read;
    bit    first;
    bit    last;
    word_t content;
    word_t error;
  } item_t;

  // Pair of the pass being issued (0 and port a on a ROM)
  typedef struct {
    logic [PAIR_W-1:0] index;
    bit                port_b;
  } pair_t;

  typedef struct {
    bit                  valid;
    bit                  mismatch;
    logic [COLLAR_W-1:0] collar;
    logic [PAIR_W-1:0]   pair;
    word_t               pred;
    word_t               seen;
  } sig_model_t;

  // A compare due in the record stage of the last read of its pass
  typedef struct {
    int            due;
    bit            mismatch;
    sno_fail_rec_t rec;
    word_t         pred;
    word_t         seen;
  } compare_t;

  fifo_model     model;
  pair_t         pair;
  word_t         response         [int];
  compare_t      compares         [ $];
  int            read_ends        [ $];
  int            hold_ends        [ $];
  word_t         state_model;
  sig_model_t    first_model;
  sig_model_t    last_model;
  bit            seen_model;
  int            cycle;
  int            errors;
  bit            last_pop;
  bit            last_hit;
  sno_fail_rec_t last_popped;
  word_t         image            [];

  // Coverage of the run
  int            rom_matches;
  int            rom_mismatches;
  int            ram_matches;
  int            ram_mismatches;
  int            cut_passes;
  int            gaps;
  int            joined;
  int            overflow_records;
  int            port_b_records;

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

  function automatic word_t one_bit(int unsigned width);
    word_t word;
    word = '0;
    word[$urandom_range(0, width-1)] = 1'b1;
    return word;
  endfunction

  // ==========================================================================
  // One cycle: drive, settle, check, update the reference
  // ==========================================================================

  task automatic step(input item_t item, input bit pop_in, input bit clear_in = 1'b0,
                      input bit start_in = 1'b0);
    sno_collar_cfg_t geom;
    sno_seq_op_t     op;
    word_t           data;
    compare_t        entry;
    bit              fail_now;
    bit              compare_now;
    bit              busy_model;
    bit              hold_model;
    bit              hit;
    sno_fail_rec_t   popped;
    geom = geometry(collar);
    @(negedge clk);

    // Signature read in S2, with the fields the contract leaves at zero
    op = '0;
    if (item.read) begin
      op.valid      = 1'b1;
      op.addr       = ADDR_W'($urandom);
      op.element    = ELEM_W'($urandom_range(0, 1));
      op.pair       = pair.index;
      op.bg         = BG_SOLID;
      op.main_b     = pair.port_b;
      op.pass       = PASS_NORMAL;
      op.pass_first = item.first;
      op.pass_last  = item.last;
      op.signature  = 1'b1;
      data          = item.content ^ item.error;
      // The bits above the width must be ignored.
      if ($urandom_range(0, 3) == 0) data |= random_word() & ~width_mask(geom.width);
      response[cycle+2+int'(geom.latency)] = data;
      read_ends.push_back(cycle + 5 + int'(geom.latency));
      if (item.first) state_model = '0;
      state_model = misr_next(state_model, (item.content ^ item.error) & width_mask(geom.width), M);
      if (item.last) begin
        entry.due = cycle + 5 + int'(geom.latency);
        entry.pred          = geom.port_type == PORT_ROM ? word_t'(geom.rom_signature) :
                                                           word_t'(sig_expect) & width_mask(M);
        entry.seen = state_model;
        entry.mismatch = entry.seen != entry.pred;
        entry.rec = '0;
        entry.rec.signature = 1'b1;
        entry.rec.collar = collar;
        entry.rec.pair = pair.index;
        entry.rec.port = pair.port_b;
        compares.push_back(entry);
        hold_ends.push_back(cycle + 4 + int'(geom.latency));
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

    // Compare results show in the record stage of the last read
    compare_now = compares.size() != 0 && compares[0].due == cycle;
    if (compares.size() != 0 && compares[0].due < cycle) fail("an expected compare never came");
    if (compare_now) begin
      entry = compares.pop_front();
      last_model = '{
          valid: 1'b1,
          mismatch: entry.mismatch,
          collar: entry.rec.collar,
          pair: entry.rec.pair,
          pred: '0,
          seen: entry.seen
      };
      if (entry.mismatch && !first_model.valid) begin
        first_model = '{
            valid: 1'b1,
            mismatch: 1'b1,
            collar: entry.rec.collar,
            pair: entry.rec.pair,
            pred: entry.pred,
            seen: entry.seen
        };
      end
    end
    fail_now = compare_now && entry.mismatch;
    if (fail_valid !== fail_now)
      fail($sformatf("fail_valid %b, expected %b", fail_valid, fail_now));
    if (fail_now) begin
      if (model.records.size() == FIFO_DEPTH && !pop_in) overflow_records++;
      if (entry.rec.port) port_b_records++;
      if (fail_rec !== entry.rec) fail($sformatf("record %p, expected %p", fail_rec, entry.rec));
    end

    // First mismatch since the clear, background 0, zero above M
    if (sig_valid !== first_model.valid || sig_collar !== first_model.collar ||
        sig_pair !== first_model.pair || sig_bg !== BG_SOLID ||
        sig_pred !== MISR_MAX_W'(first_model.pred) || sig_seen !== MISR_MAX_W'(first_model.seen))
      fail($sformatf(
           "first mismatch valid %b collar %0d pair %0d bg %0d pred %h seen %h, expected %p",
           sig_valid,
           sig_collar,
           sig_pair,
           sig_bg,
           sig_pred,
           sig_seen,
           first_model
           ));

    // Last compared pass
    if (last_valid !== last_model.valid || last_mismatch !== last_model.mismatch ||
        last_collar !== last_model.collar || last_pair !== last_model.pair ||
        last_sig !== MISR_MAX_W'(last_model.seen))
      fail($sformatf(
           "last pass valid %b mismatch %b collar %0d pair %0d signature %h, expected %p",
           last_valid,
           last_mismatch,
           last_collar,
           last_pair,
           last_sig,
           last_model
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

    // A read is in flight from its issue to its record stage, and the
    // expected signature is held from the last read's issue to its compare.
    while (read_ends.size() != 0 && read_ends[0] < cycle) void'(read_ends.pop_front());
    while (hold_ends.size() != 0 && hold_ends[0] < cycle) void'(hold_ends.pop_front());
    busy_model = read_ends.size() != 0;
    hold_model = hold_ends.size() != 0;
    if (busy !== busy_model) fail($sformatf("busy %b, expected %b", busy, busy_model));
    if (sig_hold !== hold_model) fail($sformatf("sig_hold %b, expected %b", sig_hold, hold_model));

    // Reference update
    hit = model.step(pop_in, fail_now && !clear_in, fail_now ? entry.rec : sno_fail_rec_t'('0),
                     popped);
    last_pop = pop_in;
    last_hit = hit;
    last_popped = popped;
    if (clear_in) begin
      model.clear();
      first_model = '{default: '0};
      last_model  = '{default: '0};
    end
    if (start_in) seen_model = 1'b0;
    else if (fail_now) seen_model = 1'b1;
    cycle++;
  endtask

  function automatic item_t idle_item();
    return '{read: 1'b0, content: '0, error: '0, default: 1'b0};
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) step(idle_item(), 1'b0);
  endtask

  task automatic drain();
    while (read_ends.size() != 0 || compares.size() != 0) step(idle_item(), 1'b0);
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

  task automatic pops(int count);
    repeat (count) step(idle_item(), 1'b1);
  endtask

  // ==========================================================================
  // Passes
  // ==========================================================================

  // The reference signature of the content read up and then down
  function automatic word_t reference_signature(int unsigned width);
    word_t state;
    state = '0;
    for (int read = 0; read < 2 * image.size(); read++) begin
      state = misr_next(
          state, image[read<image.size()?read : 2*image.size()-1-read] & width_mask(width), M);
    end
    return state;
  endfunction

  // The 2n reads of one pass over image, up and then down. The fault hits
  // read bad. A pass cut off after cut reads has no last read. Random gaps
  // stand for a PAUSE, which holds the MISR.
  task automatic issue_pass(int bad = -1, int cut = -1, int gap_percent = 0, int pop_percent = 0);
    int unsigned width;
    int          reads;
    int          total;
    width = int'(geometry(collar).width);
    reads = 2 * image.size();
    total = cut >= 0 ? cut : reads;
    for (int read = 0; read < total; read++) begin
      item_t item;
      if (read != 0 && $urandom_range(0, 99) < gap_percent) begin
        repeat ($urandom_range(1, 4)) step(idle_item(), $urandom_range(0, 99) < pop_percent);
        gaps++;
      end
      item.read    = 1'b1;
      item.first   = read == 0;
      item.last    = read == reads - 1;
      item.content = image[read < image.size() ? read : reads-1-read];
      item.error   = read == bad ? one_bit(width) : '0;
      step(item, $urandom_range(0, 99) < pop_percent);
    end
    if (cut >= 0) cut_passes++;
  endtask

  function automatic void random_image(int unsigned words, int unsigned width);
    image = new[words];
    foreach (image[word]) image[word] = random_word() & width_mask(width);
  endfunction

  // Image of a ROM collar as the testbench loads it into its macro
  word_t rom_words[MAX_DEPTH];

  function automatic void load_rom(sno_collar_cfg_t geom);
    string path;
    path = $sformatf("dv/tests/cases/rom_d%0d_w%0d.hex", geom.depth, geom.width);
    foreach (rom_words[word]) rom_words[word] = 'x;
    $readmemh(path, rom_words);
    image = new[geom.depth];
    foreach (image[word]) begin
      image[word] = rom_words[word];
      if ($isunknown(image[word]) || (image[word] & ~width_mask(geom.width)) != '0) begin
        fail($sformatf("%s: word %0d missing or too wide", path, word));
        image[word] = '0;
      end
    end
  endfunction

  // ==========================================================================
  // Collars
  // ==========================================================================

  task automatic test_rom(int unsigned index);
    sno_collar_cfg_t geom;
    word_t           expected;
    geom = geometry(index);
    start_collar(index);
    load_rom(geom);
    expected = reference_signature(geom.width);
    if (expected != word_t'(geom.rom_signature))
      fail($sformatf(
           "collar %0d: image signature %h, build constant %h", index, expected, geom.rom_signature
           ));
    pair       = '{index: '0, port_b: 1'b0};
    sig_expect = random_word();

    // The image matches, and a changed read makes one record
    issue_pass(-1, -1, 2, 5);
    rom_matches++;
    drain();
    if (!last_valid || last_mismatch || last_sig != MISR_MAX_W'(expected))
      fail($sformatf(
           "collar %0d: SIG_LAST %h after the image, expected %h", index, last_sig, expected));
    issue_pass($urandom_range(0, 2 * geom.depth - 1), -1, 2, 5);
    rom_mismatches++;
    drain();

    // A pass cut off compares nothing, the pass after it compares as usual
    if (geom.depth <= SHORT_ROM) begin
      issue_pass(0, $urandom_range(1, 2 * geom.depth - 1));
      issue_pass(-1, -1, 5);
      rom_matches++;
      issue_pass($urandom_range(0, 2 * geom.depth - 1));
      rom_mismatches++;
      joined += 2;
      drain();
    end
  endtask

  // SIGNATURE pairs against SIG_EXPECT. The comparator does not know the
  // depth, so short images keep the passes brief.
  task automatic test_ram(int unsigned index);
    sno_collar_cfg_t geom;
    word_t           expected;
    int              kind;
    geom = geometry(index);
    start_collar(index);
    for (int round = 0; round < 6; round++) begin
      random_image($urandom_range(1, 24), geom.width);
      expected = reference_signature(geom.width);
      pair     = '{index: PAIR_W'($urandom), port_b: geom.port_type == PORT_DP && 1'($urandom)};
      // Each kind of pass once, then at random
      kind     = round < 4 ? round : $urandom_range(0, 3);
      case (kind)
        0: begin
          // Expected value off by one bit below M
          sig_expect = MISR_MAX_W'(expected ^ one_bit(M));
          issue_pass(-1, -1, 10, 10);
          ram_mismatches++;
        end
        1: begin
          sig_expect = MISR_MAX_W'(expected);
          issue_pass($urandom_range(0, 2 * image.size() - 1), -1, 10, 10);
          ram_mismatches++;
        end
        2: begin
          sig_expect = MISR_MAX_W'(expected);
          issue_pass(0, $urandom_range(1, 2 * image.size() - 1));
          issue_pass(-1, -1, 10, 10);
          ram_matches++;
          joined++;
        end
        default: begin
          sig_expect = MISR_MAX_W'(expected);
          issue_pass(-1, -1, 10, 10);
          ram_matches++;
        end
      endcase
      drain();
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned ram_collar;
    process::self().srandom($urandom + IDX * 7919 + M);
    model = new();
    model.clear();
    cycle            = 0;
    errors           = 0;
    last_pop         = 1'b0;
    last_hit         = 1'b0;
    last_popped      = '0;
    seen_model       = 1'b0;
    first_model      = '{default: '0};
    last_model       = '{default: '0};
    state_model      = '0;
    rom_matches      = 0;
    rom_mismatches   = 0;
    ram_matches      = 0;
    ram_mismatches   = 0;
    cut_passes       = 0;
    gaps             = 0;
    joined           = 0;
    overflow_records = 0;
    port_b_records   = 0;
    ram_collar       = 0;
    pair             = '{index: '0, port_b: 1'b0};
    done_o           = 1'b0;
    errors_o         = 0;
    clear            = 1'b0;
    collar_start     = 1'b0;
    collar           = '0;
    issue            = '0;
    tbus_rsp         = '0;
    pop              = 1'b0;
    sig_expect       = '0;
    @(posedge rst_n);
    idle(2);

    // Every collar of the controller. A CAM collar runs CAM-ML alone and
    // never a signature pass, so it is left out.
    clear_all();
    for (int unsigned index = 0; index < COLLARS; index++) begin
      if (geometry(index).port_type == PORT_CAM) continue;
      if (geometry(index).port_type == PORT_ROM) test_rom(index);
      else begin
        test_ram(index);
        ram_collar = index;
      end
    end
    if (fail_count != rom_mismatches + ram_mismatches || !sig_valid)
      fail($sformatf(
           "%0d records for %0d mismatching passes", fail_count, rom_mismatches + ram_mismatches));
    pops(FIFO_DEPTH + 2);

    // Signature fails past a full FIFO are counted as overflow. The passes
    // follow each other without a gap, so the expected value stays as it is.
    clear_all();
    start_collar(ram_collar);
    random_image($urandom_range(1, 2), geometry(ram_collar).width);
    sig_expect = MISR_MAX_W'(reference_signature(geometry(ram_collar).width) ^ one_bit(M));
    repeat (FIFO_DEPTH + 3) begin
      issue_pass();
      ram_mismatches++;
      joined++;
    end
    drain();
    if (fifo_count != 6'(FIFO_DEPTH) || overflow_count != 3 || fail_count != FIFO_DEPTH + 3)
      fail($sformatf(
           "full FIFO: fifo %0d overflow %0d fail %0d", fifo_count, overflow_count, fail_count));
    pops(FIFO_DEPTH + 2);

    // A clear empties the first-mismatch and last-pass outputs
    clear_all();
    if (sig_valid || sig_pred != '0 || sig_seen != '0 || last_valid || last_sig != '0)
      fail("clear left the signature outputs");

    if (rom_matches + ram_matches < 5 || rom_mismatches + ram_mismatches < 40 ||
        cut_passes < 2 || gaps < 10 || overflow_records < 3)
      fail($sformatf(
           "too little checked: %0d and %0d matching, %0d and %0d mismatching ROM and RAM passes, %0d cut passes, %0d gaps, %0d overflows",
           rom_matches,
           ram_matches,
           rom_mismatches,
           ram_mismatches,
           cut_passes,
           gaps,
           overflow_records
           ));
    $display(
        "build %0dx%0d cmp %0d, M %0d: %0d and %0d matching, %0d and %0d mismatching ROM and RAM passes, %0d cut, %0d joined, %0d gaps, %0d port b records, %0d cycles, %0d errors",
        CFG.num_ctrl, CFG.collars_per_ctrl, IDX, M, rom_matches, ram_matches, rom_mismatches,
        ram_mismatches, cut_passes, joined, gaps, port_b_records, cycle, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
