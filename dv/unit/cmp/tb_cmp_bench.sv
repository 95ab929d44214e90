// ============================================================================
// tb_cmp_bench.sv : one comparator with its reference and checks
// ============================================================================

module tb_cmp_bench #(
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

  // ==========================================================================
  // Comparator
  // ==========================================================================

  logic                           clear;
  logic                           collar_start;
  logic          [  COLLAR_W-1:0] collar;
  sno_seq_op_t                    issue;
  sno_tbus_rsp_t                  tbus_rsp;
  logic                           issue_check;
  logic                           issue_first;
  logic                           issue_last;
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
      .issue_check_i   (issue_check),
      .issue_first_i   (issue_first),
      .issue_last_i    (issue_last),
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
  // Reference
  // ==========================================================================

  typedef struct {
    int            due;
    sno_fail_rec_t rec;
    word_t         syndrome;
  } expect_t;

  fifo_model     model;
  pattern        read_pattern;
  word_t         response             [int];
  expect_t       expected             [$];
  int            read_ends            [$];
  int            cycle;
  int            errors;
  int            checked_fails;
  int            checked_pops;
  int            full_meets;
  bit            last_pop;
  bit            last_hit;
  sno_fail_rec_t last_popped;
  bit            seen_model;
  int            percent_corrupt;

  // Repeat-read groups: the reads of a group share one operation, and the
  // record of the group carries the OR of their syndromes.
  bit            group_mode;
  bit            group_check;
  bit            group_first;
  bit            group_last;
  word_t         group_bad;
  word_t         group_or;
  word_t         group_and;
  sno_seq_op_t   group_op;
  int            checked_groups;
  int            checked_intermittent;
  int            quiet_reads;

  // Reads and fail records of each collar, and reads that expect a masked
  // inversion
  int            collar_reads         [MAX_COLLARS_PER_CTRL];
  int            collar_fails         [MAX_COLLARS_PER_CTRL];
  int            masked_reads;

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

  // One to three failing bits, or a random burst, below the width
  function automatic word_t corruption(int unsigned width);
    word_t word;
    word = '0;
    if ($urandom_range(0, 3) == 0) begin
      word = random_word() & width_mask(width);
    end
    while (word == '0) begin
      repeat ($urandom_range(1, 3)) word[$urandom_range(0, width-1)] = 1'b1;
    end
    return word;
  endfunction

  // ==========================================================================
  // One cycle: drive, settle, check, update the reference
  // ==========================================================================

  task automatic step(input bit read, input bit write, input bit corrupt, input bit pop_in,
                      input bit clear_in = 1'b0, input bit start_in = 1'b0, input int row = -1);
    sno_collar_cfg_t geom;
    sno_seq_op_t     op;
    word_t           good;
    word_t           bad;
    expect_t         entry;
    bit              fail_now;
    bit              busy_model;
    bit              hit;
    sno_fail_rec_t   popped;
    geom = geometry(collar);
    @(negedge clk);

    // Operation in S2 and any read data due in S4+RL
    op = '0;
    if (group_mode && !group_first) begin
      op = group_op;
    end else if (read || write) begin
      read_pattern.draw(geom);
      if (row >= 0) read_pattern.row = 12'(row);
      op.valid   = 1'b1;
      op.we      = write;
      op.addr    = ADDR_W'($urandom);
      op.row     = read_pattern.row;
      op.col     = read_pattern.position;
      op.desc    = read_pattern.desc();
      op.element = ELEM_W'($urandom);
      op.op      = OPIDX_W'($urandom);
      op.pair    = PAIR_W'($urandom);
      op.bg      = read_pattern.bg();
      op.main_b  = 1'($urandom);
      op.last    = 1'($urandom);
    end
    if (group_mode) group_op = op;
    if (read) begin
      good = read_pattern.expected(geom);
      if (!group_mode || group_first) collar_reads[collar]++;
      if (read_pattern.invert && read_pattern.wmask() != WMASK_ALL) masked_reads++;
      bad  = group_mode ? group_bad : (corrupt ? corruption(geom.width) : '0);
      // The bits above the width must be ignored.
      if ($urandom_range(0, 4) == 0) good |= random_word() & ~width_mask(geom.width);
      response[cycle+2+int'(geom.latency)] = good ^ bad;
      read_ends.push_back(cycle + 5 + int'(geom.latency));
      if (!group_mode || group_first) begin
        group_or  = '0;
        group_and = '1;
      end
      if (group_mode && !group_check) begin
        bad = '0;
        quiet_reads++;
      end
      group_or |= bad;
      group_and &= bad;
      bad = group_or;
      if (bad != '0 && (!group_mode || group_last)) begin
        int first;
        int last;
        int count;
        first = -1;
        last  = 0;
        count = 0;
        for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
          if (bad[bit_index]) begin
            if (first < 0) first = bit_index;
            last = bit_index;
            count++;
          end
        end
        entry.due              = cycle + 5 + int'(geom.latency);
        entry.syndrome         = bad;
        entry.rec              = '0;
        entry.rec.row          = op.row;
        entry.rec.col          = op.col;
        entry.rec.first_bit    = BIT_W'(first);
        entry.rec.last_bit     = BIT_W'(last);
        entry.rec.bit_count    = BIT_W'(count);
        entry.rec.collar       = collar;
        entry.rec.element      = op.element;
        entry.rec.op           = op.op;
        entry.rec.pair         = op.pair;
        entry.rec.bg           = op.bg;
        entry.rec.port         = op.main_b;
        entry.rec.intermittent = group_or != group_and;
        if (group_mode) checked_groups++;
        if (group_or != group_and) checked_intermittent++;
        expected.push_back(entry);
      end
    end
    issue       = op;
    issue_check = !group_mode || group_check;
    issue_first = !group_mode || group_first;
    issue_last  = !group_mode || group_last;
    tbus_rsp    = '0;
    if (response.exists(cycle)) begin
      tbus_rsp.rvalid = 1'b1;
      tbus_rsp.rdata  = response[cycle];
      response.delete(cycle);
    end
    pop          = pop_in;
    clear        = clear_in;
    collar_start = start_in;
    #1;

    // Fail output in S7+RL
    fail_now = expected.size() != 0 && expected[0].due == cycle;
    if (expected.size() != 0 && expected[0].due < cycle) fail("an expected fail never came");
    if (fail_valid !== fail_now)
      fail($sformatf("fail_valid %b, expected %b", fail_valid, fail_now));
    if (fail_now) begin
      entry = expected.pop_front();
      checked_fails++;
      collar_fails[entry.rec.collar]++;
      if (fail_rec !== entry.rec) fail($sformatf("record %p, expected %p", fail_rec, entry.rec));
      if (fail_syndrome !== entry.syndrome)
        fail($sformatf("syndrome %h, expected %h", fail_syndrome, entry.syndrome));
    end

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
    if (last_pop) checked_pops++;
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

    // Reads outside a transparent pass never reach the signature
    if ({sig_valid, sig_collar, sig_pair, sig_bg, sig_pred, sig_seen} !== '0)
      fail($sformatf(
           "signature outputs set: valid %b pred %h seen %h", sig_valid, sig_pred, sig_seen));

    // A read is in flight from its issue to its record stage
    while (read_ends.size() != 0 && read_ends[0] < cycle) void'(read_ends.pop_front());
    busy_model = read_ends.size() != 0;
    if (busy !== busy_model) fail($sformatf("busy %b, expected %b", busy, busy_model));

    // Reference update
    if (fail_now && model.records.size() == FIFO_DEPTH && pop_in) full_meets++;
    hit = model.step(pop_in, fail_now && !clear_in, fail_now ? entry.rec : sno_fail_rec_t'('0),
                     popped);
    last_pop = pop_in;
    last_hit = hit;
    last_popped = popped;
    if (clear_in) model.clear();
    if (start_in) seen_model = 1'b0;
    else if (fail_now) seen_model = 1'b1;
    cycle++;
  endtask

  task automatic idle(int cycles);
    repeat (cycles) step(1'b0, 1'b0, 1'b0, 1'b0);
  endtask

  task automatic drain();
    while (read_ends.size() != 0 || expected.size() != 0) step(1'b0, 1'b0, 1'b0, 1'b0);
    idle(2);
  endtask

  task automatic start_collar(int unsigned index);
    drain();
    collar = COLLAR_W'(index);
    step(1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    idle(2);
  endtask

  task automatic random_traffic(int cycles, int pop_percent);
    repeat (cycles) begin
      int unsigned draw;
      draw = $urandom_range(0, 99);
      step(draw < 60, draw >= 60 && draw < 80, $urandom_range(0, 99) < percent_corrupt,
           $urandom_range(0, 99) < pop_percent);
    end
  endtask

  task automatic pops(int count);
    repeat (count) step(1'b0, 1'b0, 1'b0, 1'b1);
  endtask

  // One group of reads of one cell, back to back. fails[k] says whether
  // read k mismatches, and same makes every failing read fail the same bits.
  task automatic read_group(int unsigned reads, bit fails[4], bit same, bit check, int pop_percent);
    sno_collar_cfg_t geom;
    word_t           bad;
    geom        = geometry(collar);
    bad         = corruption(geom.width);
    group_mode  = 1'b1;
    group_check = check;
    for (int unsigned read = 0; read < reads; read++) begin
      group_first = read == 0;
      group_last  = read == reads - 1;
      if (!same && read != 0) bad = corruption(geom.width);
      group_bad = fails[read] ? bad : '0;
      step(1'b1, 1'b0, 1'b0, $urandom_range(0, 99) < pop_percent);
    end
    group_mode = 1'b0;
  endtask

  // Random groups of 2 to 4 reads, some quiet, mixed with single reads
  task automatic group_traffic(int groups, int pop_percent);
    repeat (groups) begin
      bit          fails [4];
      int unsigned reads;
      reads = $urandom_range(2, 4);
      foreach (fails[read]) fails[read] = $urandom_range(0, 2) == 0;
      read_group(reads, fails, $urandom_range(0, 1), $urandom_range(0, 4) != 0, pop_percent);
      if ($urandom_range(0, 3) == 0) begin
        step(1'b1, 1'b0, $urandom_range(0, 1), 1'b0);
      end else if ($urandom_range(0, 3) == 0) begin
        step(1'b0, 1'b1, 1'b0, 1'b0);
      end
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned local_list[$];
    process::self().srandom($urandom + IDX * 104729);
    model        = new();
    read_pattern = new();
    model.clear();
    cycle                = 0;
    errors               = 0;
    checked_fails        = 0;
    checked_pops         = 0;
    full_meets           = 0;
    last_pop             = 1'b0;
    last_hit             = 1'b0;
    last_popped          = '0;
    seen_model           = 1'b0;
    percent_corrupt      = 25;
    group_mode           = 1'b0;
    group_check          = 1'b1;
    group_first          = 1'b1;
    group_last           = 1'b1;
    group_bad            = '0;
    group_or             = '0;
    group_and            = '0;
    group_op             = '0;
    checked_groups       = 0;
    checked_intermittent = 0;
    quiet_reads          = 0;
    masked_reads         = 0;
    foreach (collar_reads[index]) begin
      collar_reads[index] = 0;
      collar_fails[index] = 0;
    end
    done_o               = 1'b0;
    errors_o             = 0;
    clear                = 1'b0;
    collar_start         = 1'b0;
    collar               = '0;
    issue                = '0;
    tbus_rsp             = '0;
    pop                  = 1'b0;
    @(posedge rst_n);
    idle(2);

    // Every collar of the controller, with pops mixed in
    for (int unsigned index = 0; index < COLLARS; index++) begin
      start_collar(index);
      random_traffic(150, 20);
      // Back-to-back fails on one row
      repeat (8) step(1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 77);
      random_traffic(50, 60);
    end
    drain();
    pops(40);
    if (fifo_count != 0) fail("FIFO not empty after draining pops");

    // Overflow with exact counts, then pop and fail together while full
    step(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    start_collar(8);
    repeat (45) step(1'b1, 1'b0, 1'b1, 1'b0);
    drain();
    if (fifo_count != 6'(FIFO_DEPTH) || overflow_count != 13 || fail_count != 45)
      fail($sformatf(
           "overflow: fifo %0d overflow %0d fail %0d", fifo_count, overflow_count, fail_count));
    repeat (20) step(1'b1, 1'b0, 1'b1, 1'b1);
    repeat (10) step(1'b0, 1'b0, 1'b0, 1'b1);
    drain();
    repeat (3) step(1'b1, 1'b0, 1'b1, 1'b0);
    random_traffic(100, 10);
    drain();
    pops(FIFO_DEPTH + 4);

    // Clear with records and counts standing
    start_collar(0);
    random_traffic(80, 5);
    repeat (3) step(1'b1, 1'b0, 1'b1, 1'b0);
    drain();
    if (fifo_count == 0 || fail_count == 0) fail("nothing stood before the clear");
    step(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    idle(1);
    if (fifo_count != 0 || fail_count != 0 || overflow_count != 0 || pop_count != 0)
      fail("clear left records or counts");
    pops(2);

    // Repeat-read groups: a cell failing one read in three is one record
    // marked intermittent, a cell failing all three the same way is not
    start_collar(2);
    step(1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
    repeat (6) begin
      int unsigned intermittent_before;
      intermittent_before = checked_intermittent;
      read_group(3, '{1'b0, 1'b1, 1'b0, 1'b0}, 1'b1, 1'b1, 0);
      read_group(3, '{1'b1, 1'b1, 1'b1, 1'b0}, 1'b1, 1'b1, 0);
      read_group(3, '{1'b0, 1'b0, 1'b0, 1'b0}, 1'b1, 1'b1, 0);
      read_group(3, '{1'b1, 1'b1, 1'b1, 1'b0}, 1'b1, 1'b0, 0);
      drain();
      if (checked_intermittent != intermittent_before + 1)
        fail("one read in three did not give exactly one intermittent record");
    end
    if (fail_count != 12 || fifo_count != 12)
      fail($sformatf(
           "merged groups counted %0d fails, %0d records, expected 12", fail_count, fifo_count));
    pops(FIFO_DEPTH);
    start_collar(7);
    group_traffic(120, 15);
    drain();
    pops(FIFO_DEPTH + 2);

    // Long random run over a few collars
    percent_corrupt = 50;
    local_list = '{0, 4, 8, 11, 14};
    foreach (local_list[entry]) begin
      if (local_list[entry] < COLLARS) begin
        start_collar(local_list[entry]);
        random_traffic(400, 12);
      end
    end
    drain();

    if (checked_groups < 60 || checked_intermittent < 20 || quiet_reads < 20)
      fail($sformatf(
           "too few groups checked: %0d group records, %0d intermittent, %0d quiet reads",
           checked_groups,
           checked_intermittent,
           quiet_reads
           ));
    if (checked_fails < 300 || checked_pops < 100 || full_meets < 10 || masked_reads < 100)
      fail($sformatf(
           "too little checked: %0d fails, %0d pops, %0d pops meeting a full FIFO, %0d masked reads",
           checked_fails,
           checked_pops,
           full_meets,
           masked_reads
           ));
    for (int unsigned index = 0; index < COLLARS; index++) begin
      if (collar_reads[index] < 100 || collar_fails[index] < 10)
        fail($sformatf(
             "collar %0d (RL %0d, width %0d): %0d reads and %0d fail records checked",
             index,
             geometry(index).latency,
             geometry(index).width,
             collar_reads[index],
             collar_fails[index]
             ));
    end
    $display(
        "build %0dx%0d cmp %0d: %0d fail records (%0d groups, %0d intermittent), %0d masked reads, %0d pops, %0d pop and fail meetings at full, %0d cycles, %0d errors",
        CFG.num_ctrl, CFG.collars_per_ctrl, IDX, checked_fails, checked_groups,
        checked_intermittent, masked_reads, checked_pops, full_meets, cycle, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
