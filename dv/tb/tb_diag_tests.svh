// ============================================================================
// tb_diag_tests.svh : top-level diagnosis tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

localparam logic [31:0] DIAG_RESUME = 32'h0000_0100;
localparam logic [31:0] DIAG_RESTART_EN = 32'h0000_0001;

typedef enum {
  DIAG_CELL_SA0,
  DIAG_CELL_SA1,
  DIAG_CELL_FLIP
} diag_cell_kind_e;

// One faulty cell as the comparator sees it: a word address and a bit
typedef struct {
  diag_cell_kind_e kind;
  int unsigned     addr;
  int unsigned     bit_index;
} diag_cell_t;

typedef struct {
  logic [63:0] words;
  int unsigned element;
  int unsigned sweep;
} diag_record_t;

task automatic diag_wait_state(reg_layer regs, int unsigned ctrl, logic [1:0] state,
                               int unsigned max_reads);
  bit          ok;
  logic [31:0] data;
  regs.poll(ctrl_reg(ctrl, CTRL_STATUS), 32'h3, 32'(state), max_reads, ok, data);
  tb_check(ok, $sformatf("controller %0d never reached state %0d, STATUS %h", ctrl, state, data));
endtask

// Plants a fault and returns the word and bit that it hits
function automatic diag_cell_t diag_plant(macro_model mem, fault_kind_e kind, int unsigned row,
                                          int unsigned column);
  diag_cell_t victim;
  mem.add_fault(fault_at(kind, row, column));
  mem.geo.cell_of(row, column, victim.addr, victim.bit_index);
  victim.kind = kind == FAULT_SA0 ? DIAG_CELL_SA0 : (kind == FAULT_SA1 ? DIAG_CELL_SA1 : DIAG_CELL_FLIP);
  return victim;
endfunction

// Records of one uninterrupted pass over the cells, in issue order. A flip
// cell fails every read and is intermittent, a stuck cell fails the reads
// that expect the other value.
function automatic void diag_predict(session_cfg session, int unsigned local_index,
                                     diag_cell_t cells[$], ref diag_record_t records[$]);
  march_gen     gen;
  exp_op_t      op;
  fail_rec_t    rec;
  diag_record_t entry;
  bit           expected_bit;
  bit           fails;
  gen = new(sb.collars[sb.gidx_of(session.ctrl, local_index)].geo, session, local_index);
  records.delete();
  while (!gen.done) begin
    void'(gen.next(op));
    if (op.we) continue;
    foreach (cells[c]) begin
      if (cells[c].addr != op.addr) continue;
      expected_bit = op.data[cells[c].bit_index];
      unique case (cells[c].kind)
        DIAG_CELL_SA0: fails = expected_bit != 1'b0;
        DIAG_CELL_SA1: fails = expected_bit != 1'b1;
        default:       fails = 1'b1;
      endcase
      if (!fails) continue;
      rec.row          = op.row;
      rec.position     = op.position;
      rec.first_bit    = cells[c].bit_index;
      rec.last_bit     = cells[c].bit_index;
      rec.bit_count    = 1;
      rec.collar       = local_index;
      rec.element      = op.element;
      rec.op_index     = op.op_index;
      rec.pair         = op.pair;
      rec.bg           = op.bg;
      rec.port_b       = op.port_b;
      rec.intermittent = cells[c].kind == DIAG_CELL_FLIP;
      entry.words      = fail_words(rec);
      entry.element    = op.element;
      entry.sweep      = op.sweep;
      records.push_back(entry);
    end
  end
endfunction

// Pops count records and compares them with expected[first..]
task automatic diag_pop_compare(reg_layer regs, int unsigned ctrl, diag_record_t expected[$],
                                int unsigned first, int unsigned count, string what);
  logic [31:0] low;
  logic [31:0] high;
  for (int unsigned i = 0; i < count; i++) begin
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
    if (first + i >= expected.size()) begin
      tb_fail($sformatf("%s record %0d: %s, none expected", what, i, fail_string({high, low})));
    end else if ({high, low} !== expected[first+i].words) begin
      tb_fail($sformatf("%s record %0d:\n      seen     %s\n      expected %s", what, i,
                        fail_string({high, low}), fail_string(expected[first+i].words)));
    end
  end
