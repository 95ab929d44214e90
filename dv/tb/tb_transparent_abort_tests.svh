// ============================================================================
// tb_transparent_abort_tests.svh : aborts, cut-offs and boundaries of transparent runs
// ============================================================================

// ============================================================================
// Tests: aborts
// ============================================================================

// RUN_ABORT placements
class test_transparent_abort_run extends tb_env;
  virtual task body();
    apb_regs.lock(8'h07);
    stop_case("collar 0.6 MATS+ prediction", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
              STOP_RUN_ABORT, SPOT_PREDICT, 0, 2, 40);
    stop_case("collar 0.6 MATS+ up element", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
              STOP_RUN_ABORT, SPOT_ORIGIN, 0, 1, 45);
    stop_case("collar 2.2 March C- up element", one_transparent(2, 2, '{make_pair(ALG_MARCH_CM)}), 2,
              STOP_RUN_ABORT, SPOT_ORIGIN, 0, 2, 100);
    stop_case("collar 0.14 MATS+ down element", one_transparent(0, 14, '{make_pair(ALG_MATS_PLUS)}),
              14, STOP_RUN_ABORT, SPOT_ORIGIN, 0, 2, 70);
    stop_case("collar 2.6 March C- down element on port b",
              one_transparent(2, 6, '{make_pair(ALG_MARCH_CM, BG_SOLID, 1'b0, 1'b1)}), 6,
              STOP_RUN_ABORT, SPOT_ORIGIN, 0, 4, 30);
    stop_case("collar 1.9 March SS column-fast down element",
              one_transparent(1, 9, '{make_pair(ALG_MARCH_SS, BG_SOLID, 1'b1)}), 9, STOP_RUN_ABORT,
              SPOT_ORIGIN, 0, 3, 77);
    stop_case("collar 0.14 March SS intra-word up element",
              one_transparent(0, 14, '{intra_pair(ALG_MARCH_SS, 2)}), 14, STOP_RUN_ABORT, SPOT_ORIGIN,
              0, 1, 150);
    stop_case("collar 0.6 MATS+ last element", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
              STOP_RUN_ABORT, SPOT_TEST, 0, 3, 64);
    stop_case("collar 2.2 second pair test pass",
              one_transparent(2, 2, '{intra_pair(ALG_MATS_PLUS, 1),
                                     make_pair(ALG_MARCH_CM, BG_SOLID, 1'b1)}),
              2, STOP_RUN_ABORT, SPOT_ORIGIN, 1, 3, 200);
  endtask
endclass

// Watchdog placements
class test_transparent_abort_watchdog extends tb_env;
  virtual task body();
    apb_regs.lock(8'h07);
    stop_case("collar 2.2 March C- prediction", one_transparent(2, 2, '{make_pair(ALG_MARCH_CM)}), 2,
              STOP_WATCHDOG, SPOT_PREDICT, 0, 3, 10);
    stop_case("collar 0.14 March C- down element", one_transparent(0, 14, '{make_pair(ALG_MARCH_CM)}),
              14, STOP_WATCHDOG, SPOT_ORIGIN, 0, 3, 120);
    stop_case("collar 0.6 MATS+ column-fast up element",
              one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b1)}), 6, STOP_WATCHDOG,
              SPOT_ORIGIN, 0, 1, 90);
    stop_case("collar 1.9 MATS+ down element", one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)}), 9,
              STOP_WATCHDOG, SPOT_ORIGIN, 0, 2, 11);
    apb_regs.read_check(hub(HUB_WATCHDOG), 32'h0, "WATCHDOG after the runs");
  endtask
endclass

// Acknowledge drops ended by the timeout or by RUN_ABORT
class test_transparent_abort_quiesce extends tb_env;
  virtual task body();
    session_cfg session;
    apb_regs.lock(8'h07);
    stop_quiesce_timeout = 64;
    stop_case("collar 0.6 MATS+ prediction", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
              STOP_QUIESCE, SPOT_PREDICT, 0, 1, 80);
    stop_case("collar 0.6 MATS+ up element", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
              STOP_QUIESCE, SPOT_ORIGIN, 0, 1, 33);
    stop_case("collar 1.9 March C- down element", one_transparent(1, 9, '{make_pair(ALG_MARCH_CM)}),
              9, STOP_QUIESCE, SPOT_ORIGIN, 0, 4, 140);
    session      = one_transparent(2, 2, '{make_pair(ALG_MARCH_SS, BG_SOLID, 1'b1)});
    session.mask = 16'h0024;
    stop_case("collar 2.2 March SS column-fast, then collar 2.5", session, 2, STOP_QUIESCE,
              SPOT_ORIGIN, 0, 2, 60);

    // Timeout long after the PAUSE
    stop_quiesce_timeout = 400;
    stop_case("collar 0.14 MATS+ down element, long PAUSE",
              one_transparent(0, 14, '{make_pair(ALG_MATS_PLUS)}), 14, STOP_QUIESCE, SPOT_ORIGIN, 0,
              2, 200);
    stop_quiesce_timeout = 64;

    // RUN_ABORT while the PAUSE holds
    stop_case("collar 2.2 March C- up element", one_transparent(2, 2, '{make_pair(ALG_MARCH_CM)}), 2,
              STOP_PAUSE_ABORT, SPOT_ORIGIN, 0, 1, 180);
    stop_case("collar 0.14 March SS down element",
              one_transparent(0, 14, '{make_pair(ALG_MARCH_SS)}), 14, STOP_PAUSE_ABORT, SPOT_ORIGIN,
              0, 4, 12);
    stop_case("collar 1.9 MATS+ prediction", one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)}), 9,
              STOP_PAUSE_ABORT, SPOT_PREDICT, 0, 3, 20);
  endtask
endclass

// Aborts and acknowledge changes during the sweep
class test_transparent_abort_sweep extends tb_env;
  virtual task body();
    apb_regs.lock(8'h07);
    stop_case("collar 0.6 MATS+ prediction", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
              STOP_RUN_ABORT, SPOT_PREDICT, 0, 2, 60);
    stop_case("collar 0.6 MATS+ prediction", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
              STOP_QUIESCE, SPOT_PREDICT, 0, 3, 30);
    stop_case("collar 0.6 MATS+ up element", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
              STOP_RUN_ABORT, SPOT_ORIGIN, 0, 1, 50, 1'b1, 0);
    stop_case("collar 2.2 March C- down element", one_transparent(2, 2, '{make_pair(ALG_MARCH_CM)}),
              2, STOP_WATCHDOG, SPOT_ORIGIN, 0, 3, 90, 1'b1, 40);
    stop_case("collar 0.14 March SS up element", one_transparent(0, 14, '{make_pair(ALG_MARCH_SS)}),
              14, STOP_QUIESCE, SPOT_ORIGIN, 0, 2, 100, 1'b1, 40);
    stop_case("collar 1.9 March C- column-fast down element",
              one_transparent(1, 9, '{make_pair(ALG_MARCH_CM, BG_SOLID, 1'b1)}), 9, STOP_PAUSE_ABORT,
              SPOT_ORIGIN, 0, 4, 160, 1'b1, 30);
  endtask
endclass

// Aborts across the end of the first pair
class test_transparent_abort_pairs extends tb_env;
  virtual task body();
    session_cfg    session;
    stop_outcome_t outcome;
    int            last;
    int            second;
    int            late_sweep;
    int            early_none;
    int            between;
    string         name;
    apb_regs.lock(8'h01);
    session = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS), intra_pair(ALG_MATS_PLUS, 1)});
    plan_collar(sb.collars[sb.gidx_of(0, 6)].geo, session);
    last       = plan_find(1'b1, 0, -1, 0);
    second     = last + 1;
    late_sweep = -1;
    early_none = 32'h7FFF_FFFF;
    between    = 0;

    // Latency run
    stop_run("collar 0.6 pair 0 test pass", session, 6, STOP_RUN_ABORT, plan_ops[last].offset - 60,
             1'b0, 0, outcome);
    for (int delta = -4; delta <= 3; delta++) begin
      name = $sformatf("collar 0.6 end of pair 0, aimed %0d", delta);
      stop_run(name, session, 6, STOP_RUN_ABORT, plan_ops[second].offset + delta, 1'b0, 0, outcome);
      if (!outcome.valid) continue;
      $display("INFO: %s: %0d operations issued past the end of pair 0, sweep %0d", name,
               outcome.cut - second, outcome.sweep);
      if (outcome.sweep && outcome.cut > late_sweep) late_sweep = outcome.cut;
      if (!outcome.sweep && outcome.cut < early_none) early_none = outcome.cut;
      if (!outcome.sweep && outcome.cut == second) between++;
      tb_check(outcome.sweep == (outcome.cut < second),
               $sformatf("%s: sweep %0d with the abort %s", name, outcome.sweep,
                         plan_where(outcome.cut)));
    end
    $display("MEASURE: latest cut with a sweep %0d, earliest without %0d, pair 1 starts at %0d, %0d runs stopped between the pairs",
             late_sweep, early_none, second, between);
    tb_check(late_sweep < early_none, "an abort with a sweep came after one without");
    tb_check(between > 0, "no abort landed between the pairs");

    // Watchdog and quiesce timeout, latency first
    stop_case("collar 0.6 pair 0 prediction", session, 6, STOP_WATCHDOG, SPOT_PREDICT, 0, 2, 40);
    pair_boundary(session, STOP_WATCHDOG, second);
    stop_case("collar 0.6 pair 0 prediction", session, 6, STOP_QUIESCE, SPOT_PREDICT, 0, 2, 40);
    pair_boundary(session, STOP_QUIESCE, second);
  endtask
endclass

class test_transp_boundary_gnt_run extends tb_env;
  virtual task body();
    gnt_test("RUN_ABORT on collar 0.6", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
             STOP_RUN_ABORT, 300);
  endtask
endclass

class test_transp_boundary_gnt_watchdog extends tb_env;
  virtual task body();
    gnt_test("watchdog on collar 2.6", one_transparent(2, 6, '{make_pair(ALG_MARCH_CM)}), 6,
             STOP_WATCHDOG, 300);
  endtask
endclass

class test_transp_boundary_gnt_quiesce extends tb_env;
  virtual task body();
    gnt_test("quiesce timeout on collar 1.9", one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)}), 9,
             STOP_QUIESCE, 0);
  endtask
endclass

class test_transp_boundary_pause_up extends tb_env;
  virtual task body();
    pause_cut_test("collar 2.6 pause ahead of an up element", pause_cut_session(2, 6, DIR_UP), 6);
  endtask
endclass

class test_transp_boundary_pause_down extends tb_env;
  virtual task body();
    pause_cut_test("collar 1.9 pause ahead of a down element", pause_cut_session(1, 9, DIR_DOWN), 9);
  endtask
endclass

class test_transp_cutoff_fault extends tb_env;
  virtual task body();
    session_cfg    session;
    macro_geometry geo;
    int unsigned   gidx;
    int            wrong;
    int            aim;
    apb_regs.lock(8'h01);
    gidx = sb.gidx_of(0, 6);
    geo  = sb.collars[gidx].geo;

    // MATS+ form: the up element writes the flipped word, which the stuck cell
    // keeps at its found value, so the down element reads it wrongly
    session = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
    plan_collar(geo, session);
    wrong = test_op_at(0, 2, 20);
    sb.collars[gidx].mem.randomize_contents();
    sb.collars[gidx].mem.clear_faults();
    sb.collars[gidx].mem.add_fault(stuck_cell(geo, plan_ops[wrong].addr, 3, 1'b1));
    fault_control(session, 6, 1, "MATS+ with a stuck cell");
    plan_collar(geo, session);
    aim = test_op_at(0, 2, 64);
    cutoff_case("MATS+ down element", session, 6, STOP_RUN_ABORT, wrong, aim, 1'b0);
    aim = test_op_at(0, 2, 90);
    cutoff_case("MATS+ down element", session, 6, STOP_WATCHDOG, wrong, aim, 1'b0);
    aim = test_op_at(0, 3, 40);
    cutoff_case("MATS+ last element", session, 6, STOP_RUN_ABORT, wrong, aim, 1'b0);
    sb.collars[gidx].mem.clear_faults();
  endtask
endclass

class test_transp_cutoff_completing extends tb_env;
  virtual task body();
    session_cfg    session;
    macro_geometry geo;
    int unsigned   gidx;
    int unsigned   last;
    int            wrong;
    apb_regs.lock(8'h01);
    gidx = sb.gidx_of(0, 6);
    geo  = sb.collars[gidx].geo;
    sb.collars[gidx].mem.randomize_contents();

    // Last element with two reads: an abort after the first read of the last
    // address lets the second complete the pass, which still makes no record
    session              = one_transparent(0, 6, '{make_pair(ALG_USER)});
    session.user_program = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                             march_word(DIR_DOWN, '{OP_R1, OP_W0}),
                             march_word(DIR_EITHER, '{OP_R0, OP_R0})};
    plan_collar(geo, session);
    wrong = test_op_at(0, 2, 33);
    sb.collars[gidx].mem.clear_faults();
    sb.collars[gidx].mem.add_fault(stuck_cell(geo, plan_ops[wrong].addr, 6, 1'b0));
    fault_control(session, 6, 1, "two-read last element with a stuck cell");
    plan_collar(geo, session);
    last = plan_ops.size() - 1;
    tb_check(plan_ops[last].pass_last && !plan_ops[last].address_first,
             "the last operation of the pass is not the second read of its address");
    cutoff_case("two-read last element, last address", session, 6, STOP_RUN_ABORT, wrong, last, 1'b1);
    cutoff_case("two-read last element, last address", session, 6, STOP_WATCHDOG, wrong, last, 1'b1);
    sb.collars[gidx].mem.clear_faults();
  endtask
endclass

// ============================================================================
// Mismatch in the pair before the abort
// ============================================================================

class test_transp_cutoff_pairs extends tb_env;
  virtual task body();
    session_cfg    session;
    stop_outcome_t outcome;
    macro_geometry geo;
    collar_track   track;
    logic [31:0]   data;
    logic [31:0]   info;
    string         name;
    int unsigned   gidx;
    int            wrong;
    int            aim;
    bit            held;
    bit            hit;
    apb_regs.lock(8'h01);
    gidx    = sb.gidx_of(0, 6);
    geo     = sb.collars[gidx].geo;
    session = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS),
                                      make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b1)});

    // The stuck cell fails both pairs of an uncut run
    plan_collar(geo, session);
    wrong = test_op_at(1, 2, 30);
    sb.collars[gidx].mem.randomize_contents();
    sb.collars[gidx].mem.clear_faults();
    sb.collars[gidx].mem.add_fault(stuck_cell(geo, plan_ops[wrong].addr, 5, 1'b1));
    fault_control(session, 6, 2, "two pairs with a stuck cell");

    // Abort in the down element of pair 1, after its wrong read
    plan_collar(geo, session);
    aim = test_op_at(1, 2, 80);
    hit = 1'b0;
    for (int attempt = 0; attempt < 6 && !hit; attempt++) begin
      name = $sformatf("pair 1 down element, RUN_ABORT run %0d", attempt);
      expected_held(apb_regs, gidx, held);
      stop_run(name, session, 6, STOP_RUN_ABORT, plan_ops[aim].offset, 1'b0, 0, outcome);
      if (!outcome.valid) return;
      hit = outcome.sweep && outcome.cut > wrong && plan_ops[outcome.cut].pair == 1;
      $display("INFO: %s: stop %s, cut %0d", name, plan_where(outcome.cut), outcome.cut);
    end
    tb_check(hit, "no RUN_ABORT cut the test pass of pair 1 after its wrong read");
    if (!hit) return;

    // One record, for pair 0, which check_fifo popped against the model
    track = sb.collars[gidx];
    tb_check(track.tp.mismatched[0] && track.tp.pair_done[0] && !track.tp.pair_done[1] &&
             track.tp.records.size() == 1 && track.tp.records[0].pair == 0,
             $sformatf("%s: the model has %0d records, pair 0 mismatch %0d, pair 1 done %0d", name,
                       track.tp.records.size(), track.tp.mismatched[0], track.tp.pair_done[1]));
    check_counts(0, 1, 0, 0, 1, name);
    info        = 32'(sb.misr_w) << 16;
    info[0]     = 1'b1;
    info[7:4]   = 4'd6;
    info[11:8]  = 4'd0;
    info[14:12] = 3'(BG_SOLID);
    apb_regs.read_check(ctrl_reg(0, CTRL_SIG_INFO), info, $sformatf("%s: SIG_INFO", name));
    for (int w = 0; w < int'(SIG_WORDS); w++) begin
      apb_regs.read_check(ctrl_reg(0, CTRL_SIG_PRED_BASE + 12'(4 * w)),
                          32'((32 * SIG_WORDS)'(track.tp.pred_sig[0]) >> (32 * w)),
                          $sformatf("%s: SIG_PRED[%0d]", name, w));
      apb_regs.read_check(ctrl_reg(0, CTRL_SIG_SEEN_BASE + 12'(4 * w)),
                          32'((32 * SIG_WORDS)'(track.tp.seen_sig[0]) >> (32 * w)),
                          $sformatf("%s: SIG_SEEN[%0d]", name, w));
    end
    tb_check(track.tp.pred_sig[0] != track.tp.seen_sig[0], "pair 0 signatures of the model are equal");
    check_aborted_word(0, 6, ERR_ABORTED, held, name);
    check_no_transp_fail(name);
    apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
    tb_check(data[11:8] == ERR_ABORTED, $sformatf("%s: session error %0d", name, data[11:8]));
    sb.collars[gidx].mem.clear_faults();
  endtask
endclass

class test_transp_cutoff_pause_element extends tb_env;
  virtual task body();
    session_cfg    session;
    macro_geometry geo;
    string         name;
    string         why;
    string         changed;
    int unsigned   gidx;
    int unsigned   length;
    int unsigned   delays [3];
    int unsigned   backs  [3];
    int            after;
    int            from;
    longint        span;
    longint        total;
    longint        span_ref;
    longint        total_ref;
    longint        due;
    longint        last;
    longint        latency;
    longint        shift;
    longint        pause_at;
    longint        resume_at;
    bit            counting;
    bit            held;
    apb_regs.lock(8'h01);
    gidx   = sb.gidx_of(0, 6);
    geo    = sb.collars[gidx].geo;
    length = 300;
    sb.collars[gidx].mem.clear_faults();
    sb.collars[gidx].mem.randomize_contents();
    session              = one_transparent(0, 6, '{make_pair(ALG_USER)});
    session.user_program = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                             pause_word(length), march_word(DIR_DOWN, '{OP_R1, OP_W0}),
                             march_word(DIR_EITHER, '{OP_R0})};
    plan_collar(geo, session);
    after = test_op_at(0, 3, 0);
    tb_check(plan_ops[after].offset == plan_ops[after-1].offset + length + 1,
             "the schedule has no pause ahead of element 3");

    // Uncut run: the schedule to the cycle, and grant to RESULT
    expected_held(apb_regs, gidx, held);
    pause_element_run(session, after - 1, 0, 0, span_ref, total_ref);
    why = trace_error(after, 0);
    tb_check(why == "", $sformatf("uncut run: %s", why));
    tb_check(span_ref == plan_ops[plan_ops.size()-1].offset,
             $sformatf("uncut run: first to last operation %0d cycles, the schedule gives %0d", span_ref,
                       plan_ops[plan_ops.size()-1].offset));
    tb_check(total_ref <= span_ref + 1 + 32,
             $sformatf("uncut run: grant to RESULT %0d cycles, cost %0d + 32", total_ref, span_ref + 1));
    check_results(apb_regs, session);
    check_fifo(apb_regs, 0);
    check_transparent_pass(apb_regs, gidx, 1'b0, held, "uncut run");
    $display("MEASURE: pause element of %0d: grant to RESULT %0d cycles, first to last operation %0d",
             length, total_ref, span_ref);

    // PAUSE early in the pause element with RESUME inside it, then PAUSE late
    // with RESUME after its natural end. Both find the pause counting in cycle
    // m + 4, so element 3 moves by the m' - m cycles the hold takes out.
    // The last run sends the PAUSE with two cycles of the pause left, so the
    // pause ends unheld and issue stops from cycle m + 4 to m' + 4 instead.
    delays  = '{40, 250, 0};
    backs   = '{80, 200, 100};
    latency = -1;
    foreach (delays[t]) begin
      if (t == 2) begin
        if (latency < 0 || latency > length - 1) begin
          tb_fail($sformatf("acknowledge to PAUSE latency %0d, no late PAUSE can be aimed", latency));
          break;
        end
        delays[t] = length - 1 - latency;
      end
      name = $sformatf("PAUSE %0d cycles into the pause element", delays[t]);
      expected_held(apb_regs, gidx, held);
      pause_element_run(session, after - 1, delays[t], backs[t], span, total);
      if (probe_events.size() != 2 || probe_events[0].kind != SB_PAUSE ||
          probe_events[1].kind != SB_RESUME || probe_ops.size() <= after) begin
        tb_fail($sformatf("%s: %0d messages and %0d operations, expected PAUSE then RESUME", name,
                          probe_events.size(), probe_ops.size()));
        continue;
      end
      pause_at  = probe_events[0].cycle;
      resume_at = probe_events[1].cycle;
      last      = probe_ops[after-1].cycle;
      due       = probe_ops[0].cycle + plan_ops[after].offset;
      if (t == 0) latency = pause_at - last - delays[t];
      counting  = last < pause_at + PAUSE_HOLD_AFTER && pause_at + PAUSE_HOLD_AFTER < due;

      // Expected shift, and the first operation it applies to
      if (t < 2) begin
        tb_check(counting, $sformatf("%s: cycle m + 4 of the PAUSE at +%0d is not a pause cycle, +%0d to +%0d",
                                     name, pause_at - probe_ops[0].cycle, last + 1 - probe_ops[0].cycle,
                                     due - 1 - probe_ops[0].cycle));
        from  = after;
        shift = resume_at - pause_at;
      end else begin
        tb_check(!counting && last < pause_at && pause_at < due,
                 $sformatf("%s: PAUSE at +%0d, expected inside the pause element at +%0d to +%0d with cycle m + 4 past it",
                           name, pause_at - probe_ops[0].cycle, last + 1 - probe_ops[0].cycle,
                           due - 1 - probe_ops[0].cycle));
        from = after;
        while (from < plan_ops.size() &&
               probe_ops[0].cycle + plan_ops[from].offset < pause_at + PAUSE_HOLD_AFTER) begin
          from++;
        end
        tb_check(from > after && from < plan_ops.size(),
                 $sformatf("%s: no operation of element 3 ahead of the hold, or none after it", name));
        shift = resume_at + RESUME_OP_AFTER - (probe_ops[0].cycle + plan_ops[from].offset);
      end
      why = trace_error(from, shift);
      tb_check(why == "", $sformatf("%s, PAUSE at +%0d, RESUME at +%0d: %s", name,
                                    pause_at - probe_ops[0].cycle, resume_at - probe_ops[0].cycle, why));
      tb_check(total == total_ref + shift,
               $sformatf("%s: grant to RESULT %0d cycles, expected %0d + %0d", name, total, total_ref,
                         shift));
      $display("MEASURE: %s: PAUSE at +%0d, RESUME at +%0d, element 3 at +%0d, grant to RESULT %0d cycles (uncut %0d, %0d more)",
               name, pause_at - probe_ops[0].cycle, resume_at - probe_ops[0].cycle,
               probe_ops[after].cycle - probe_ops[0].cycle, total, total_ref, total - total_ref);
      tb_check(probe_changed(changed) == 0, $sformatf("%s: content changed, first %s", name, changed));
      check_results(apb_regs, session);
      check_fifo(apb_regs, 0);
      check_transparent_pass(apb_regs, gidx, 1'b0, held, name);
    end
  endtask
endclass

class test_transp_cutoff_crossed extends tb_env;
  virtual task body();
    session_cfg     session;
    cross_outcome_t outcome;
    int unsigned    drop;
    int unsigned    probe_watchdog;
    longint         abort_after;
    longint         collar_after;
    int unsigned    crossed;
    int unsigned    abort_first;
    int unsigned    collar_first;
    string          name;
    apb_regs.lock(8'h01);
    tb_check(CFG.collar[sb.gidx_of(0, 6)].depth == 128 && CFG.collar[sb.gidx_of(0, 12)].port_type == PORT_SP,
             "collars 0.6 and 0.12 are not the 128-word and single-port memories");
    session      = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
    session.mask = 16'h1040;
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'd64);

    // The drop lands in the up element of the test pass, the watchdog alone
    // shows its message delay
    drop           = 700;
    probe_watchdog = 760;
    cross_run("watchdog alone", session, probe_watchdog, 0, outcome);
    abort_after = outcome.abort_at - start_cycle[0] - probe_watchdog;
    cross_run("quiesce timeout alone", session, 0, drop, outcome);
    collar_after = outcome.collar_at - start_cycle[0];
    $display("MEASURE: ABORT %0d cycles after the watchdog count, ABORT_COLLAR %0d cycles after START",
             abort_after, collar_after);

    // Both expire in the same cycle, and one cycle apart either way
    crossed      = 0;
    abort_first  = 0;
    collar_first = 0;
    for (int delta = -1; delta <= 1; delta++) begin
      name = $sformatf("watchdog %0d cycles from the timeout", delta);
      cross_run(name, session, int'(collar_after - abort_after) + delta, drop, outcome);
      if (outcome.crossed) begin
        crossed++;
        if (outcome.abort_at < outcome.collar_at) abort_first++;
        else collar_first++;
      end
    end
    $display("MEASURE: %0d of 3 runs crossed, ABORT first in %0d, ABORT_COLLAR first in %0d", crossed,
             abort_first, collar_first);
    tb_check(crossed == 3, $sformatf("only %0d of the 3 aimed runs had ABORT and ABORT_COLLAR within 2 cycles",
                                     crossed));
    tb_check(abort_first != 0 && collar_first != 0,
             "the aimed runs did not give both orders of ABORT and ABORT_COLLAR");
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
  endtask
endclass

// ============================================================================
// Acknowledge back after ABORT_COLLAR
// ============================================================================

// The acknowledge returns during the restore sweep, after ABORT_COLLAR. RESUME
// answers only a return within QUIESCE_TIMEOUT, so the hub sends nothing more
// for the collar and the sweep runs on as stop_run expects.
class test_transp_cutoff_late_ack extends tb_env;
  virtual task body();
    session_cfg    session;
    stop_outcome_t outcome;
    macro_geometry geo;
    string         name;
    int unsigned   gidx;
    int            aim;
    int            index;
    longint        returned;
    longint        previous_grant;
    bit            hit;
    apb_regs.lock(8'h01);
    gidx    = sb.gidx_of(0, 6);
    geo     = sb.collars[gidx].geo;
    session = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
    plan_collar(geo, session);
    aim = test_op_at(0, 1, 60);
    hit = 1'b0;
    for (int attempt = 0; attempt < 4 && !hit; attempt++) begin
      name           = $sformatf("acknowledge back after ABORT_COLLAR, run %0d", attempt);
      previous_grant = grant_cycle[gidx];
      returned       = -1;
      fork
        begin
          longint deadline;
          int     slot;
          deadline = vif.cycle + 100000;
          while (grant_cycle[gidx] == previous_grant && vif.cycle < deadline) @(posedge vif.clk);
          while (probe_first_event(1'b1) < 0 && probe_result_taken < 0 && vif.cycle < deadline) @(posedge vif.clk);
          slot = probe_first_event(1'b1);
          if (slot >= 0 && probe_events[slot].kind == SB_ABORT_COLLAR) begin
            while (vif.cycle < probe_events[slot].cycle + 30) @(posedge vif.clk);
            @(negedge vif.clk);
            client_drop_back[gidx] = 1;
            @(posedge vif.clk);
            @(posedge vif.clk);
            if (vif.quiesce_ack[gidx] && vif.quiesce_req[gidx]) returned = vif.cycle;
          end
        end
      join_none
      stop_run(name, session, 6, STOP_QUIESCE, plan_ops[aim].offset, 1'b0, 0, outcome);
      if (!outcome.valid) return;
      hit = outcome.sweep && returned >= 0;
      if (!hit) continue;
      index = probe_first_event(1'b1);
      $display("INFO: %s: ABORT_COLLAR at +%0d, acknowledge back at +%0d, first sweep read at +%0d, RESULT at +%0d",
               name, probe_events[index].cycle - probe_ops[0].cycle, returned - probe_ops[0].cycle,
               outcome.sweep_read, probe_result_shown - probe_ops[0].cycle);
      tb_check(returned > probe_ops[0].cycle + outcome.sweep_read && returned + 8 < probe_result_shown,
               $sformatf("%s: acknowledge back at +%0d, outside the sweep", name,
                         returned - probe_ops[0].cycle));
      for (int i = index + 1; i < probe_events.size(); i++) begin
        tb_fail($sformatf("%s: %s at +%0d after ABORT_COLLAR", name, kind_name(probe_events[i].kind),
                          probe_events[i].cycle - probe_ops[0].cycle));
      end
    end
    tb_check(hit, "no quiesce timeout cut the test pass with the acknowledge back during the sweep");
  endtask
endclass
