// ============================================================================
// tb_infield_tests.svh : in-field runs and the period timer
// ============================================================================

class test_infield_refused extends tb_env;
  virtual task body();
    session_cfg   plain;
    session_cfg   other;
    session_cfg   clean;
    logic [31:0]  data;
    saved_words_t saved [$];
    saved_words_t words;
    int unsigned  picks [$];
    longint       returned;
    int           index;
    apb_regs.lock(8'h06);

    // Every collar of controller 1, not transparent
    plain       = new(1);
    plain.mask  = 16'(low_mask(PER_CTRL));
    plain.pairs = '{make_pair(ALG_MATS_PLUS)};
    configure(apb_regs, plain);
    sb.expect_refusal(plain);
    infield_refusal(1, 8'h02, "controller 1 alone");
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data == 32'h0, $sformatf("INT_STATUS %h after the clear", data));
    check_pins(data, "after the clear");

    // The lock rule is unchanged
    returned = vif.cycle;
    jtag_regs.write(hub(HUB_RUN_START), 32'h102, ST_LOCK);
    wait_cycles(40);
    tb_check(count_starts(8'h02, returned, vif.cycle) == 0, "in-field RUN_START from JTAG started a controller APB owns");

    // Refused beside a transparent session of controller 2, which runs
    other = transparent_session(2, '{5, 14}, '{make_pair(ALG_MATS_PLUS), intra_pair(ALG_MATS_PLUS, 2, 1'b1)});
    picks = '{sb.gidx_of(2, 5), sb.gidx_of(2, 14)};
    foreach (picks[i]) begin
      save_words(picks[i], words);
      saved.push_back(words);
    end
    configure(apb_regs, other);
    sb.expect_refusal(plain);
    sb.expect_session(other);
    returned = vif.cycle;
    infield_refusal(1, 8'h06, "controller 1 beside transparent controller 2");
    index = find_start(2, returned, vif.cycle);
    tb_check(index >= 0 && start_notes[index].infield, "START of controller 2 missing or without the in-field flag");
    check_results(apb_regs, other);
    check_fifo(apb_regs, 2);
    expect_clean('{other});
    foreach (picks[i]) compare_words(picks[i], saved[i], "transparent in-field run of controller 2");
    apb_regs.read(ctrl_reg(2, CTRL_STATUS), data);
    tb_check(data[11:8] == ERR_NONE, $sformatf("controller 2 STATUS %h after its in-field run", data));
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);

    // Controller 1 made transparent, in the field
    clean = transparent_session(1, '{6, 9, 11}, '{make_pair(ALG_MATS_PLUS)});
    saved.delete();
    picks = '{sb.gidx_of(1, 6), sb.gidx_of(1, 9), sb.gidx_of(1, 11)};
    foreach (picks[i]) begin
      save_words(picks[i], words);
      saved.push_back(words);
    end
    configure(apb_regs, clean);
    sb.expect_session(clean);
    mark_dones();
    apb_regs.write(hub(HUB_RUN_START), 32'h102);
    returned = vif.cycle;

    // A second in-field start while it runs is BUSY
    apb_regs.write(hub(HUB_RUN_START), 32'h102, ST_BUSY);
    wait_dones(8'h02, 200000, "transparent in-field run of controller 1");
    tb_check(count_starts(8'h02, returned - 64, vif.cycle) == 1, $sformatf("%0d START for one in-field run",
                                                                       count_starts(8'h02, returned - 64, vif.cycle)));
    check_results(apb_regs, clean);
    check_fifo(apb_regs, 1);
    expect_clean('{clean});
    foreach (picks[i]) compare_words(picks[i], saved[i], "transparent in-field run of controller 1");
    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(!data[17] && data[9], $sformatf("RUN_STATUS %h after the transparent in-field run", data));
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(!data[INT_RUN_ERROR] && data[INT_RUN_DONE] && !data[INT_TRANSP_FAIL],
             $sformatf("INT_STATUS %h after the transparent in-field run", data));
    check_pins(data, "transparent in-field run");

    // The same controller runs a session that is not transparent without the flag
    run_and_check(apb_regs, one_collar(1, 11, '{make_pair(ALG_MATS_PLUS)}), 50000);
  endtask
endclass

// ============================================================================
// Period timer: runs, PERIOD writes and the stop
// ============================================================================

class test_period_runs extends tb_env;
  virtual task body();
    session_cfg  sessions [$];
    longint      old_due;
    longint      stopped;
    apb_regs.lock(8'h06);
    sessions.push_back(one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS)}));
    sessions.push_back(one_transparent(2, 5, '{intra_pair(ALG_MATS_PLUS, 3, 1'b1)}));

    // Reset values
    apb_regs.read_check(hub(HUB_PERIOD_MASK), 32'h0, "PERIOD_MASK after reset");
    apb_regs.read_check(hub(HUB_PERIOD), 32'h0, "PERIOD after reset");
    check_counters("after reset");
    apb_regs.write(hub(HUB_PERIOD), 32'hFF_FFFF);
    apb_regs.read_check(hub(HUB_PERIOD), 32'hFF_FFFF, "PERIOD at its largest value");
    apb_regs.write(hub(HUB_PERIOD_STARTED), 32'h5, ST_ILLEGAL);
    apb_regs.write(hub(HUB_PERIOD_SKIPPED), 32'h5, ST_ILLEGAL);
    check_counters("after writes to the counters");
    stop_timer();

    // Three periods, with the clients writing in between
    client_traffic[sb.gidx_of(1, 11)] = 1'b1;
    client_traffic[sb.gidx_of(2, 5)]  = 1'b1;
    period_setup(sessions, 3);
    for (int k = 2; k <= 3; k++) begin
      expect_sessions(sessions);
      expect_started(k, sessions, $sformatf("expiry %0d of 3 units", k));
    end

    // A new PERIOD mid-count restarts the count
    old_due = expiry_start(4);
    tb_check(vif.cycle < old_due - 400, "checks of the third run ended too close to the next expiry");
    arm_timer(4);
    expect_sessions(sessions);
    wait_until(old_due + EXPIRY_SLACK);
    tb_check(count_starts(8'h06, old_due - EXPIRY_SLACK, vif.cycle) == 0,
             "START on the expiry of the old period after PERIOD was written");
    expect_started(1, sessions, "first expiry after PERIOD changed from 3 to 4 units");

    // The same value written again mid-count
    old_due = expiry_start(2);
    tb_check(vif.cycle < old_due - 200, "checks ended too close to the next expiry");
    arm_timer(4);
    expect_sessions(sessions);
    wait_until(old_due + EXPIRY_SLACK);
    tb_check(count_starts(8'h06, old_due - EXPIRY_SLACK, vif.cycle) == 0,
             "START on the expiry due before PERIOD was written again");
    expect_started(1, sessions, "first expiry after PERIOD was written again");
    expect_sessions(sessions);
    expect_started(2, sessions, "second expiry after PERIOD was written again");

    // PERIOD 0 stops the timer
    stop_timer();
    stopped = vif.cycle;
    foreach (client_traffic[g]) client_traffic[g] = 1'b0;
    wait_cycles(3 * 4 * PERIOD_UNIT);
    tb_check(count_starts(8'hFF, stopped, vif.cycle) == 0, "START after PERIOD was written 0");
    check_counters("after the stop");
    tb_check(model_started == 6, $sformatf("%0d periods started, the test plans 6", model_started));
  endtask
endclass

class test_period_skips extends tb_env;
  virtual task body();
    session_cfg  sessions [$];
    session_cfg  pair [$];
    session_cfg  outside;
    session_cfg  plain;
    session_cfg  long_run;
    logic [31:0] data;
    logic [31:0] previous[4];
    longint      returned;
    int          index;
    int unsigned gidx;
    apb_regs.lock(8'h07);
    sessions.push_back(one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS)}));
    sessions.push_back(one_transparent(2, 5, '{intra_pair(ALG_MATS_PLUS, 3, 1'b1)}));
    period_setup(sessions, 3);
    stop_timer();

    // PERIOD_MASK zero
    apb_regs.write(hub(HUB_PERIOD_MASK), 32'h0);
    arm_timer(3);
    expect_skip(1, 8'hFF, "PERIOD_MASK zero");
    apb_regs.write(hub(HUB_PERIOD_MASK), 32'h6);
    expect_sessions(sessions);
    expect_started(2, sessions, "PERIOD_MASK set again");
    stop_timer();

    // The run of the previous period still going
    long_run = one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS), make_pair(ALG_MARCH_CM)});
    pair     = '{long_run, sessions[1]};
    configure(apb_regs, long_run);
    arm_timer(1);
    expect_sessions(pair);
    mark_dones();
    catch_start(1, pair, "period of the long run");
    wait_until(expiry_start(2) - EXPIRY_SLACK);
    tb_check(dones[1] == done_mark[1], "controller 1 ended its long run before the next expiry");
    expect_skip(2, 8'h06, "previous run still going");
    stop_timer();
    finish_run(pair, "long run");
    check_counters("long run");
    configure(apb_regs, sessions[0]);

    // RUN_START from APB just before the expiry
    arm_timer(3);
    expect_sessions(sessions);
    expect_started(1, sessions, "period before the APB run");
    wait_until(expiry_start(2) - 300);
    sb.expect_session(sessions[0]);
    mark_dones();
    apb_regs.write(hub(HUB_RUN_START), 32'h2);
    returned = vif.cycle;
    wait_until(expiry_start(2) - EXPIRY_SLACK);
    tb_check(dones[1] == done_mark[1], "controller 1 ended its APB run before the expiry");
    expect_skip(2, 8'h06, "APB run going");
    stop_timer();
    index = find_start(1, returned - 64, returned + 64);
    tb_check(index >= 0 && !start_notes[index].infield && start_notes[index].cycle == returned + write_lag,
             "START of the APB run missing, in-field or off its lag");
    finish_run('{sessions[0]}, "APB run");

    // Lock of a mask controller free, then held by JTAG
    apb_regs.lock(8'h00, 8'h04);
    arm_timer(3);
    expect_skip(1, 8'h06, "controller 2 lock free");
    apb_regs.lock(8'h04);
    expect_sessions(sessions);
    expect_started(2, sessions, "controller 2 locked by APB again");
    stop_timer();
    apb_regs.lock(8'h00, 8'h04);
    jtag_regs.lock(8'h04);
    apb_regs.read_check(hub(HUB_LOCK_STATUS), 32'h1A, "LOCK_STATUS with controller 2 held by JTAG",
                        32'h3F);
    arm_timer(3);
    expect_skip(1, 8'h06, "controller 2 locked by JTAG");
    jtag_regs.lock(8'h00, 8'h04);
    apb_regs.lock(8'h04);
    expect_sessions(sessions);
    expect_started(2, sessions, "controller 2 back from JTAG");
    stop_timer();

    // Readback and reload
    fuse_skip(FUSE_CMD_READBACK, sessions, "readback");
    fuse_skip(FUSE_CMD_RELOAD, sessions, "reload");

    // TRANSP_FAIL from a failing transparent run outside the mask
    gidx    = sb.gidx_of(0, 6);
    outside = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
    sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA1, 7, 13));
    run_and_check(apb_regs, outside, 50000);
    sb.collars[gidx].mem.clear_faults();
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_TRANSP_FAIL] && vif.error === 1'b1,
             $sformatf("INT_STATUS %h error_o %b after a failing transparent run", data, vif.error));
    arm_timer(3);
    expect_skip(1, 8'h06, "TRANSP_FAIL set");
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_TRANSP_FAIL | 1 << INT_RUN_DONE));
    expect_sessions(sessions);
    expect_started(2, sessions, "TRANSP_FAIL cleared");
    stop_timer();

    // RUN_ERROR from an in-field start that is refused
    outside       = new(0);
    outside.mask  = 16'h0040;
    outside.pairs = '{make_pair(ALG_MATS_PLUS)};
    configure(apb_regs, outside);
    sb.expect_refusal(outside);
    mark_dones();
    apb_regs.write(hub(HUB_RUN_START), 32'h101);
    wait_dones(8'h01, 2000, "refused in-field start of controller 0");
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_RUN_ERROR] && !data[INT_WATCHDOG] && !data[INT_TRANSP_FAIL],
             $sformatf("INT_STATUS %h after a refused in-field start", data));
    arm_timer(3);
    expect_skip(1, 8'h06, "RUN_ERROR set");
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_ERROR | 1 << INT_RUN_DONE));
    expect_sessions(sessions);
    expect_started(2, sessions, "RUN_ERROR cleared");
    stop_timer();

    // A mask controller whose session is not transparent refuses the period
    plain       = new(2);
    plain.mask  = 16'h0020;
    plain.pairs = '{make_pair(ALG_MATS_PLUS)};
    configure(apb_regs, plain);
    arm_timer(3);
    sb.expect_session(sessions[0]);
    sb.expect_refusal(plain);
    quiet_start(2);
    mark_dones();
    catch_start(1, sessions, "period over a session that is not transparent");
    wait_dones(8'h06, 40000, "period over a session that is not transparent");
    quiet_enable = 1'b0;
    tb_check(quiet_admits == 0 && quiet_requests == 0 && quiet_ops == 0,
             $sformatf("controller 2 refusing the period: %0d ADMIT, %0d quiesce requests, %0d test operations",
                       quiet_admits, quiet_requests, quiet_ops));
    apb_regs.read(ctrl_reg(2, CTRL_STATUS), data);
    tb_check(data[11:8] == ERR_NOT_TRANSPARENT, $sformatf("controller 2 STATUS %h after the period", data));
    apb_regs.read_check(ctrl_reg(2, CTRL_RESULT_BASE + 12'(4 * 5)), 32'h0,
                        "RESULT[5] of controller 2 after the refused period");
    finish_run('{sessions[0]}, "controller 1 beside the refusal");
    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[18] && !data[17], $sformatf("RUN_STATUS %h after the refused period", data));
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_RUN_ERROR], $sformatf("INT_STATUS %h after the refused period", data));
    expect_skip(2, 8'h06, "RUN_ERROR from the refused period");
    configure(apb_regs, sessions[1]);
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_ERROR | 1 << INT_RUN_DONE));
    expect_sessions(sessions);
    expect_started(3, sessions, "controller 2 transparent again");
    stop_timer();

    // WATCHDOG left set after RUN_ERROR is cleared
    gidx    = sb.gidx_of(0, 0);
    outside = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)});
    read_repair_words(gidx, previous);
    apb_regs.write(hub(HUB_WATCHDOG), 32'd2000);
    mark_dones();
    start_session(apb_regs, outside);
    wait_dones(8'h01, 20000, "watchdog run of controller 0");
    apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
    check_aborted(gidx, previous, ERR_WATCHDOG, "watchdog run of controller 0");
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_WATCHDOG] && data[INT_RUN_ERROR],
             $sformatf("INT_STATUS %h after the watchdog", data));
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_ERROR | 1 << INT_RUN_DONE));
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_WATCHDOG] && !data[INT_RUN_ERROR], $sformatf("INT_STATUS %h, WATCHDOG alone expected",
                                                                   data));
    arm_timer(3);
    expect_skip(1, 8'h06, "WATCHDOG set");
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_WATCHDOG));
    expect_sessions(sessions);
    expect_started(2, sessions, "WATCHDOG cleared");
    stop_timer();
    check_counters("end of the skip causes");
  endtask
endclass

class test_period_start_race extends tb_env;
  virtual task body();
    session_cfg  sessions [$];
    longint      wanted   [$];
    bit          flags    [$];
    longint      called;
    longint      duration;
    longint      correction;
    longint      offset;
    int unsigned k;
    int unsigned outcomes[2];
    bit          write_first;
    bit          hit;
    apb_regs.lock(8'h02);
    sessions.push_back(one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS)}));

    // Length of a hub write from the call to its return
    @(negedge vif.clk);
    called = vif.cycle;
    apb_regs.write(hub(HUB_PERIOD_MASK), 32'h2);
    duration = vif.cycle - called;
    period_setup(sessions, 3);

    wanted     = '{0, 1, -1, 2, -3, 3, 0, 1, -1};
    flags      = '{0, 0, 0, 0, 0, 0, 1, 1, 1};
    outcomes   = '{0, 0};
    correction = 0;
    k          = 2;
    foreach (wanted[i]) begin
      hit = 1'b0;
      for (int attempt = 0; attempt < 3 && !hit; attempt++) begin
        // An expiry too close to aim at runs as usual
        while (expiry_start(k) + wanted[i] - write_lag - duration + correction < vif.cycle + 8) begin
          expect_sessions(sessions);
          expect_started(k, sessions, $sformatf("expiry %0d, too close to aim at", k));
          k++;
        end
        expiry_race_trial(sessions, k, wanted[i], flags[i], correction, duration, offset, write_first);
        outcomes[write_first]++;
        hit        = offset == wanted[i];
        correction += wanted[i] - offset;
        k++;
      end
      tb_check(hit, $sformatf("RUN_START write never placed at offset %0d", wanted[i]));
    end
    stop_timer();
    $display("MEASURE: write first %0d times, expiry first %0d times", outcomes[1], outcomes[0]);
    tb_check(outcomes[0] > 0 && outcomes[1] > 0, "only one order of write and expiry was seen");
  endtask
endclass

// ============================================================================
// Period timer: a failing in-field run is held for the handler
// ============================================================================

class test_period_fail_hold extends tb_env;
  virtual task body();
    session_cfg  sessions [$];
    session_cfg  outside;
    logic [31:0] kept   [$];
    logic [31:0] data;
    logic [11:0] offsets [$];
    int unsigned gidx;
    int unsigned outside_gidx;
    apb_regs.lock(8'h03);
    gidx         = sb.gidx_of(1, 11);
    outside_gidx = sb.gidx_of(0, 6);
    sessions.push_back(one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS)}));
    prime_collars(sessions);
    calibrate_write(sessions);
    apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_PERIOD_SKIP));

    // A transparent FAIL sets TRANSP_FAIL without the in-field flag too
    outside = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
    sb.collars[outside_gidx].mem.add_fault(fault_at(FAULT_SA1, 7, 13));
    run_and_check(apb_regs, outside, 50000);
    sb.collars[outside_gidx].mem.clear_faults();
    tb_check(sb.collars[outside_gidx].result.verdict == VERDICT_FAIL, "stuck cell of collar 0.6 passed");
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_TRANSP_FAIL] && !data[INT_RUN_ERROR],
             $sformatf("INT_STATUS %h after a transparent FAIL started without the flag", data));
    check_pins(data, "transparent FAIL");
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    apb_regs.read(hub(HUB_INT_STATUS), data);
    check_pins(data, "TRANSP_FAIL cleared");

    // In-field run over two stuck cells
    sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA1, 1, 37));
    sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA0, 3, 100));
    configure_all(sessions);
    apb_regs.write(hub(HUB_PERIOD_MASK), 32'h2);
    arm_timer(3);
    expect_sessions(sessions);
    mark_dones();
    catch_start(1, sessions, "failing in-field run");
    wait_dones(8'h02, 40000, "failing in-field run");
    tb_check(sb.collars[gidx].result_seen && sb.collars[gidx].result.verdict == VERDICT_FAIL,
             $sformatf("in-field run over stuck cells: verdict %s", sb.collars[gidx].result.verdict.name()));
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_TRANSP_FAIL] && !data[INT_RUN_ERROR] && vif.error === 1'b1,
             $sformatf("INT_STATUS %h error_o %b after the failing in-field run", data, vif.error));
    apb_regs.read(ctrl_reg(1, CTRL_STATUS), data);
    tb_check(data[11:8] == ERR_NONE, $sformatf("STATUS %h, a FAIL verdict is no session error", data));

    // Results and records, read without popping
    offsets = '{CTRL_RESULT_BASE + 12'(4 * 11), CTRL_STATUS, CTRL_FIFO_COUNT, CTRL_FAIL_COUNT,
                CTRL_OVERFLOW_COUNT, CTRL_POP_COUNT, CTRL_SIG_INFO};
    for (int w = 0; w < int'(SIG_WORDS); w++) begin
      offsets.push_back(CTRL_SIG_PRED_BASE + 12'(4 * w));
      offsets.push_back(CTRL_SIG_SEEN_BASE + 12'(4 * w));
    end
    foreach (offsets[i]) begin
      apb_regs.read(ctrl_reg(1, offsets[i]), data);
      kept.push_back(data);
    end
    tb_check(kept[0][2:0] == VERDICT_FAIL && kept[0][13] && kept[2] == sb.fail_total(1) &&
             kept[3] == sb.fail_total(1) && sb.fail_total(1) > 0 && kept[6][0],
             $sformatf("after the failing run: RESULT %h FIFO_COUNT %0d FAIL_COUNT %0d SIG_INFO %h, the model gives %0d records",
                       kept[0], kept[2], kept[3], kept[6], sb.fail_total(1)));

    // Following expiries are skipped and change nothing
    for (int k = 2; k <= 3; k++) begin
      expect_skip(k, 8'h02, $sformatf("expiry %0d with TRANSP_FAIL set", k));
      foreach (offsets[i]) begin
        apb_regs.read_check(ctrl_reg(1, offsets[i]), kept[i],
                            $sformatf("controller 1 offset %h after skipped expiry %0d", offsets[i], k));
      end
    end

    // The handler reads the results and records, then clears TRANSP_FAIL
    check_results(apb_regs, sessions[0]);
    check_fifo(apb_regs, 1);
    sb.collars[gidx].mem.clear_faults();
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_TRANSP_FAIL | 1 << INT_RUN_DONE));
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(!data[INT_TRANSP_FAIL], $sformatf("INT_STATUS %h after the handler cleared TRANSP_FAIL", data));
    check_pins(data, "handler done");
    expect_sessions(sessions);
    expect_started(4, sessions, "first expiry after the handler");
    stop_timer();
    check_counters("end of the failing run");
  endtask
endclass

// ============================================================================
// Period timer: core resets
// ============================================================================

class test_period_reset extends tb_env;
  virtual task body();
    session_cfg  sessions [$];
    logic [31:0] data;
    longint      due;
    longint      reset_at;
    longint      loaded_low;
    longint      loaded_high;
    int unsigned certain;
    int unsigned doubtful;
    int unsigned next;
    apb_regs.lock(8'h06);
    sessions.push_back(one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS)}));
    sessions.push_back(one_transparent(2, 5, '{intra_pair(ALG_MATS_PLUS, 3, 1'b1)}));
    period_setup(sessions, 3);

    // Core reset halfway to the next expiry
    due = expiry_start(2);
    tb_check(vif.cycle < due - 400, "checks of the first run ended too close to the next expiry");
    wait_until((vif.cycle + due) / 2);
    core_reset();
    reset_at      = vif.cycle;
    timer_units   = 0;
    model_started = 0;
    model_skipped = 0;
    apb_regs.read_check(hub(HUB_PERIOD), 32'h0, "PERIOD after the core reset");
    apb_regs.read_check(hub(HUB_PERIOD_MASK), 32'h0, "PERIOD_MASK after the core reset");
    check_counters("after the core reset");
    apb_regs.read_check(hub(HUB_INT_STATUS), 32'h0, "INT_STATUS after the core reset");
    apb_regs.read_check(hub(HUB_INT_ENABLE), 32'h0, "INT_ENABLE after the core reset");
    apb_regs.read_check(hub(HUB_LOCK_STATUS), 32'h0, "LOCK_STATUS after the core reset");
    apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0, "RUN_STATUS after the core reset");
    wait_repair_ready();

    // Nothing starts until the timer is programmed again
    wait_until(reset_at + 5 * 3 * PERIOD_UNIT);
    tb_check(count_starts(8'hFF, reset_at, vif.cycle) == 0, "START after the core reset without a new PERIOD");
    check_counters("five old periods after the core reset");
    apb_regs.read_check(hub(HUB_INT_STATUS), 32'h0, "INT_STATUS five old periods after the core reset");

    // Programmed again during the power-up load of a second reset
    core_reset();
    reset_at = vif.cycle;
    apb_regs.lock(8'h06);
    apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_PERIOD_SKIP));
    apb_regs.write(hub(HUB_PERIOD_MASK), 32'h6);
    configure_all(sessions);
    expect_sessions(sessions);
    arm_timer(1);
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[4] && !data[5], $sformatf("FUSE_STATUS %h, the load ended before the timer was armed",
                                            data));
    loaded_low  = vif.cycle;
    loaded_high = vif.cycle;
    forever begin
      apb_regs.read(hub(HUB_FUSE_STATUS), data);
      if (data[5]) begin
        loaded_high = vif.cycle;
        break;
      end
      loaded_low = vif.cycle;
      if (vif.cycle > reset_at + 700000) begin
        tb_fail($sformatf("FUSE_STATUS %h, load not ended", data));
        break;
      end
    end

    // Expiries before the end of the load are skipped
    certain  = 0;
    doubtful = 0;
    next     = 1;
    while (expiry_start(next) <= loaded_high + EXPIRY_SLACK) begin
      if (expiry_start(next) < loaded_low - EXPIRY_SLACK) certain++;
      else doubtful++;
      next++;
    end
    $display("INFO: load ended between %0d and %0d, %0d cycles after the reset, %0d expiries before it, %0d at its end",
             loaded_low, loaded_high, loaded_high - reset_at, certain, doubtful);
    tb_check(certain >= 2, $sformatf("only %0d expiries fell in the power-up load", certain));
    tb_check(count_starts(8'hFF, reset_at, vif.cycle) == 0, "START during the power-up load");
    apb_regs.read(hub(HUB_PERIOD_SKIPPED), data);
    tb_check(data >= certain && data <= certain + doubtful,
             $sformatf("PERIOD_SKIPPED %0d after the load, %0d expiries fell in it", data, certain));
    model_skipped = data;
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_PERIOD_SKIP], $sformatf("INT_STATUS %h after skips in the load", data));
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_PERIOD_SKIP));

    // The timer runs at one unit, so it is stopped before the checks
    mark_dones();
    catch_start(next, sessions, "first expiry after the power-up load");
    stop_timer();
    finish_run(sessions, "first run after the power-up load");
    check_counters("after the power-up load");
  endtask
endclass

class test_held_infield_abort extends tb_env;
  virtual task body();
    session_cfg session;
    apb_regs.lock(8'h01);
    run_and_check(apb_regs, one_collar(0, 6, '{make_pair(ALG_MATS_PLUS)}), 50000);
    expect_all_held("after the run that is not transparent");
    session = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
    configure(apb_regs, session);
    held_sweep(session, 6, 1'b1, "in-field transparent run");
  endtask
endclass

class test_held_abort_before_grant extends tb_env;
  virtual task body();
    session_cfg session;
    apb_regs.lock(8'h01);
    expect_all_held("after the power-up load");
    session = one_collar(0, 6, '{make_pair(ALG_MATS_PLUS)});
    configure(apb_regs, session);
    held_sweep(session, 6, 1'b0, "run that is not transparent");
  endtask
endclass
