// ============================================================================
// tb_cmp_cam_bench.sv : one comparator on CAM searches and reads
// ============================================================================

module tb_cmp_cam_bench #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_CAM,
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
  localparam logic [MAX_COLLARS-1:0] CAMS = cam_collars(CFG);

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

  typedef enum int {
    OP_IDLE,
    OP_WRITE,
    OP_READ,
    OP_SEARCH
  } kind_e;

  // One operation as the sequencer would issue it
  typedef struct {
    kind_e         kind;
    sno_cam_mode_e mode;
    int unsigned   index;
    sno_desc_t     desc;
    int unsigned   element;
    int unsigned   op;
    int unsigned   pair;
    sno_bg_e       bg;
  } cam_op_t;

  typedef struct {
    int            due;
    sno_fail_rec_t rec;
    word_t         syndrome;
  } expect_t;

  fifo_model     model;
  pattern        read_pattern;
  word_t         response        [int];
  expect_t       expected        [$];
  int            read_ends       [$];
  int            cycle;
  int            errors;
  int            checked_fails;
  int            checked_pops;
  bit            last_pop;
  bit            last_hit;
  sno_fail_rec_t last_popped;
  bit            seen_model;
  int            percent_corrupt;
  int            searches;
  int            bad_searches;
  int            reads;
  int            cam_records;
  int            edge_cases      [string];

  function automatic void fail(string message);
    errors++;
    $error("cam cmp %0d cycle %0d: %s", IDX, cycle, message);
    if ($test$plusargs("stop_on_fail")) $fatal(1, "stopped at the first failure");
  endfunction

  function automatic sno_collar_cfg_t geometry(int unsigned index);
    return CFG.collar[IDX*COLLARS+index];
  endfunction

  function automatic bit is_cam(int unsigned index);
    return CAMS[IDX*COLLARS+index];
  endfunction

  function automatic word_t random_word();
    word_t word;
    for (int unsigned chunk = 0; chunk < DATA_W; chunk += 16) word[chunk+:16] = 16'($urandom);
    return word;
  endfunction

  function automatic int unsigned address_bits(int unsigned entries);
    int unsigned bits;
    bits = 0;
    while ((1 << bits) < entries) bits++;
    return bits;
  endfunction

  // Response word of a good CAM, built entry by entry
  function automatic word_t cam_word(sno_cam_mode_e mode, int unsigned index,
                                     int unsigned entries);
    word_t       word;
    int          lowest;
    int unsigned count;
    int unsigned bits;
    bit          member;
    word   = '0;
    lowest = -1;
    count  = 0;
    bits   = address_bits(entries);
    for (int unsigned entry = 0; entry < entries; entry++) begin
      case (mode)
        CAM_ALL:  member = 1'b1;
        CAM_LOW:  member = entry <= index;
        CAM_HIGH: member = entry >= index;
        default:  member = 1'b0;
      endcase
      if (member) begin
        word[entry] = 1'b1;
        if (lowest < 0) lowest = int'(entry);
        count++;
      end
    end
    if (lowest > 0) begin
      for (int unsigned b = 0; b < bits; b++) word[entries+b] = lowest[b];
    end
    word[entries+bits]   = count != 0;
    word[entries+bits+1] = count > 1;
    return word;
  endfunction

  function automatic int unsigned compare_width(int unsigned index);
    sno_collar_cfg_t geom;
    geom = geometry(index);
    if (is_cam(index)) return int'(geom.depth) + address_bits(int'(geom.depth)) + 2;
    return int'(geom.width);
  endfunction

  // One to three wrong bits or a burst below the compare width. A wrong
  // match line alone is drawn often, because it is the usual CAM fault.
  function automatic word_t corruption(int unsigned width);
    word_t word;
    word = '0;
    if ($urandom_range(0, 3) == 0) word = random_word() & width_mask(width);
    while (word == '0) begin
      repeat ($urandom_range(1, 3)) word[$urandom_range(0, width-1)] = 1'b1;
    end
    return word;
  endfunction

  function automatic void count_edge(string name);
    if (edge_cases.exists(name)) edge_cases[name]++;
    else edge_cases[name] = 1;
  endfunction

  // ==========================================================================
  // One cycle: drive, settle, check, update the reference
  // ==========================================================================

  task automatic step(input cam_op_t item, input bit corrupt, input bit pop_in,
                      input bit clear_in = 1'b0, input bit start_in = 1'b0);
    sno_collar_cfg_t geom;
    sno_seq_op_t     op;
    word_t           good;
    word_t           bad;
    expect_t         entry;
    bit              fail_now;
    bit              busy_model;
    bit              hit;
    sno_fail_rec_t   popped;
    int unsigned     width;
    geom  = geometry(collar);
    width = compare_width(collar);
    @(negedge clk);

    // Operation in S2; row and column carry noise on a CAM collar, because
    // the record must take the index from the address field
    op = '0;
    if (item.kind != OP_IDLE) begin
      op.valid   = 1'b1;
      op.we      = item.kind == OP_WRITE;
      op.element = ELEM_W'(item.element);
      op.op      = OPIDX_W'(item.op);
      op.pair    = PAIR_W'(item.pair);
      op.bg      = item.bg;
      if (item.kind == OP_READ) begin
        read_pattern.draw(geom);
        op.addr   = ADDR_W'($urandom);
        op.row    = read_pattern.row;
        op.col    = read_pattern.position;
        op.desc   = read_pattern.desc();
        op.bg     = read_pattern.bg();
        op.main_b = 1'($urandom);
      end else begin
        op.addr = ADDR_W'(item.index);
        op.row  = ROW_W'($urandom);
        op.col  = COL_W'($urandom);
        op.desc = item.desc;
      end
    end

    if (item.kind == OP_READ || item.kind == OP_SEARCH) begin
      if (item.kind == OP_SEARCH) begin
        good = cam_word(item.mode, item.index, int'(geom.depth));
        searches++;
        if (corrupt) bad_searches++;
      end else begin
        good = read_pattern.expected(geom);
        reads++;
      end
      bad = corrupt ? corruption(width) : '0;
      // Bits above the compare width must be ignored
      if ($urandom_range(0, 3) == 0) good |= random_word() & ~width_mask(width);
      response[cycle+2+int'(geom.latency)] = good ^ bad;
      read_ends.push_back(cycle + 5 + int'(geom.latency));
      if (bad != '0) begin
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
        entry.due           = cycle + 5 + int'(geom.latency);
        entry.syndrome      = bad;
        entry.rec           = '0;
        entry.rec.cam       = item.kind == OP_SEARCH;
        entry.rec.row       = item.kind == OP_SEARCH ? ROW_W'(item.index) : op.row;
        entry.rec.col       = item.kind == OP_SEARCH ? '0 : op.col;
        entry.rec.first_bit = BIT_W'(first);
        entry.rec.last_bit  = BIT_W'(last);
        entry.rec.bit_count = BIT_W'(count);
        entry.rec.collar    = collar;
        entry.rec.element   = op.element;
        entry.rec.op        = op.op;
        entry.rec.pair      = op.pair;
        entry.rec.bg        = op.bg;
        entry.rec.port      = op.main_b;
        expected.push_back(entry);
      end
    end

    issue       = op;
    issue_check = 1'b1;
    issue_first = 1'b1;
    issue_last  = 1'b1;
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

    // Fail output in S7+SL
    fail_now = expected.size() != 0 && expected[0].due == cycle;
    if (expected.size() != 0 && expected[0].due < cycle) fail("an expected fail never came");
    if (fail_valid !== fail_now)
      fail($sformatf("fail_valid %b, expected %b", fail_valid, fail_now));
    if (fail_now) begin
      entry = expected.pop_front();
      checked_fails++;
      if (entry.rec.cam) cam_records++;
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
    if (last_pop && last_hit) checked_pops++;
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
    if ({sig_valid, sig_collar, sig_pair, sig_bg, sig_pred, sig_seen} !== '0)
      fail("signature outputs set outside a signature pass");

    while (read_ends.size() != 0 && read_ends[0] < cycle) void'(read_ends.pop_front());
    busy_model = read_ends.size() != 0;
    if (busy !== busy_model) fail($sformatf("busy %b, expected %b", busy, busy_model));

    // Reference update
    hit = model.step(pop_in, fail_now && !clear_in, fail_now ? entry.rec : sno_fail_rec_t'('0),
                     popped);
    last_pop    = pop_in;
    last_hit    = hit;
    last_popped = popped;
    if (clear_in) model.clear();
    if (start_in) seen_model = 1'b0;
    else if (fail_now) seen_model = 1'b1;
    cycle++;
  endtask

  function automatic cam_op_t idle_op();
    cam_op_t item;
    item.kind    = OP_IDLE;
    item.mode    = CAM_NONE;
    item.index   = 0;
    item.desc    = '0;
    item.element = 0;
    item.op      = 0;
    item.pair    = 0;
    item.bg      = BG_SOLID;
    return item;
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) step(idle_op(), 1'b0, 1'b0);
  endtask

  task automatic drain();
    while (read_ends.size() != 0 || expected.size() != 0) step(idle_op(), 1'b0, 1'b0);
    idle(2);
  endtask

  task automatic pops(int count);
    repeat (count) step(idle_op(), 1'b0, 1'b1);
  endtask

  task automatic start_collar(int unsigned index);
    drain();
    collar = COLLAR_W'(index);
    step(idle_op(), 1'b0, 1'b0, 1'b0, 1'b1);
    idle(2);
  endtask

  // ==========================================================================
  // Operations
  // ==========================================================================

  // Word W of CAM-ML run 0 to 3: 0101, 1010, zeros, ones
  function automatic sno_desc_t word_desc(int unsigned run, bit complement);
    sno_desc_t desc;
    desc         = '0;
    desc.bg      = run < 2 ? BG_INTRA : BG_SOLID;
    desc.intra_k = run < 2 ? 4'd1 : 4'd0;
    desc.invert  = run[0] ^ complement;
    return desc;
  endfunction

  function automatic cam_op_t search(sno_cam_mode_e mode, int index, int unsigned run,
                                     bit complement, int unsigned element, int unsigned op,
                                     int unsigned entries);
    cam_op_t item;
    item       = idle_op();
    item.kind  = OP_SEARCH;
    item.desc  = word_desc(run, complement);
    item.pair  = run;
    item.bg    = item.desc.bg;
    item.element = element;
    item.op    = op;
    // LOW(-1) and HIGH(n) go out as NONE at the index of the operation
    if ((mode == CAM_LOW && index < 0) || (mode == CAM_HIGH && index >= int'(entries))) begin
      mode  = CAM_NONE;
      index = index < 0 ? 0 : int'(entries) - 1;
    end
    item.mode          = mode;
    item.index         = index;
    item.desc.cam_mode = mode;
    return item;
  endfunction

  function automatic cam_op_t write(int unsigned entry, int unsigned run, bit complement,
                                    bit valid, int unsigned element);
    cam_op_t item;
    item                = idle_op();
    item.kind           = OP_WRITE;
    item.desc           = word_desc(run, complement);
    item.desc.cam_valid = valid;
    item.index          = entry;
    item.pair           = run;
    item.bg             = item.desc.bg;
    item.element        = element;
    return item;
  endfunction

  // A random search with the edges of each pattern drawn often
  function automatic cam_op_t random_search(int unsigned entries, int unsigned width);
    cam_op_t     item;
    int unsigned index;
    int unsigned draw;
    draw = $urandom_range(0, 9);
    case ($urandom_range(0, 3))
      0: begin
        item = search(CAM_ALL, 0, $urandom_range(0, 3), 1'b0, 1, 0, entries);
        count_edge("all");
      end
      1: begin
        index = draw == 0 ? 0 : (draw == 1 ? width - 1 : $urandom_range(0, width - 1));
        item = search(CAM_NONE, int'(index), $urandom_range(0, 3), 1'b0, 2, 0, entries);
        item.desc.cam_flip = 1'b1;
        if (index == width - 1) count_edge("none at the top bit");
      end
      2: begin
        index = draw == 0 ? 0 : (draw == 1 ? entries - 1 : $urandom_range(0, entries - 1));
        item = search(CAM_LOW, int'(index), $urandom_range(2, 3), 1'b1, 3, 1, entries);
        if (index == 0) count_edge("low at entry 0");
        if (index == entries - 1) count_edge("low at the last entry");
      end
      default: begin
        index = draw == 0 ? 0 : (draw == 1 ? entries - 1 : $urandom_range(0, entries - 1));
        // HIGH(n) on the bus itself must read as an empty pattern
        if (draw == 2) index = entries;
        item = search(CAM_HIGH, 0, $urandom_range(2, 3), 1'b0, 4, 2, entries);
        item.mode          = CAM_HIGH;
        item.index         = index;
        item.desc.cam_mode = CAM_HIGH;
        if (index == 0) count_edge("high at entry 0");
        if (index == entries - 1) count_edge("high at the last entry");
        if (index == entries) count_edge("high past the last entry");
      end
    endcase
    return item;
  endfunction

  task automatic random_cam_traffic(int cycles, int pop_percent);
    sno_collar_cfg_t geom;
    cam_op_t         item;
    int unsigned     draw;
    geom = geometry(collar);
    repeat (cycles) begin
      draw = $urandom_range(0, 99);
      if (draw < 65) item = random_search(int'(geom.depth), int'(geom.width));
      else if (draw < 85)
        item = write($urandom_range(0, int'(geom.depth) - 1), $urandom_range(0, 3), 1'($urandom),
                     1'($urandom), $urandom_range(0, 5));
      else item = idle_op();
      step(item, item.kind == OP_SEARCH && $urandom_range(0, 99) < percent_corrupt,
           $urandom_range(0, 99) < pop_percent);
    end
  endtask

  task automatic random_reads(int cycles, int pop_percent);
    cam_op_t item;
    repeat (cycles) begin
      item = idle_op();
      if ($urandom_range(0, 3) != 0) item.kind = OP_READ;
      step(item, item.kind == OP_READ && $urandom_range(0, 99) < percent_corrupt,
           $urandom_range(0, 99) < pop_percent);
    end
  endtask

  // CAM-ML in its issue order, one operation a cycle, with the given share
  // of searches answered wrongly. Returns the number of wrong answers.
  task automatic cam_ml(int unsigned corrupt_percent, int pop_percent, output int wrong);
    sno_collar_cfg_t geom;
    cam_op_t         list[$];
    int unsigned     entries;
    int unsigned     width;
    geom    = geometry(collar);
    entries = int'(geom.depth);
    width   = int'(geom.width);
    for (int unsigned run = 0; run < 4; run++) begin
      for (int unsigned i = 0; i < entries; i++) list.push_back(write(i, run, 1'b0, 1'b1, 0));
      list.push_back(search(CAM_ALL, 0, run, 1'b0, 1, 0, entries));
      for (int unsigned b = 0; b < width; b++) begin
        cam_op_t flipped;
        flipped = search(CAM_NONE, int'(b), run, 1'b0, 2, 0, entries);
        flipped.desc.cam_flip = 1'b1;
        list.push_back(flipped);
      end
      if (run >= 2) begin
        for (int i = 0; i < int'(entries); i++) begin
          list.push_back(write(i, run, 1'b1, 1'b1, 3));
          list.push_back(search(CAM_LOW, i, run, 1'b1, 3, 1, entries));
          list.push_back(search(CAM_HIGH, i + 1, run, 1'b0, 3, 2, entries));
        end
        for (int i = int'(entries) - 1; i >= 0; i--) begin
          list.push_back(write(i, run, 1'b0, 1'b1, 4));
          list.push_back(search(CAM_HIGH, i, run, 1'b0, 4, 1, entries));
          list.push_back(search(CAM_LOW, i - 1, run, 1'b1, 4, 2, entries));
        end
        for (int i = 0; i < int'(entries); i++) begin
          list.push_back(write(i, run, 1'b0, 1'b0, 5));
          list.push_back(search(CAM_HIGH, i + 1, run, 1'b0, 5, 1, entries));
        end
      end
    end
    if (list.size() != 20 * entries + 4 * width + 4)
      fail($sformatf("CAM-ML list of %0d operations for %0d x %0d", list.size(), entries, width));
    wrong = 0;
    foreach (list[index]) begin
      bit corrupt;
      corrupt = list[index].kind == OP_SEARCH && $urandom_range(0, 999) < corrupt_percent * 10;
      if (corrupt) wrong++;
      step(list[index], corrupt, $urandom_range(0, 99) < pop_percent);
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    process::self().srandom($urandom + IDX * 7919);
    model        = new();
    read_pattern = new();
    model.clear();
    cycle           = 0;
    errors          = 0;
    checked_fails   = 0;
    checked_pops    = 0;
    last_pop        = 1'b0;
    last_hit        = 1'b0;
    last_popped     = '0;
    seen_model      = 1'b0;
    percent_corrupt = 20;
    searches        = 0;
    bad_searches    = 0;
    reads           = 0;
    cam_records     = 0;
    done_o          = 1'b0;
    errors_o        = 0;
    clear           = 1'b0;
    collar_start    = 1'b0;
    collar          = '0;
    issue           = '0;
    tbus_rsp        = '0;
    pop             = 1'b0;
    @(posedge rst_n);
    idle(2);

    // Every collar: random searches and writes on a CAM, reads elsewhere
    for (int unsigned index = 0; index < COLLARS; index++) begin
      start_collar(index);
      if (is_cam(index)) random_cam_traffic(600, 30);
      else random_reads(200, 30);
    end
    drain();
    pops(FIFO_DEPTH + 4);

    // CAM-ML on each CAM collar: clean, then with wrong answers, each
    // making exactly one record
    for (int unsigned index = 0; index < COLLARS; index++) begin
      if (is_cam(index)) begin
        int          wrong;
        int unsigned fails_before;
        step(idle_op(), 1'b0, 1'b0, 1'b1);
        start_collar(index);
        cam_ml(0, 0, wrong);
        drain();
        if (fail_count != 0 || wrong != 0)
          fail($sformatf("clean CAM-ML on collar %0d gave %0d fails", index, fail_count));
        fails_before = fail_count;
        cam_ml(5, 40, wrong);
        drain();
        if (fail_count != fails_before + wrong)
          fail($sformatf(
               "CAM-ML on collar %0d: %0d wrong searches gave %0d records",
               index,
               wrong,
               fail_count - fails_before
               ));
        if (wrong == 0) fail($sformatf("CAM-ML on collar %0d drew no wrong search", index));
        pops(FIFO_DEPTH + 4);
      end
    end

    // A stuck match line fails every search: the FIFO fills and overflows
    // with exact counts
    for (int unsigned index = 0; index < COLLARS; index++) begin
      if (is_cam(index)) begin
        step(idle_op(), 1'b0, 1'b0, 1'b1);
        start_collar(index);
        repeat (45) begin
          step(random_search(int'(geometry(index).depth), int'(geometry(index).width)), 1'b1,
               1'b0);
        end
        drain();
        if (fifo_count != 6'(FIFO_DEPTH) || overflow_count != 13 || fail_count != 45)
          fail($sformatf(
               "overflow: fifo %0d overflow %0d fail %0d", fifo_count, overflow_count, fail_count));
        pops(FIFO_DEPTH + 2);
        break;
      end
    end

    // Minimum amounts checked
    if (searches < 500 || bad_searches < 80 || cam_records < 80 || checked_pops < 50)
      fail($sformatf(
           "too little checked: %0d searches, %0d wrong, %0d CAM records, %0d pops",
           searches,
           bad_searches,
           cam_records,
           checked_pops
           ));
    foreach (edge_cases[name]) begin
      if (edge_cases[name] < 3) fail($sformatf("edge case %s seen %0d times", name, edge_cases[name]));
    end
    if (edge_cases.num() != 7) fail($sformatf("%0d of 7 edge cases seen", edge_cases.num()));

    $display(
        "build %0dx%0d cam cmp %0d: %0d searches (%0d wrong), %0d reads, %0d records (%0d CAM), %0d pops, %0d cycles, %0d errors",
        CFG.num_ctrl, CFG.collars_per_ctrl, IDX, searches, bad_searches, reads, checked_fails,
        cam_records, checked_pops, cycle, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
