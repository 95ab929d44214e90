// ============================================================================
// tb_diag_tests.svh : diagnosis tests
// ============================================================================

// ============================================================================
// Stop on the third fail, then resume to the end
// ============================================================================

class test_diag_stop extends tb_env;
  virtual task body();
    session_cfg  session;
    macro_model  mem;
    logic [31:0] data;
    logic [31:0] point;
    logic [31:0] sweep;
    logic [31:0] fails;
    int unsigned ops_before;
    int unsigned waited;
    longint unsigned running_from;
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

    // Diagnosis writes are BUSY while the controller runs, and change nothing
    diag_wait_state(apb_regs, 0, 2'd1, 20);
    running_from = vif.cycle;
    apb_regs.write(ctrl_reg(0, CTRL_DIAG_STOP), 32'd7, ST_BUSY);
    apb_regs.write(ctrl_reg(0, CTRL_DIAG_CTRL), 32'h0000_0004, ST_BUSY);
    apb_regs.write(ctrl_reg(0, CTRL_RESTART_ELEM), 32'h5, ST_BUSY);
    apb_regs.write(ctrl_reg(0, CTRL_RESTART_ADDR), 32'h123, ST_BUSY);
    apb_regs.read_check(ctrl_reg(0, CTRL_DIAG_STOP), 32'd3, "DIAG_STOP after a BUSY write");
    apb_regs.read_check(ctrl_reg(0, CTRL_DIAG_CTRL), 32'd0, "DIAG_CTRL after a BUSY write");
    apb_regs.read_check(ctrl_reg(0, CTRL_RESTART_ELEM), 32'd0, "RESTART_ELEM after a BUSY write");
    apb_regs.read_check(ctrl_reg(0, CTRL_RESTART_ADDR), 32'd0, "RESTART_ADDR after a BUSY write");
    apb_regs.read_check(ctrl_reg(0, CTRL_STATUS), 32'd1, "STATUS after the BUSY writes", 32'h3);
    $display("INFO: BUSY writes and reads took %0d cycles of the run", vif.cycle - running_from);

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
      @(posedge vif.clk);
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
endclass

// ============================================================================
// Restart from an address before the stop
// ============================================================================

class test_diag_restart extends tb_env;
  virtual task body();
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
endclass

// ============================================================================
// Repeat reads with a cell failing one read in three
// ============================================================================

class test_diag_repeat extends tb_env;
  virtual task body();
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
endclass

// Stop on the fifth fail, restart before the fails of the stop's element,
// run to the end: ALLOC as for an uninterrupted run, fails replayed once
class test_diag_restart_bira extends tb_env;
  virtual task body();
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
endclass