endtask

// Operations of March C- before a position, from its element table
function automatic int unsigned diag_march_cm_ops_before(int unsigned element, int unsigned sweep,
                                                         int unsigned op_index, int unsigned depth);
  int unsigned ops_of[6] = '{1, 2, 2, 2, 2, 1};
  bit          down_of[6] = '{0, 0, 0, 1, 1, 0};
  int unsigned total;
  total = 0;
  for (int unsigned e = 0; e < element; e++) total += ops_of[e] * depth;
  total += ops_of[element] * (down_of[element] ? depth - 1 - sweep : sweep) + op_index;
  return total;
endfunction

// The scoreboard stops following a collar whose operations leave its
// model, which a replay or repeated reads do. The predictions of these
// tests take its place.
function automatic void diag_unwatch(int unsigned gidx);
  sb.collars[gidx].mismatches = sb.mismatch_limit;
endfunction

// ============================================================================
// Stop on the third fail, then resume to the end
// ============================================================================

task automatic test_diag_stop();
  session_cfg  session;
  macro_model  mem;
  logic [31:0] data;
  logic [31:0] point;
  logic [31:0] sweep;
  logic [31:0] fails;
  int unsigned ops_before;
  int unsigned waited;
  apb_regs.lock(8'h01);
  mem = sb.collars[0].mem;

  // Stuck-at map, repairable with the spare rows and column
  mem.add_fault(fault_at(FAULT_SA1, 9, 40));
  mem.add_fault(fault_at(FAULT_SA0, 9, 77));
  mem.add_fault(fault_at(FAULT_SA1, 300, 255));
  mem.add_fault(fault_at(FAULT_SA0, 120, 6));
  session = one_collar(0, 0, '{make_pair(ALG_MARCH_CM)});
  configure(apb_regs, session);
  sb.expect_session(session);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_STOP), 32'h1_0003, ST_ILLEGAL);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_STOP), 32'd3);
  apb_regs.read_check(ctrl_reg(0, CTRL_DIAG_STOP), 32'd3, "DIAG_STOP");
  apb_regs.write(hub(HUB_RUN_START), 32'h1);

  // Diagnosis writes are BUSY while the controller runs
  diag_wait_state(apb_regs, 0, 2'd1, 20);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_STOP), 32'd3, ST_BUSY);

  // Stopped: collar held, in-flight fails recorded, resume point exact
  diag_wait_state(apb_regs, 0, 2'd2, 4000);
  apb_regs.read(ctrl_reg(0, CTRL_FAIL_COUNT), fails);
  apb_regs.read(ctrl_reg(0, CTRL_RESUME_POINT), point);
  apb_regs.read(ctrl_reg(0, CTRL_RESUME_ADDR), sweep);
  tb_check(!sb.collars[0].result_seen, "RESULT sent while the controller is stopped");
  tb_check(fails >= 3 && fails == sb.fail_total(0),
           $sformatf("FAIL_COUNT %0d at the stop, %0d predicted for the operations issued", fails,
                     sb.fail_total(0)));
  ops_before = diag_march_cm_ops_before(point[7:4], sweep[13:0], point[14:12],
                                        sb.collars[0].geo.depth);
  tb_check(point[3:0] == 0 && point[11:8] == 0 && ops_before == sb.collars[0].ops_seen,
           $sformatf("resume point %h/%0d names operation %0d, %0d were issued", point, sweep,
                     ops_before, sb.collars[0].ops_seen));
  wait_cycles(200);
  tb_check(sb.collars[0].ops_seen == ops_before, "operations issued while stopped");
  $display("INFO: stopped after %0d operations with %0d fails, resume point %h sweep %0d",
           ops_before, fails, point, sweep);

  // Writes while stopped
  apb_regs.write(ctrl_reg(0, CTRL_MASK), 32'h1, ST_BUSY);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_CTRL), 32'h0000_0010, ST_ILLEGAL);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_CTRL), 32'h0000_000A, ST_ILLEGAL);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_STOP), 32'd0);
  apb_regs.read_check(ctrl_reg(0, CTRL_STATUS), 32'd2, "STATUS while stopped", 32'h3);

  // The stop is the one idle gap the scoreboard may see in a pass, and
  // March C- has no pause, so every idle cycle so far is the stop's
  tb_check(sb.collars[0].pause_cycles == 0, "pause cycles in a March C- pass");
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_CTRL), DIAG_RESUME);
  waited = 0;
  while (sb.collars[0].ops_seen == ops_before && waited < 1000) begin
    @(posedge clk);
    waited++;
  end
  tb_check(sb.collars[0].ops_seen > ops_before, "no operation after the resume");
  sb.collars[0].pause_cycles = sb.collars[0].idle_cycles;
  $display("INFO: resumed after %0d idle cycles", sb.collars[0].idle_cycles);
  apb_regs.read_check(ctrl_reg(0, CTRL_DIAG_CTRL), 32'd0, "DIAG_CTRL after the resume");

  // Records and counters as in an uninterrupted run
  wait_done(apb_regs, 8'h01, 400000, 500);
  check_results(apb_regs, session);
  check_fifo(apb_regs, 0);
  tb_check(sb.collars[0].result.bira == BIRA_REPAIRABLE, "stuck-at map not repaired");
endtask

// ============================================================================
// Restart from an address before the stop
// ============================================================================

task automatic test_diag_restart();
  session_cfg   session;
  macro_model   mem;
  diag_cell_t   cells        [$];
  diag_record_t expected     [$];
  logic [31:0]  table_before [4];
  logic [31:0]  data;
  logic [31:0]  point;
  logic [31:0]  sweep;
  logic [31:0]  fails;
  logic [31:0]  count;
  int unsigned  element;
  int unsigned  target;
  int unsigned  first_after;
  bit           down;
  apb_regs.lock(8'h01);
  mem = sb.collars[0].mem;

  // Four rows and four IOs, which no allocation covers
  cells.push_back(diag_plant(mem, FAULT_SA1, 5, 17));
  cells.push_back(diag_plant(mem, FAULT_SA0, 100, 200));
  cells.push_back(diag_plant(mem, FAULT_SA1, 37, 3));
  cells.push_back(diag_plant(mem, FAULT_SA0, 200, 130));
  session = one_collar(0, 0, '{make_pair(ALG_MARCH_CM)});
  diag_predict(session, 0, cells, expected);
  tb_check(expected.size() >= 8 && expected.size() <= FIFO_DEPTH,
           $sformatf("%0d records predicted", expected.size()));

  // A normal run first, which checks the prediction against the scoreboard
  run_and_check(apb_regs, session, 400000);
  tb_check(sb.fail_total(0) == expected.size(),
           $sformatf("scoreboard predicts %0d fails, this test %0d", sb.fail_total(0),
                     expected.size()));
  foreach (expected[i]) begin
    if (i < sb.fail_total(0) && fail_words(sb.ctrl_fails[0][i]) !== expected[i].words)
      tb_fail($sformatf("prediction %0d differs from the scoreboard", i));
  end
  for (int w = 0; w < 4; w++) apb_regs.read(hub(HUB_REPAIR_BASE + 12'(4 * w)), table_before[w]);

  // Stop on the fifth fail
  configure(apb_regs, session);
  sb.expect_session(session);
  diag_unwatch(0);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_STOP), 32'd5);
  apb_regs.write(hub(HUB_RUN_START), 32'h1);
  diag_wait_state(apb_regs, 0, 2'd2, 4000);
  apb_regs.read(ctrl_reg(0, CTRL_FAIL_COUNT), fails);
  apb_regs.read(ctrl_reg(0, CTRL_FIFO_COUNT), count);
  apb_regs.read(ctrl_reg(0, CTRL_RESUME_POINT), point);
  apb_regs.read(ctrl_reg(0, CTRL_RESUME_ADDR), sweep);
  tb_check(fails >= 5 && count == fails, $sformatf("at the stop FAIL_COUNT %0d FIFO_COUNT %0d",
                                                   fails, count));
  diag_pop_compare(apb_regs, 0, expected, 0, count, "before the stop");

  // Restart 40 sweep steps before the resume point, in the same element
  element = point[7:4];
  down    = element == 3 || element == 4;
  if (down) target = sweep + 40 < sb.collars[0].geo.depth ? sweep + 40 : sb.collars[0].geo.depth - 1;
  else target = sweep >= 40 ? sweep - 40 : 0;
  first_after = expected.size();
  foreach (expected[i]) begin
    if (first_after == expected.size() &&
        (expected[i].element > element ||
         (expected[i].element == element &&
          (down ? expected[i].sweep <= target : expected[i].sweep >= target))))
      first_after = i;
  end
  $display("INFO: stopped at element %0d sweep %0d after %0d fails, restart at sweep %0d, %0d records replayed",
           element, sweep, fails, target, int'(fails) - int'(first_after));
  tb_check(first_after < fails, "the restart point replays no fail");
  apb_regs.write(ctrl_reg(0, CTRL_RESTART_ELEM), 32'h10, ST_ILLEGAL);
  apb_regs.write(ctrl_reg(0, CTRL_RESTART_ADDR), 32'h4000, ST_ILLEGAL);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_STOP), 32'd0);
  apb_regs.write(ctrl_reg(0, CTRL_RESTART_ELEM), 32'(element));
  apb_regs.write(ctrl_reg(0, CTRL_RESTART_ADDR), 32'(target));
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_CTRL), DIAG_RESTART_EN | DIAG_RESUME);
  wait_done(apb_regs, 8'h01, 400000, 500);

  // No false fail: the records from the restart point on, then the rest
  apb_regs.read(ctrl_reg(0, CTRL_FAIL_COUNT), data);
  apb_regs.read(ctrl_reg(0, CTRL_FIFO_COUNT), count);
  tb_check(data == fails + expected.size() - first_after,
           $sformatf("FAIL_COUNT %0d after the restart, expected %0d", data,
                     fails + expected.size() - first_after));
  tb_check(count == expected.size() - first_after,
           $sformatf("FIFO_COUNT %0d after the restart, expected %0d", count,
                     expected.size() - first_after));
  diag_pop_compare(apb_regs, 0, expected, first_after, count, "after the restart");

  // Diagnostic result, repair table untouched
  tb_check(sb.collars[0].result_seen, "no RESULT after the restart");
  tb_check(sb.collars[0].result.diagnostic, "sideband result not marked diagnostic");
  tb_check(sb.collars[0].result.verdict == VERDICT_FAIL, $sformatf(
           "verdict %s after the restart", sb.collars[0].result.verdict.name()));
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE), data);
  tb_check(data[11] && data[2:0] == VERDICT_FAIL, $sformatf("RESULT register %h", data));
  for (int w = 0; w < 4; w++) begin
    apb_regs.read(hub(HUB_REPAIR_BASE + 12'(4 * w)), data);
    tb_check(data == (table_before[w] | 32'(w == 3 && sb.collars[0].result.held)),
             $sformatf("REPAIR word %0d changed from %h to %h", w, table_before[w], data));
  end

  // DIAG_CTRL keeps the restart enable, so clear it before a normal run
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_CTRL), 32'h0);
  run_and_check(apb_regs, session, 400000);
endtask

// ============================================================================
// Repeat reads with a cell failing one read in three
// ============================================================================

task automatic test_diag_repeat();
  session_cfg   session;
  macro_model   mem;
  diag_cell_t   cells    [$];
  diag_record_t expected [$];
  logic [31:0]  data;
  logic [31:0]  count;
  int unsigned  intermittent;
  longint       cycles;
  apb_regs.lock(8'h01);
  mem = sb.collars[0].mem;
  cells.push_back(diag_plant(mem, FAULT_INTERMITTENT, 44, 21));
  cells.push_back(diag_plant(mem, FAULT_SA1, 310, 90));
  session = one_collar(0, 0, '{make_pair(ALG_MARCH_CM)});
  diag_predict(session, 0, cells, expected);
  intermittent = 0;
  foreach (expected[i]) if (expected[i].words[59]) intermittent++;
  tb_check(intermittent == 5 && expected.size() == 8,
           $sformatf("%0d records predicted, %0d intermittent", expected.size(), intermittent));

  configure(apb_regs, session);
  sb.expect_session(session);
  diag_unwatch(0);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_CTRL), 32'h0000_0006);
  apb_regs.read_check(ctrl_reg(0, CTRL_DIAG_CTRL), 32'h6, "DIAG_CTRL");
  apb_regs.write(hub(HUB_RUN_START), 32'h1);
  wait_done(apb_regs, 8'h01, 800000, 1000);

  // One merged record per read group, counted once
  apb_regs.read(ctrl_reg(0, CTRL_FAIL_COUNT), data);
  apb_regs.read(ctrl_reg(0, CTRL_FIFO_COUNT), count);
  tb_check(data == expected.size() && count == expected.size(),
           $sformatf("FAIL_COUNT %0d FIFO_COUNT %0d, expected %0d", data, count, expected.size()));
  diag_pop_compare(apb_regs, 0, expected, 0, count, "repeat reads");

  // Each read went out three times: 5 writes and 15 reads per word and pass
  cycles = result_cycle[0] - grant_cycle[0];
  tb_check(sb.collars[0].result_seen && !sb.collars[0].result.diagnostic &&
           sb.collars[0].result.bira == BIRA_REPAIRABLE,
           "repeat-read result missing, diagnostic or not repairable");
  tb_check(cycles >= 20 * sb.collars[0].geo.depth, $sformatf(
           "grant to result %0d cycles, below 20n for three reads of each read", cycles));
  $display("INFO: repeat reads R=3, %0d records, %0d intermittent, grant to result %0d cycles",
           expected.size(), intermittent, cycles);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_CTRL), 32'h0);
endtask

// ============================================================================
// Redundancy analysis across a restart
// ============================================================================

// Allocation of an uninterrupted first pass over the cells, from the model
function automatic void diag_bira_predict(session_cfg session, int unsigned local_index,
                                          diag_cell_t cells[$], sno_repair_t granted,
                                          bira_model model);
  march_gen      gen;
  exp_op_t       op;
  word_t         diff;
  macro_geometry geo;
  geo = sb.collars[sb.gidx_of(session.ctrl, local_index)].geo;
  gen = new(geo, session, local_index);
  model.start(granted);
  while (!gen.done) begin
    void'(gen.next(op));
    if (op.we) continue;
    diff = '0;
    foreach (cells[c]) begin
      if (cells[c].addr != op.addr) continue;
      unique case (cells[c].kind)
        DIAG_CELL_SA0: diff[cells[c].bit_index] = op.data[cells[c].bit_index] != 1'b0;
        DIAG_CELL_SA1: diff[cells[c].bit_index] = op.data[cells[c].bit_index] != 1'b1;
        default:       diff[cells[c].bit_index] = 1'b1;
      endcase
    end
    if (diff != '0) model.fail(op.addr >> geo.mux_bits, diff);
  end
  model.finish();
endfunction

typedef logic [31:0] diag_entry_t[4];

function automatic sno_repair_t diag_words_entry(diag_entry_t words);
  sno_repair_t entry;
  entry         = copy_entry('{words[0], words[1], words[2], 32'h0});
  entry.applied = words[3][0];
  entry.status  = sno_bira_e'(words[3][2:1]);
  return entry;
endfunction

function automatic diag_entry_t diag_entry_words(sno_repair_t entry);
  diag_entry_t words;
  for (int w = 0; w < 4; w++) words[w] = repair_word(entry, 2'(w));
  return words;
endfunction

function automatic string diag_entry_string(diag_entry_t words);
  return $sformatf("%h %h %h %h", words[3], words[2], words[1], words[0]);
endfunction

task automatic diag_read_entry(reg_layer regs, logic [15:0] base, output diag_entry_t words);
  for (int w = 0; w < 4; w++) regs.read(base + 16'(4 * w), words[w]);
endtask

// Stop on the fifth fail, restart before the fails of the stop's element,
// run to the end: ALLOC as for an uninterrupted run, fails replayed once
task automatic test_diag_restart_bira();
  session_cfg   session;
  macro_model   mem;
  bira_model    model;
  diag_cell_t   cells        [$];
  diag_record_t expected     [$];
  diag_entry_t  table_before;
  diag_entry_t  table_after;
  diag_entry_t  alloc;
  diag_entry_t  alloc_plain;
  sno_repair_t  predicted;
  logic [31:0]  data;
  logic [31:0]  point;
  logic [31:0]  sweep;
  logic [31:0]  fails;
  logic [31:0]  count;
  int unsigned  element;
  int unsigned  target;
  int unsigned  first_after;
  int unsigned  first_in_element;
  bit           down;
  apb_regs.lock(8'h01);
  mem         = sb.collars[0].mem;
  expect_bira = 1'b1;

  // Row 9 must be repaired by a row, IO 50 by the column, row 300 by the
  // last spare row in the final search
  cells.push_back(diag_plant(mem, FAULT_SA1, 9, 40));
  cells.push_back(diag_plant(mem, FAULT_SA0, 9, 77));
  cells.push_back(diag_plant(mem, FAULT_SA1, 100, 200));
  cells.push_back(diag_plant(mem, FAULT_SA0, 150, 201));
  cells.push_back(diag_plant(mem, FAULT_SA1, 250, 202));
  cells.push_back(diag_plant(mem, FAULT_SA0, 300, 130));
  session = one_collar(0, 0, '{make_pair(ALG_MARCH_CM)});
  diag_predict(session, 0, cells, expected);
  diag_read_entry(apb_regs, hub(HUB_REPAIR_BASE), table_before);
  model = new(CFG);
  diag_bira_predict(session, 0, cells, diag_words_entry(table_before), model);
  predicted = model.entry;
  tb_check(model.status == BIRA_REPAIRABLE && model.new_spares(),
           $sformatf("the model gives BIRA %s for a repairable map", model.status.name()));
  $display("INFO: %0d records predicted, model allocation %s", expected.size(),
           diag_entry_string(diag_entry_words(predicted)));

  // Stop on the fifth fail
  configure(apb_regs, session);
  sb.expect_session(session);
  diag_unwatch(0);
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_STOP), 32'd5);
  apb_regs.write(hub(HUB_RUN_START), 32'h1);
  diag_wait_state(apb_regs, 0, 2'd2, 4000);
  apb_regs.read(ctrl_reg(0, CTRL_FAIL_COUNT), fails);
  apb_regs.read(ctrl_reg(0, CTRL_FIFO_COUNT), count);
  apb_regs.read(ctrl_reg(0, CTRL_RESUME_POINT), point);
  apb_regs.read(ctrl_reg(0, CTRL_RESUME_ADDR), sweep);
  tb_check(fails >= 5 && count == fails, $sformatf("at the stop FAIL_COUNT %0d FIFO_COUNT %0d",
                                                   fails, count));
  diag_pop_compare(apb_regs, 0, expected, 0, count, "before the stop");

  // Restart a few steps before the first fail of the stop's element, so
  // that every fail of that element before the stop is replayed
  element          = point[7:4];
  down             = element == 3 || element == 4;
  first_in_element = expected.size();
  foreach (expected[i]) begin
    if (first_in_element == expected.size() && expected[i].element == element) first_in_element = i;
  end
  if (first_in_element >= fails) target = sweep;
  else if (down) target = expected[first_in_element].sweep + 5 < sb.collars[0].geo.depth ?
                          expected[first_in_element].sweep + 5 : sb.collars[0].geo.depth - 1;
  else target = expected[first_in_element].sweep >= 5 ? expected[first_in_element].sweep - 5 : 0;
  first_after = expected.size();
  foreach (expected[i]) begin
    if (first_after == expected.size() &&
        (expected[i].element > element ||
         (expected[i].element == element &&
          (down ? expected[i].sweep <= target : expected[i].sweep >= target))))
      first_after = i;
  end
  $display("INFO: stopped at element %0d sweep %0d after %0d fails, restart at sweep %0d, %0d records replayed",
           element, sweep, fails, target, int'(fails) - int'(first_after));
  tb_check(int'(fails) - int'(first_after) >= 2, "the restart point replays fewer than two fails");
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_STOP), 32'd0);
  apb_regs.write(ctrl_reg(0, CTRL_RESTART_ELEM), 32'(element));
  apb_regs.write(ctrl_reg(0, CTRL_RESTART_ADDR), 32'(target));
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_CTRL), DIAG_RESTART_EN | DIAG_RESUME);
  wait_done(apb_regs, 8'h01, 400000, 500);

  // Fails before the restart point are not recorded again, those after it are
  apb_regs.read(ctrl_reg(0, CTRL_FAIL_COUNT), data);
  apb_regs.read(ctrl_reg(0, CTRL_FIFO_COUNT), count);
  tb_check(data == fails + expected.size() - first_after,
           $sformatf("FAIL_COUNT %0d after the restart, expected %0d", data,
                     fails + expected.size() - first_after));
  tb_check(count == expected.size() - first_after,
           $sformatf("FIFO_COUNT %0d after the restart, expected %0d", count,
                     expected.size() - first_after));
  diag_pop_compare(apb_regs, 0, expected, first_after, count, "after the restart");

  // Allocation as for an uninterrupted run
  diag_read_entry(apb_regs, ctrl_reg(0, CTRL_ALLOC_BASE), alloc);
  for (int w = 0; w < 3; w++) begin
    tb_check(alloc[w] == repair_word(predicted, 2'(w)),
             $sformatf("ALLOC word %0d after the restart is %h, the model gives %h", w, alloc[w],
                       repair_word(predicted, 2'(w))));
  end
  tb_check(alloc[3][2:1] == BIRA_REPAIRABLE, $sformatf("ALLOC word 3 %h after the restart", alloc[3]));

  // Diagnostic result, with only the applied flag added to the table
  tb_check(sb.collars[0].result_seen && sb.collars[0].result.diagnostic &&
           sb.collars[0].result.verdict == VERDICT_FAIL &&
           sb.collars[0].result.bira == BIRA_REPAIRABLE && sb.collars[0].result.held,
           $sformatf("result after the restart: seen %0d diagnostic %0d verdict %s BIRA %s held %0d",
                     sb.collars[0].result_seen, sb.collars[0].result.diagnostic,
                     sb.collars[0].result.verdict.name(), sb.collars[0].result.bira.name(),
                     sb.collars[0].result.held));
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE), data);
  tb_check(data[12:11] == 2'b11 && data[2:0] == VERDICT_FAIL && data[4:3] == BIRA_REPAIRABLE,
           $sformatf("RESULT register %h after the restart", data));
  diag_read_entry(apb_regs, hub(HUB_REPAIR_BASE), table_after);
  table_before[3][0] = 1'b1;
  tb_check(table_after == table_before, $sformatf("REPAIR %s after the diagnostic result, expected %s",
                                               diag_entry_string(table_after), diag_entry_string(table_before)));
  check_repair_held(apb_regs, 0);

  // Uninterrupted run over the same faults from the same entry
  apb_regs.write(ctrl_reg(0, CTRL_DIAG_CTRL), 32'h0);
  run_and_check(apb_regs, session, 400000);
  diag_read_entry(apb_regs, ctrl_reg(0, CTRL_ALLOC_BASE), alloc_plain);
  tb_check(alloc_plain == alloc, $sformatf("ALLOC %s after the restart, %s after an uninterrupted run",
                                           diag_entry_string(alloc), diag_entry_string(alloc_plain)));
  for (int w = 0; w < 3; w++) begin
    tb_check(alloc_plain[w] == repair_word(predicted, 2'(w)),
             $sformatf("ALLOC word %0d of the uninterrupted run is %h, the model gives %h", w,
                       alloc_plain[w], repair_word(predicted, 2'(w))));
  end
  tb_check(sb.collars[0].result.verdict == VERDICT_FAIL && sb.collars[0].passes == 1,
           $sformatf("uninterrupted run: verdict %s after %0d verify passes",
                     sb.collars[0].result.verdict.name(), sb.collars[0].passes));
  mem.clear_faults();
endtask
