// ============================================================================
// tb_review_tests.svh : repair abort and row scrambling tests
// ============================================================================

// ============================================================================
// Repair entry views
// ============================================================================

typedef logic [31:0] entry_words_t[4];

task automatic read_repair(reg_layer regs, int unsigned gidx, output entry_words_t words);
  for (int w = 0; w < 4; w++) regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 4 * w)), words[w]);
endtask

task automatic read_alloc(reg_layer regs, int unsigned ctrl, int unsigned local_index,
                          output entry_words_t words);
  for (int w = 0; w < 4; w++) begin
    regs.read(ctrl_reg(ctrl, CTRL_ALLOC_BASE + 12'(16 * local_index + 4 * w)), words[w]);
  end
endtask

// Spare row of the build that replaces a macro row, or -1
function automatic int spare_of_row(entry_words_t words, int unsigned row);
  for (int s = 0; s < int'(CFG.spare_rows); s++) begin
    if (words[s/2][16*(s%2)+12+:2] == SPARE_USED && int'(words[s/2][16*(s%2)+:12]) == int'(row))
      return s;
  end
  return -1;
endfunction

function automatic int unsigned used_spares(entry_words_t words);
  int unsigned total;
  total = 0;
  for (int s = 0; s < int'(CFG.spare_rows); s++) total += words[s/2][16*(s%2)+12+:2] == SPARE_USED;
  for (int s = 0; s < int'(CFG.spare_cols); s++) total += words[2][16*s+8+:2] == SPARE_USED;
  return total;
endfunction

function automatic bit pins_replace_row(sno_red_t red, int unsigned row);
  for (int s = 0; s < int'(CFG.spare_rows); s++) begin
    if (red.row_en[s] && int'(red.row_addr[s]) == int'(row)) return 1'b1;
  end
  return 1'b0;
endfunction

function automatic string entry_string(entry_words_t words);
  return $sformatf("%h %h %h %h", words[3], words[2], words[1], words[0]);
endfunction

// ============================================================================
// Abort during the verify pass
// ============================================================================

task automatic test_abort_after_repair();
  session_cfg    session;
  macro_geometry geo;
  macro_model    mem;
  collar_track   track;
  entry_words_t  granted;
  entry_words_t  current;
  sno_red_t      granted_pins;
  sno_red_t      last_pins;
  logic [31:0]   data;
  longint        limit;
  longint        drop_cycle;
  int unsigned   gidx;
  int unsigned   row_a;
  int unsigned   row_b;
  gidx        = sb.gidx_of(0, 3);
  track       = sb.collars[gidx];
  geo         = track.geo;
  mem         = track.mem;
  row_a       = geo.logical_row(5, 1'b1);
  row_b       = geo.logical_row(20, 1'b1);
  expect_bira = 1'b1;
  session     = one_collar(0, 3, '{make_pair(ALG_MATS_PLUS)});
  apb_regs.lock(8'h01);
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'd300);

  // A spare row on physical row 5 first, so that the entry granted to the
  // aborted session differs from the reset entry
  mem.add_fault(fault_at(FAULT_SA0, 5, 2 * geo.mux));
  run_and_check(apb_regs, session, 200000);
  read_repair(apb_regs, gidx, granted);
  tb_check(spare_of_row(granted, row_a) >= 0 && used_spares(granted) == 1,
           $sformatf("REPAIR %s after the first repair, expected one spare row on row %0d",
                     entry_string(granted), row_a));

  // Two IOs of physical row 20 make it must-repair with one spare column
  mem.add_fault(fault_at(FAULT_SA1, 20, 4 * geo.mux + 3));
  mem.add_fault(fault_at(FAULT_SA0, 20, 11 * geo.mux + 6));
  granted_pins = entry_pins(copy_entry(granted), CFG);
  start_session(apb_regs, session);
  limit = cycle + 100000;
  while ((track.passes == 0 || track.ops_seen < track.ops_expected + 300) && !track.result_seen &&
         cycle < limit) begin
    @(posedge clk);
  end
  tb_check(track.passes == 1 && !track.result_seen,
           $sformatf("no verify pass under way: %0d passes, result seen %0d", track.passes,
                     track.result_seen));
  tb_check(pins_replace_row(mem_req[gidx].red, row_b),
           $sformatf("verify pass pins %h do not replace row %0d", mem_req[gidx].red, row_b));

  // Acknowledge dropped for good
  client_drop_back[gidx] = 0;
  client_drop_ack[gidx]  = 1'b1;
  drop_cycle             = cycle;
  last_pins              = mem_req[gidx].red;
  limit                  = cycle + 20000;
  while (quiesce_req[gidx] === 1'b1 && cycle < limit) begin
    @(negedge clk);
    if (quiesce_req[gidx] === 1'b1) last_pins = mem_req[gidx].red;
  end
  $display("MEASURE: collar 0.3 released %0d cycles after its acknowledge fell in verify operation %0d",
           cycle - drop_cycle, track.ops_seen - track.ops_expected);
  tb_check(quiesce_req[gidx] === 1'b0, "quiesce request still high after the timeout");
  tb_check(cycle - drop_cycle > 300, $sformatf("collar released %0d cycles after the acknowledge fell",
                                               cycle - drop_cycle));
  tb_check(pins_match(last_pins, granted_pins),
           $sformatf("pins %h in the last quiesced cycle, the granted entry gives %h", last_pins,
                     granted_pins));
  wait_done(apb_regs, 8'h01, 20000, 200);

  tb_check(track.result_seen && track.result.verdict == VERDICT_ABORTED &&
           track.result.error == ERR_QUIESCE_TIMEOUT,
           $sformatf("sideband result verdict %s error %s, expected ABORTED with QUIESCE_TIMEOUT",
                     track.result.verdict.name(), track.result.error.name()));
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * 3)), data);
  tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == ERR_QUIESCE_TIMEOUT,
           $sformatf("RESULT[3] %h, expected ABORTED with QUIESCE_TIMEOUT", data));
  read_repair(apb_regs, gidx, current);
  tb_check(current == granted, $sformatf("REPAIR %s changed to %s by an ABORTED result",
                                      entry_string(granted), entry_string(current)));
  tb_check(pins_match(mem_req[gidx].red, granted_pins),
           $sformatf("pins %h after the release", mem_req[gidx].red));
  apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, "WEIGHT_SUM after the aborted collar");
  check_fifo(apb_regs, 0);

  // Rerun with the acknowledge held
  wait_cycles(20);
  run_and_check(apb_regs, session, 200000);
  tb_check(track.fails.size() != 0 && track.passes == 1 && track.result.verdict == VERDICT_FAIL &&
           track.result.bira == BIRA_REPAIRABLE,
           $sformatf("rerun: %0d fails, %0d verify passes, verdict %s BIRA %s", track.fails.size(),
                     track.passes, track.result.verdict.name(), track.result.bira.name()));
  read_repair(apb_regs, gidx, current);
  tb_check(spare_of_row(current, row_a) >= 0 && spare_of_row(current, row_b) >= 0,
           $sformatf("REPAIR %s after the rerun does not cover rows %0d and %0d",
                     entry_string(current), row_a, row_b));

  // Repaired memory
  run_and_check(apb_regs, session, 200000);
  tb_check(track.result.verdict == VERDICT_PASS && track.fails.size() == 0 && track.passes == 0,
           $sformatf("repaired memory: verdict %s, %0d fails, %0d verify passes",
                     track.result.verdict.name(), track.fails.size(), track.passes));
  mem.clear_faults();
endtask

// ============================================================================
// Repair with scrambling on and off
// ============================================================================

task automatic test_scramble_both_ways();
  scramble_repair(0, 15, 1'b1);
  scramble_repair(0, 3, 1'b0);
endtask

// The first session repairs a stuck cell with the given scrambling and the
// second runs with the other setting on the repaired memory
task automatic scramble_repair(int unsigned ctrl, int unsigned local_index, bit scramble);
  session_cfg    session;
  macro_geometry geo;
  collar_track   track;
  entry_words_t  repaired;
  entry_words_t  current;
  entry_words_t  alloc;
  int unsigned   gidx;
  int unsigned   physical;
  int unsigned   macro_row;
  string         name;
  gidx        = sb.gidx_of(ctrl, local_index);
  track       = sb.collars[gidx];
  geo         = track.geo;
  name        = $sformatf("collar %0d.%0d", ctrl, local_index);
  expect_bira = 1'b1;
  apb_regs.lock(8'(1 << ctrl));

  physical = 0;
  while (physical < geo.rows && geo.logical_row(physical, 1'b1) == physical) physical++;
  macro_row = geo.logical_row(physical, 1'b1);
  tb_check(physical < geo.rows, $sformatf("%s: every row keeps its number under scrambling", name));
  $display("INFO: %s: physical row %0d is macro row %0d", name, physical, macro_row);

  // Repair
  track.mem.add_fault(fault_at(FAULT_SA1, physical, 3 * geo.mux + 1));
  session = one_collar(ctrl, local_index, '{make_pair(ALG_MARCH_CM)}, scramble);
  run_and_check(apb_regs, session, 200000);
  tb_check(track.result.verdict == VERDICT_FAIL && track.result.bira == BIRA_REPAIRABLE &&
           track.passes == 1,
           $sformatf("%s scramble %0d: verdict %s BIRA %s after %0d verify passes", name, scramble,
                     track.result.verdict.name(), track.result.bira.name(), track.passes));
  tb_check(sb.fail_total(ctrl) != 0 &&
           sb.ctrl_fails[ctrl][0].row == (scramble ? physical : macro_row),
           $sformatf("%s scramble %0d: first fail record at row %0d", name, scramble,
                     sb.fail_total(ctrl) != 0 ? sb.ctrl_fails[ctrl][0].row : 0));
  read_repair(apb_regs, gidx, repaired);
  tb_check(spare_of_row(repaired, macro_row) >= 0 && used_spares(repaired) == 1,
           $sformatf("%s scramble %0d: REPAIR %s, expected one spare row on row %0d", name,
                     scramble, entry_string(repaired), macro_row));

  // Other scrambling on the repaired memory
  session = one_collar(ctrl, local_index, '{make_pair(ALG_MARCH_CM)}, !scramble);
  run_and_check(apb_regs, session, 200000);
  tb_check(track.result.verdict == VERDICT_PASS && sb.fail_total(ctrl) == 0 && track.passes == 0,
           $sformatf("%s scramble %0d: verdict %s, %0d fails, %0d verify passes", name, !scramble,
                     track.result.verdict.name(), sb.fail_total(ctrl), track.passes));
  read_alloc(apb_regs, ctrl, local_index, alloc);
  read_repair(apb_regs, gidx, current);
  tb_check(spare_of_row(alloc, macro_row) == spare_of_row(repaired, macro_row) &&
           used_spares(alloc) == used_spares(repaired),
           $sformatf("%s scramble %0d: ALLOC %s, REPAIR was %s", name, !scramble,
                     entry_string(alloc), entry_string(repaired)));
  tb_check(spare_of_row(current, macro_row) == spare_of_row(repaired, macro_row) &&
           used_spares(current) == used_spares(repaired),
           $sformatf("%s scramble %0d: REPAIR %s, was %s", name, !scramble, entry_string(current),
                     entry_string(repaired)));
  track.mem.clear_faults();
endtask
