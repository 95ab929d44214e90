// ============================================================================
// tb_sched_tests.svh : scheduler, sideband, watchdog and pause tests
// ============================================================================

class test_quiesce_timeout_rerun extends tb_env;
  virtual task body();
    session_cfg  session;
    session_cfg  list[$];
    logic [31:0] data;
    int unsigned ops_at_drop;
    int unsigned ops_after;
    apb_regs.lock(8'h01);
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'd300);
    session = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)});
    list.push_back(session);
    configure(apb_regs, session);
    sb.expect_session(session);
    apb_regs.write(hub(HUB_RUN_START), 32'h1);

    // Drop the acknowledge in the middle of element 1 and never return it
    while (sb.collars[0].ops_seen < 1536 + 700) @(posedge vif.clk);
    client_drop_back[0] = 0;
    client_drop_ack[0]  = 1'b1;
    @(posedge vif.clk);
    ops_at_drop = sb.collars[0].ops_seen;
    wait_done(apb_regs, 8'h01, 20000, 200);
    ops_after = sb.collars[0].ops_seen - ops_at_drop;
    $display("MEASURE: %0d operations reached the macro after the acknowledge fell", ops_after);
    tb_check(ops_after <= 16, $sformatf("%0d operations after the acknowledge fell", ops_after));
    tb_check(sb.collars[0].result_seen && sb.collars[0].result.verdict == VERDICT_ABORTED &&
             sb.collars[0].result.error == ERR_QUIESCE_TIMEOUT,
             $sformatf("result verdict %0d error %0d, expected ABORTED with QUIESCE_TIMEOUT",
                       sb.collars[0].result.verdict, sb.collars[0].result.error));
    apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE), data);
    tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == ERR_QUIESCE_TIMEOUT,
             $sformatf("RESULT[0] %h", data));
    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[16], $sformatf("RUN_STATUS %h has no error bit for controller 0", data));
    apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
    tb_check(data[11:8] == ERR_QUIESCE_TIMEOUT, $sformatf("STATUS session error %0d", data[11:8]));
    apb_regs.read_check(hub(HUB_REPAIR_BASE + 12'hC), 32'h1,
                        "repair entry after an aborted collar that held it, applied alone set");
    apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, "WEIGHT_SUM after the abort");
    wait_cycles(4);
    tb_check(vif.quiesce_req[0] == 1'b0, "quiesce request still high after the result");

    // Clean rerun
    wait_cycles(20);
    session = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)});
    run_and_check(apb_regs, session, 200000);
  endtask
endclass

class test_budget extends tb_env;
  virtual task body();
    session_cfg  list[$];
    session_cfg  session;
    logic [31:0] data;
    int unsigned big;
    int unsigned first;
    int unsigned second;
    big    = sb.gidx_of(1, 0);
    first  = sb.gidx_of(2, 3);
    second = sb.gidx_of(3, 0);
    apb_regs.lock(8'h0E);

    // Weight above the budget
    apb_regs.write(hub(HUB_BUDGET), 32'(CFG.collar[big].weight - 1));
    budget_model = int'(CFG.collar[big].weight) - 1;
    session = one_collar(1, 0, '{make_pair(ALG_MATS_PLUS)});
    list.push_back(session);
    configure(apb_regs, session);
    sb.expect_session(session);
    apb_regs.write(hub(HUB_RUN_START), 32'h2);
    wait_done(apb_regs, 8'h02, 50000, 200);
    apb_regs.read(ctrl_reg(1, CTRL_RESULT_BASE), data);
    tb_check(data[2:0] == VERDICT_DENIED && data[8:5] == ERR_BUDGET && !data[12],
             $sformatf("RESULT %h, expected DENIED with BUDGET and held clear", data));
    tb_check(sb.collars[big].denied && sb.collars[big].deny_reason == ERR_BUDGET, "no DENY with BUDGET on the sideband");
    tb_check(sb.collars[big].ops_seen == 0, "denied collar was tested");

    // The denial is the session error
    apb_regs.read_check(ctrl_reg(1, CTRL_STATUS), {20'h0, 4'(ERR_BUDGET), 8'h03},
                        "STATUS after a denied session", 32'h0000_0F03);
    apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0002_0200, "RUN_STATUS after a denied session");
    apb_regs.read_check(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_ERROR),
                        "INT_STATUS after a denied session", 32'(1 << INT_RUN_ERROR));

    // Two controllers under a budget that admits one collar at a time
    apb_regs.write(hub(HUB_BUDGET), 32'(CFG.collar[first].weight));
    budget_model = int'(CFG.collar[first].weight);
    tb_check(CFG.collar[second].weight <= CFG.collar[first].weight &&
             CFG.collar[second].weight + CFG.collar[first].weight > CFG.collar[first].weight,
             "budget test collars do not fit the plan");
    list.delete();
    list.push_back(one_collar(2, 3, '{make_pair(ALG_MATS_PLUS)}));
    list.push_back(one_collar(3, 0, '{make_pair(ALG_MATS_PLUS)}));
    foreach (list[i]) begin
      configure(apb_regs, list[i]);
      sb.expect_session(list[i]);
    end
    apb_regs.write(hub(HUB_RUN_START), 32'h0C);
    wait_cycles(50);
    apb_regs.write(hub(HUB_BUDGET), 32'hFFFF, ST_BUSY);

    // Configuration of a running controller
    apb_regs.read_check(ctrl_reg(3, CTRL_STATUS), 32'h1, "STATUS of a running controller", 32'h3);
    apb_regs.write(ctrl_reg(3, CTRL_PAIR_COUNT), 32'h2, ST_BUSY);
    apb_regs.write(ctrl_reg(3, CTRL_PROG_LEN), 32'h3, ST_BUSY);
    apb_regs.read_check(ctrl_reg(3, CTRL_PAIR_COUNT), 32'h1, "PAIR_COUNT after a write while running");
    apb_regs.read_check(ctrl_reg(3, CTRL_PROG_LEN), 32'h0, "PROG_LEN after a write while running");
    wait_done(apb_regs, 8'h0C, 400000);
    foreach (list[i]) begin
      check_results(apb_regs, list[i]);
      check_fifo(apb_regs, list[i].ctrl);
    end
    tb_check(grant_cycle[second] > result_cycle[first] || grant_cycle[first] > result_cycle[second],
             "the two collars were granted at once");
    apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, "WEIGHT_SUM after the run");
  endtask
endclass

// Abort swept across the grant and across the result of a small collar
class test_abort_cross extends tb_env;
  virtual task body();
    session_cfg  session;
    logic [31:0] data;
    int unsigned gidx;
    int unsigned outcomes[5];
    logic [31:0] entry;
    gidx = sb.gidx_of(0, 8);
    apb_regs.lock(8'h01);
    session = one_collar(0, 8, '{make_pair(ALG_MATS_PLUS)});
    client_ack_delay[gidx] = 40;

    for (int offset = 20; offset < 80; offset += 3) begin
      apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 12)), entry);
      start_session(apb_regs, session);
      wait (vif.quiesce_req[gidx] === 1'b1);
      wait_cycles(offset);
      apb_regs.write(hub(HUB_RUN_ABORT), 32'h1);
      wait_done(apb_regs, 8'h01, 20000, 50);
      check_after_abort(gidx, offset, entry, outcomes);
    end

    client_ack_delay[gidx] = 4;
    for (int offset = 300; offset < 400; offset += 5) begin
      apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 12)), entry);
      start_session(apb_regs, session);
      wait (grant_open[0] === 1'b1);
      wait_cycles(offset);
      apb_regs.write(hub(HUB_RUN_ABORT), 32'h1);
      wait_done(apb_regs, 8'h01, 20000, 50);
      check_after_abort(gidx, offset, entry, outcomes);
    end
    $display("MEASURE: abort outcomes denied %0d aborted %0d pass %0d", outcomes[VERDICT_DENIED],
             outcomes[VERDICT_ABORTED], outcomes[VERDICT_PASS]);
    tb_check(outcomes[VERDICT_ABORTED] > 0 && outcomes[VERDICT_PASS] > 0,
             "the abort sweep never crossed a result");
  endtask
endclass

class test_sideband_cross extends tb_env;
  virtual task body();
    session_cfg   session;
    session_cfg   second;
    sno_result_t  reference;
    longint       duration;
    int unsigned  gidx;
    int unsigned  crossed  [3];
    int unsigned  decided[3];
    int unsigned  aborted;
    int unsigned  steps;
    cross_plan_e  plan;
    int unsigned  backs    [$];
    int unsigned  timeouts [$];
    int           last_offset;
    gidx          = sb.gidx_of(0, 6);
    session       = new(0);
    session.mask  = 16'h0140;
    session.pairs = '{make_pair(ALG_MATS_PLUS, BG_CHECKER)};
    second        = only_collar(session, 8);
    foreach (crossed[i]) begin
      crossed[i]   = 0;
      decided[i] = 0;
    end
    aborted = 0;
    steps   = 0;
    apb_regs.lock(8'h01);
    configure(apb_regs, session);

    // Undisturbed run gives the result and the grant to RESULT time
    watch_collar(0, 6);
    sb.expect_session(session);
    apb_regs.write(hub(HUB_RUN_START), 32'h1);
    wait_done(apb_regs, 8'h01, 50000, 100);
    check_results(apb_regs, session);
    check_fifo(apb_regs, 0);
    tb_check(watch_results == 1 && watch_grants == 1 && watch_result_shown > watch_grant_cycle,
             $sformatf("reference run: %0d grants, %0d results", watch_grants, watch_results));
    reference = watch_result;
    duration  = watch_result_shown - watch_grant_cycle;
    $display("MEASURE: collar 0.6 RESULT shown %0d cycles after its GRANT", duration);

    // The acknowledge falls once per run, swept over the last cycles of the
    // collar. The RESUME plan returns it after one to three cycles and the
    // ABORT_COLLAR plan never returns it, under short quiesce timeouts.
    for (int p = 0; p < 3; p++) begin
      plan = cross_plan_e'(p);
      case (plan)
        CROSS_PAUSE: begin
          backs    = '{80};
          timeouts = '{1024};
        end
        CROSS_RESUME: begin
          backs    = '{1, 2, 3};
          timeouts = '{1024};
        end
        default: begin
          backs    = '{0};
          timeouts = '{1, 2, 4, 8};
        end
      endcase

      // Collar 0.8 is admitted while the short timeout is being restored. No
      // ABORT_COLLAR can follow a RESULT the hub has taken, so that plan stops
      // short of it.
      client_ack_delay[sb.gidx_of(0, 8)] = plan == CROSS_ABORT_COLLAR ? 40 : 4;
      last_offset = plan == CROSS_ABORT_COLLAR ? -1 : 2;
      foreach (timeouts[t]) begin
        foreach (backs[b]) begin
          for (longint offset = duration - 24; offset <= duration + last_offset; offset++) begin
            cross_step(session, second, gidx, reference, duration, offset, backs[b], timeouts[t],
                       crossed, decided, aborted);
            steps++;
          end
        end
      end
    end

    $display("MEASURE: %0d runs, crossings PAUSE %0d RESUME %0d ABORT_COLLAR %0d, after the decision %0d %0d %0d, %0d aborted collars",
             steps, crossed[0], crossed[1], crossed[2], decided[0], decided[1], decided[2],
             aborted);
    tb_check(crossed[0] > 0, "no PAUSE reached the controller after its RESULT left");
    tb_check(crossed[1] > 0, "no RESUME reached the controller after its RESULT left");
    tb_check(crossed[2] > 0, "no ABORT_COLLAR reached the controller after its RESULT left");

    // Undisturbed run after the sweep
    client_ack_delay[sb.gidx_of(0, 8)] = 4;
    watch_enable = 1'b0;
    run_and_check(apb_regs, session, 50000);
  endtask
endclass

// A collar whose client never acknowledges holds the admission queue until
// the watchdog ends the run, while a collar of another controller is granted
class test_watchdog_quiesce extends tb_env;
  virtual task body();
    session_cfg   first;
    session_cfg   other;
    session_cfg   list[$];
    logic [31:0]  data;
    logic [31:0]  entry_before[4];
    int unsigned  stuck;
    int unsigned  running;
    int unsigned  aborts_before[2];
    sno_verdict_e verdict;
    stuck   = sb.gidx_of(0, 8);
    running = sb.gidx_of(1, 1);
    apb_regs.lock(8'h03);
    sb.collars[running].mem.add_fault(fault_at(FAULT_SA1, 3, 800));

    first       = new(0);
    first.mask  = 16'h0140;
    first.pairs = '{make_pair(ALG_MATS_PLUS)};
    other       = one_collar(1, 1, '{make_pair(ALG_MATS_PLUS)});
    configure(apb_regs, first);
    configure(apb_regs, other);
    sb.expect_session(first);
    sb.expect_session(other);
    read_repair_words(running, entry_before);
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'hFFFF);
    apb_regs.write(hub(HUB_WATCHDOG), WATCHDOG_SHORT);
    apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_WATCHDOG));
    client_never_ack[stuck] = 1'b1;
    aborts_before[0] = aborts[0];
    aborts_before[1] = aborts[1];
    apb_regs.write(hub(HUB_RUN_START), 32'h3);
    wait_done(apb_regs, 8'h03, 3 * WATCHDOG_SHORT, 200);
    client_never_ack[stuck] = 1'b0;
    check_watchdog_abort(0, aborts_before[0], "controller 0");
    check_watchdog_abort(1, aborts_before[1], "controller 1");

    // Collar 0.6 finished before the watchdog
    check_results(apb_regs, only_collar(first, 6));

    // The waiting admission is denied and its request withdrawn
    tb_check(sb.collars[stuck].denied, "collar 0.8 not denied after the watchdog");
    tb_check(sb.collars[stuck].deny_reason inside {ERR_ABORTED, ERR_WATCHDOG},
             $sformatf("collar 0.8 denied with %s", sb.collars[stuck].deny_reason.name()));
    $display("INFO: collar 0.8 denied with %s", sb.collars[stuck].deny_reason.name());
    apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * 8)), data);
    tb_check(data[2:0] == VERDICT_DENIED && data[8:5] == sb.collars[stuck].deny_reason && !data[12],
             $sformatf("RESULT[8] of controller 0 is %h", data));
    tb_check(vif.quiesce_req[stuck] == 1'b0, "quiesce request of collar 0.8 still high");
    apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
    tb_check(data[11:8] == sb.collars[stuck].deny_reason,
             $sformatf("controller 0 session error %0d", data[11:8]));

    // The granted collar ends ABORTED with WATCHDOG and keeps its table entry
    tb_check(sb.collars[running].result_seen, "no RESULT of collar 1.1");
    verdict = sno_verdict_e'(sb.collars[running].result.verdict);
    tb_check(verdict == VERDICT_ABORTED && sb.collars[running].result.error == ERR_WATCHDOG,
             $sformatf("collar 1.1 verdict %s error %s, expected ABORTED with WATCHDOG", verdict.name(),
                       sb.collars[running].result.error.name()));
    apb_regs.read(ctrl_reg(1, CTRL_RESULT_BASE + 12'(4 * 1)), data);
    tb_check(data[12:0] == result_bits(sb.collars[running].result),
             $sformatf("RESULT[1] of controller 1 is %h", data));
    check_aborted_entry(running, entry_before, sb.collars[running].result, "collar 1.1");
    apb_regs.read(ctrl_reg(1, CTRL_STATUS), data);
    tb_check(data[11:8] == ERR_WATCHDOG, $sformatf("controller 1 session error %0d", data[11:8]));
    tb_check(sb.fail_total(1) > 0, "the stuck cell of collar 1.1 was not reached before the watchdog");
    check_fifo(apb_regs, 0);
    check_fifo(apb_regs, 1);

    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[23:16] == 8'h03 && data[15:8] == 8'h03 && data[7:0] == 8'h00,
             $sformatf("RUN_STATUS %h after the watchdog", data));
    apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, "WEIGHT_SUM after the watchdog");
    tb_check(vif.quiesce_req == '0, "quiesce requests high after the watchdog");
    check_watchdog_interrupt("quiesce watchdog");

    // Clean rerun with the watchdog off
    apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'd1024);
    expect_bira = 1'b1;
    list = '{first, other};
    run_sessions(apb_regs, list, 400000);
    foreach (list[i]) begin
      check_results(apb_regs, list[i]);
      check_fifo(apb_regs, list[i].ctrl);
    end
    apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0000_0300, "RUN_STATUS after the rerun");
    sb.collars[running].mem.clear_faults();
  endtask
endclass

class test_watchdog_ring extends tb_env;
  virtual task body();
    session_cfg  session;
    word_list_t  prog;
    logic [31:0] data;
    logic [31:0] links_before;
    logic [31:0] links_after;
    logic [31:0] entry_before[4];
    int unsigned gidx;
    int unsigned aborts_before;
    longint      limit;
    gidx = sb.gidx_of(1, 11);
    apb_regs.lock(8'h02);

    // A long pause element keeps the collar granted past the watchdog
    prog = '{march_word(DIR_UP, '{OP_W0}), pause_word(200000), march_word(DIR_DOWN, '{OP_R0, OP_W1}),
             march_word(DIR_UP, '{OP_R1})};
    session              = one_collar(1, 11, '{make_pair(ALG_USER)});
    session.user_program = prog;
    configure(apb_regs, session);
    sb.expect_session(session);
    read_repair_words(gidx, entry_before);
    apb_regs.read(hub(HUB_NET_LINK), links_before);
    apb_regs.write(hub(HUB_WATCHDOG), WATCHDOG_SHORT);
    apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_WATCHDOG));
    aborts_before = aborts[1];
    apb_regs.write(hub(HUB_RUN_START), 32'h2);

    // Node 1 goes silent once the collar is in its pause
    limit = vif.cycle + 20000;
    while (sb.collars[gidx].ops_seen < 64 && vif.cycle < limit) @(posedge vif.clk);
    tb_check(sb.collars[gidx].ops_seen == 64, $sformatf("collar 1.11 issued %0d operations before the pause",
                                                        sb.collars[gidx].ops_seen));
    mute_node = 1;
    jtag_regs.read(ctrl_reg(1, CTRL_STATUS), data, ST_LINK);
    wait_done(apb_regs, 8'h02, 3 * WATCHDOG_SHORT, 200);
    jtag_regs.read(ctrl_reg(1, CTRL_RESULT_BASE + 12'(4 * 11)), data, ST_LINK);
    tb_check(sb.collars[gidx].ops_seen == 64, $sformatf("collar 1.11 issued %0d operations in its pause",
                                                        sb.collars[gidx].ops_seen));
    check_watchdog_abort(1, aborts_before, "silent node");

    // Sideband view while the node is silent
    tb_check(sb.collars[gidx].result_seen && sb.collars[gidx].result.verdict == VERDICT_ABORTED &&
             sb.collars[gidx].result.error == ERR_WATCHDOG,
             $sformatf("collar 1.11 result seen %0d verdict %0d error %0d, expected ABORTED with WATCHDOG",
                       sb.collars[gidx].result_seen, sb.collars[gidx].result.verdict,
                       sb.collars[gidx].result.error));
    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[17] && data[9] && !data[1], $sformatf("RUN_STATUS %h after the watchdog", data));
    apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, "WEIGHT_SUM after the watchdog");
    tb_check(vif.quiesce_req[gidx] == 1'b0, "quiesce request of collar 1.11 still high");
    apb_regs.read(hub(HUB_NET_LINK), links_after);
    tb_check(links_after == links_before + 2, $sformatf("NET_LINK went from %0d to %0d over two silent accesses",
                                                        links_before, links_after));
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_LINK], $sformatf("INT_STATUS %h lacks LINK", data));
    check_watchdog_interrupt("ring watchdog");

    // Two LINK errors stay below the node-down limit, so the node answers again
    mute_node = -1;
    $display("MEASURE: %0d requests for node 1 taken off the ring", muted_packets);
    apb_regs.read(ctrl_reg(1, CTRL_STATUS), data);
    tb_check(data[1:0] == 2'd3 && data[11:8] == ERR_WATCHDOG,
             $sformatf("controller 1 STATUS %h, expected DONE with session error WATCHDOG", data));
    apb_regs.read(ctrl_reg(1, CTRL_RESULT_BASE + 12'(4 * 11)), data);
    tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == ERR_WATCHDOG,
             $sformatf("RESULT[11] of controller 1 is %h", data));
    tb_check(data[12:0] == result_bits(sb.collars[gidx].result),
             $sformatf("RESULT[11] %h differs from the sideband result", data));
    check_aborted_entry(gidx, entry_before, sb.collars[gidx].result, "collar 1.11");
    check_fifo(apb_regs, 1);

    // Clean rerun, the same program with a short pause
    apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
    session.user_program[1] = pause_word(100);
    run_and_check(apb_regs, session, 50000);
    apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0000_0200, "RUN_STATUS after the rerun");
    run_and_check(apb_regs, one_collar(1, 11, '{make_pair(ALG_MATS_PLUS)}), 50000);
  endtask
endclass

// ============================================================================
// ABORT between GRANT and own_gnt
// ============================================================================

// The stages keep their reset value after a failed load, so a repair write
// into the collar shows on its pins
class test_abort_before_own extends tb_env;
  virtual task body();
    fuse_model   model;
    session_cfg  session;
    logic [31:0] previous[4];
    logic [N-1:0] held;
    int unsigned gidx;
    int unsigned windows;
    int unsigned late;
    int          offset;
    int          first;
    longint      rise;
    longint      issue;
    longint      lead;
    string       name;
    gidx = RECOVER_GIDX;
    plant_records(model);
    chain_fault(CHAIN_OUT_HIGH);
    power_up_load(1'b0);
    check_chain_state(apb_regs, model, 1'b1, no_collars(), "stuck output before the aborts");
    tb_check(!pins_replace_row(vif.mem_req[gidx].red, RECOVER_ROW),
             "spare row applied although the chain load failed");
    apb_regs.lock(8'h01);
    session = one_collar(0, gidx, '{make_pair(ALG_MATS_PLUS)});

    // Latency from the RUN_ABORT write to ABORT on the sideband
    trace_collar(0, gidx);
    start_session(apb_regs, session);
    wait (vif.quiesce_req[gidx] === 1'b1);
    rise = vif.cycle;
    wait (trace_grant >= 0);
    wait_cycles(200);
    issue = vif.cycle;
    apb_regs.write(hub(HUB_RUN_ABORT), 32'h1);
    wait_done(apb_regs, 8'h01, 20000, 50);
    lead = trace_abort - issue;
    $display("INFO: GRANT %0d cycles after the quiesce request, own_gnt %0d after GRANT, ABORT %0d after the write",
             trace_grant - rise, trace_own_gnt - trace_grant, lead);
    first = int'(trace_grant - rise - lead) - 3;
    if (first < 0) first = 0;
    power_up_load(1'b0);
    apb_regs.lock(8'h01);

    // Sweep the write across the grant
    windows = 0;
    late    = 0;
    for (offset = first; offset < first + 10 && late == 0; offset++) begin
      name = $sformatf("abort offset %0d", offset);
      read_repair_words(gidx, previous);
      trace_collar(0, gidx);
      start_session(apb_regs, session);
      wait (vif.quiesce_req[gidx] === 1'b1);
      wait_cycles(offset);
      apb_regs.write(hub(HUB_RUN_ABORT), 32'h1);
      wait_done(apb_regs, 8'h01, 20000, 50);
      $display("INFO: %s: %s", name, trace_string());
      tb_check(trace_early_writes == 0, $sformatf("%s: %0d repair writes before own_gnt", name,
                                                  trace_early_writes));
      if (trace_grant < 0) continue;
      check_aborted(gidx, previous, ERR_ABORTED, name);
      if (trace_abort > trace_grant && (trace_own_gnt < 0 || trace_own_gnt > trace_abort + 1)) begin
        windows++;
        tb_check(trace_writes == 0, $sformatf("%s: %0d repair writes after an ABORT taken before own_gnt",
                                              name, trace_writes));
        tb_check(!trace_pins_moved, $sformatf("%s: pins moved to %h, were %h", name,
                                              vif.mem_req[gidx].red, trace_pins));
        tb_check(!sb.collars[gidx].result.held, $sformatf("%s: RESULT held set", name));
        read_held(apb_regs, held);
        tb_check(!held[gidx], $sformatf("%s: REPAIR_HELD %h", name, held));
      end else if (trace_own_gnt >= 0 && trace_own_gnt <= trace_abort) begin
        late++;
      end
    end
    $display("MEASURE: %0d aborts between GRANT and own_gnt", windows);
    tb_check(windows > 0, "no ABORT reached the controller between GRANT and own_gnt");
    chain_fault(CHAIN_INTACT);
  endtask
endclass

class test_abort_final extends tb_env;
  virtual task body();
    session_cfg  session;
    logic [31:0] previous[4];
    int unsigned gidx;
    int unsigned resumed;
    int unsigned returned;
    int unsigned orders[2];
    longint      drop;
    longint      target;
    bit          abort_first;
    sno_err_e    expected;
    string       name;
    gidx = sb.gidx_of(0, FINAL_LOCAL);
    apb_regs.lock(8'h01);
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'(FINAL_TIMEOUT));
    session = one_collar(0, FINAL_LOCAL, '{make_pair(ALG_MARCH_CM)});

    // Acknowledge back around the timeout, RESUME after ABORT_COLLAR
    resumed  = 0;
    returned = 0;
    for (int back = FINAL_TIMEOUT - 2; back < FINAL_TIMEOUT + 12; back++) begin
      name = $sformatf("acknowledge back after %0d", back);
      read_repair_words(gidx, previous);
      drop_in_run(session, back, drop);
      wait_done(apb_regs, 8'h01, 40000, 100);
      client_drop_ack[gidx]  = 1'b0;
      client_drop_back[gidx] = 0;
      $display("INFO: %s: %s", name, trace_string());
      if (trace_abort_collar < 0) begin
        tb_check(sb.collars[gidx].result.verdict == VERDICT_PASS,
                 $sformatf("%s: no ABORT_COLLAR and verdict %s", name,
                           sb.collars[gidx].result.verdict.name()));
        continue;
      end
      check_aborted(gidx, previous, ERR_QUIESCE_TIMEOUT, name);
      tb_check(trace_late_ops == 0, $sformatf("%s: %0d test operations after ABORT_COLLAR", name,
                                              trace_late_ops));
      if (trace_ack_back > trace_abort_collar && trace_ack_back < trace_result) returned++;
      if (trace_resume_late >= 0) resumed++;
    end
    $display("MEASURE: %0d acknowledges back between ABORT_COLLAR and RESULT, %0d RESUME messages after ABORT_COLLAR",
             returned, resumed);
    tb_check(returned > 0, "no acknowledge returned between ABORT_COLLAR and the RESULT");

    // RUN_ABORT around the timeout, the first reason stands
    orders = '{0, 0};
    for (int offset = -20; offset < 8; offset += 2) begin
      name = $sformatf("RUN_ABORT at timeout %0d", offset);
      read_repair_words(gidx, previous);
      drop_in_run(session, 0, drop);
      target = drop + longint'(FINAL_TIMEOUT) + longint'(offset);
      while (vif.cycle < target) @(posedge vif.clk);
      apb_regs.write(hub(HUB_RUN_ABORT), 32'h1);
      wait_done(apb_regs, 8'h01, 40000, 100);
      client_drop_ack[gidx] = 1'b0;
      $display("INFO: %s: %s", name, trace_string());
      if (trace_abort < 0 && trace_abort_collar < 0) begin
        tb_fail($sformatf("%s: neither ABORT nor ABORT_COLLAR was sent", name));
        continue;
      end
      abort_first = trace_abort >= 0 && (trace_abort_collar < 0 || trace_abort < trace_abort_collar);
      expected    = abort_first ? trace_abort_reason : trace_collar_reason;
      check_aborted(gidx, previous, expected, name);
      tb_check(trace_late_ops == 0, $sformatf("%s: %0d test operations after ABORT_COLLAR", name,
                                              trace_late_ops));
      if (trace_abort >= 0 && trace_abort_collar >= 0 && trace_abort < trace_result &&
          trace_abort_collar < trace_result) begin
        orders[abort_first]++;
      end
    end
    $display("MEASURE: ABORT_COLLAR first %0d, ABORT first %0d", orders[0], orders[1]);
    tb_check(orders[0] > 0 && orders[1] > 0, "the sweep did not give both orders of ABORT and ABORT_COLLAR");
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
    trace_enable = 1'b0;
  endtask
endclass

class test_pause_start_resume extends tb_env;
  virtual task body();
    early_sweep("March C- on collar 2.6, RESUME", one_collar(2, 6, '{make_pair(ALG_MARCH_CM)}), 6,
                1'b1);
  endtask
endclass

class test_pause_start_abort extends tb_env;
  virtual task body();
    early_sweep("March C- on collar 2.6, ABORT_COLLAR", one_collar(2, 6, '{make_pair(ALG_MARCH_CM)}),
                6, 1'b0);
  endtask
endclass

class test_pause_start_transp_resume extends tb_env;
  virtual task body();
    early_sweep("transparent MATS+ on collar 1.9, RESUME",
                one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)}), 9, 1'b1);
  endtask
endclass

class test_pause_start_transp_abort extends tb_env;
  virtual task body();
    early_sweep("transparent MATS+ on collar 1.9, ABORT_COLLAR",
                one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)}), 9, 1'b0);
  endtask
endclass

// ============================================================================
// RUN_DONE when a finished member of the run starts again
// ============================================================================

// Run 1 holds controller 0 with an empty mask, which sends DONE at once, and
// controller 1 on its smallest memory. Controller 0 is started again on its
// own smallest memory in every cycle around the DONE of controller 1, by a
// RUN_START write and then by a period of the timer. Run 1 must end with that
// DONE whichever comes first, and the restart must end with its own RUN_DONE.
class test_run_done_restart extends tb_env;
  session_cfg  lone;
  session_cfg  idle;
  session_cfg  rerun;
  longint      irq_rises [$];
  longint      lone_done;
  longint      duration;
  longint      latency_low;
  longint      latency_high;
  int unsigned period_units;
  int unsigned first;
  int unsigned second;
  int unsigned deltas [longint];

  virtual task body();
    longint called;
    longint returned;
    longint latency;
    tb_check(NUM_CTRL >= 2, "the test needs two controllers");
    first        = smallest_ram(0);
    second       = smallest_ram(1);
    latency_low  = -1;
    latency_high = -1;
    fork
      watch_irq();
    join_none
    apb_regs.lock(8'h03);
    apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_RUN_DONE));
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);

    // Run 1 alone
    lone  = one_collar(1, second, '{make_pair(ALG_MATS_PLUS)});
    rerun = one_collar(0, first, '{make_pair(ALG_MATS_PLUS)});
    idle  = without_collars(rerun);
    configure(apb_regs, lone);
    configure(apb_regs, idle);
    sb.expect_session(idle);
    sb.expect_session(lone);
    mark_dones();
    @(negedge vif.clk);
    called = vif.cycle;
    apb_regs.write(hub(HUB_RUN_START), 32'h3);
    returned = vif.cycle;
    wait_dones(8'h03, 20000, "run 1 alone");
    duration  = returned - called;
    write_lag = start_cycle[0] - returned;
    lone_done = done_cycle[1] - returned;
    tb_check(done_cycle[0] < done_cycle[1], $sformatf("run 1 alone: controller 0 sent DONE at %0d, after controller 1 at %0d",
                                                      done_cycle[0], done_cycle[1]));
    expect_run_done(done_cycle[1], returned, "run 1 alone", latency);
    check_results(apb_regs, lone);
    check_fifo(apb_regs, 1);
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_DONE));
    $display("MEASURE: run 1 alone: START %0d and DONE of controller 1 %0d cycles after the return of RUN_START, RUN_DONE %0d cycles after that DONE, the write takes %0d cycles",
             write_lag, lone_done, latency, duration);

    // Restart by RUN_START
    sweep(1'b0);

    // Restart by a period, which starts a transparent session in the field
    rerun = one_transparent(0, first, '{make_pair(ALG_MATS_PLUS)});
    idle  = without_collars(rerun);
    configure(apb_regs, rerun);
    period_units = int'((lone_done + duration + RESTART_SPAN + 64) / PERIOD_UNIT) + 1;
    apb_regs.write(hub(HUB_PERIOD_MASK), 32'h1);
    sb.expect_session(rerun);
    mark_dones();
    arm_timer(period_units);
    catch_start(1, '{rerun}, "period of controller 0 alone");
    stop_timer();
    wait_dones(8'h01, 20000, "period of controller 0 alone");
    expect_run_done(done_cycle[0], timer_base, "period of controller 0 alone", latency);
    check_results(apb_regs, rerun);
    check_fifo(apb_regs, 0);
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_DONE));
    sweep(1'b1);
    check_counters("after the restarts by the timer");
  endtask

  // Local index of the RAM collar of the controller with the fewest words
  function int unsigned smallest_ram(int unsigned ctrl);
    int unsigned best;
    int unsigned gidx;
    best = PER_CTRL;
    for (int k = 0; k < PER_CTRL; k++) begin
      gidx = ctrl * PER_CTRL + k;
      if (!(CFG.collar[gidx].port_type inside {PORT_SP, PORT_2P, PORT_DP})) continue;
      if (best == PER_CTRL || CFG.collar[gidx].depth < CFG.collar[ctrl*PER_CTRL+best].depth) best = k;
    end
    if (best == PER_CTRL) begin
      tb_fail($sformatf("controller %0d has no RAM collar", ctrl));
      best = 0;
    end
    return best;
  endfunction

  function session_cfg without_collars(session_cfg session);
    session_cfg copy;
    copy             = new(session.ctrl);
    copy.pairs       = session.pairs;
    copy.scramble    = session.scramble;
    copy.transparent = session.transparent;
    copy.mask        = '0;
    return copy;
  endfunction

  // First cycle of every rise of irq_o, which INT_ENABLE limits to RUN_DONE
  task watch_irq();
    forever begin
      @(posedge vif.irq);
      @(negedge vif.clk);
      if (vif.irq === 1'b1) irq_rises.push_back(vif.cycle);
    end
  endtask

  // RUN_DONE rises after the last DONE of a run and within RUN_DONE_MAX of
  // it, and not between from and that DONE
  task expect_run_done(longint done, longint from, string what, output longint latency);
    logic [31:0] status;
    logic [31:0] state;
    latency = -1;
    wait_until(done + RUN_DONE_MAX + 1);
    foreach (irq_rises[i]) begin
      if (irq_rises[i] <= from) continue;
      if (irq_rises[i] <= done) begin
        tb_fail($sformatf("%s: RUN_DONE at cycle %0d, before the last DONE of the run at %0d", what,
                          irq_rises[i], done));
      end else if (latency < 0 && irq_rises[i] <= done + RUN_DONE_MAX) begin
        latency = irq_rises[i] - done;
      end
    end
    if (latency < 0) begin
      apb_regs.read(hub(HUB_INT_STATUS), status);
      apb_regs.read(hub(HUB_RUN_STATUS), state);
      tb_fail($sformatf("%s: RUN_DONE not set within %0d cycles of the last DONE of the run at cycle %0d, INT_STATUS %h RUN_STATUS %h",
                        what, RUN_DONE_MAX, done, status, state));
      return;
    end
    if (latency_low < 0 || latency < latency_low) latency_low = latency;
    if (latency > latency_high) latency_high = latency;
  endtask

  function string latency_text(longint latency);
    return latency < 0 ? "missing" : $sformatf("%0d cycles", latency);
  endfunction

  task wait_issue(longint target, string what);
    tb_check(vif.cycle < target, $sformatf("%s: write due at cycle %0d, reached at %0d", what, target,
                                           vif.cycle));
    wait_until(target);
  endtask

  task wait_events(int unsigned ctrl, int unsigned dones_due, int unsigned starts_due, string what,
                   output bit ok);
    longint limit;
    limit = vif.cycle + 20000;
    while ((dones[ctrl] < dones_due || starts[0] < starts_due) && vif.cycle < limit) @(negedge vif.clk);
    ok = dones[ctrl] >= dones_due && starts[0] >= starts_due;
    tb_check(ok, $sformatf("%s: %0d of %0d DONE of controller %0d and %0d of %0d START of controller 0 after 20000 cycles",
                           what, dones[ctrl], dones_due, ctrl, starts[0], starts_due));
  endtask

  // Restart START aimed at aim cycles after the DONE of controller 1, and
  // the distance seen
  task restart_trial(bit by_timer, longint aim, string name, output longint delta, output bit valid);
    logic [31:0] data;
    longint      returned;
    longint      due;
    longint      cleared;
    longint      first_latency;
    longint      second_latency;
    int unsigned starts_before;
    int          index;
    bit          ok;
    valid = 1'b0;
    delta = 0;
    apb_regs.write(ctrl_reg(0, CTRL_MASK), 32'h0);
    sb.expect_session(idle);
    sb.expect_session(lone);
    mark_dones();
    starts_before = starts[0];
    if (by_timer) begin
      arm_timer(period_units);
      due = expiry_start(1);
      wait_issue(due - aim - lone_done - duration, name);
    end

    // Run 1, then controller 0 given its memory once it is done
    apb_regs.write(hub(HUB_RUN_START), 32'h3);
    returned = vif.cycle;
    wait_events(0, done_mark[0] + 1, starts_before + 1, name, ok);
    if (!ok) return;
    apb_regs.write(ctrl_reg(0, CTRL_MASK), 32'(rerun.mask));
    sb.expect_session(rerun);
    if (!by_timer) begin
      wait_issue(returned + lone_done + aim - write_lag - duration, name);
      apb_regs.write(hub(HUB_RUN_START), 32'h1);
    end
    wait_events(1, done_mark[1] + 1, starts_before + 2, name, ok);
    if (!ok) return;
    delta = start_cycle[0] - done_cycle[1];
    valid = 1'b1;
    if (deltas.exists(delta)) deltas[delta]++;
    else deltas[delta] = 1;
    name = $sformatf("%s, START %0d cycles from the DONE", name, delta);

    // Run 1 ends with the DONE of controller 1
    expect_run_done(done_cycle[1], returned, {name, ", run 1"}, first_latency);
    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[23:0] == 24'h00_0201, $sformatf("%s: RUN_STATUS %h, controller 1 done and controller 0 running expected",
                                                 name, data));
    if (by_timer) begin
      stop_timer();
      index = find_start(0, due - EXPIRY_SLACK, due + EXPIRY_SLACK);
      tb_check(index >= 0 && start_notes[index].cycle == due && start_notes[index].infield,
               $sformatf("%s: START of the period missing, off its cycle %0d or without the in-field flag",
                         name, due));
      model_started++;
    end
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_DONE));
    cleared = vif.cycle;
    tb_check(vif.irq === 1'b0, $sformatf("%s: irq_o %b after RUN_DONE was cleared", name, vif.irq));
    tb_check(dones[0] == done_mark[0] + 1, $sformatf("%s: controller 0 ended again before RUN_DONE was cleared",
                                                     name));

    // The restart is a run of its own
    wait_events(0, done_mark[0] + 2, starts_before + 2, name, ok);
    if (!ok) return;
    expect_run_done(done_cycle[0], cleared, {name, ", restarted controller 0"}, second_latency);
    apb_regs.read_check(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_DONE), {name, ": INT_STATUS after the restart"});
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_DONE));
    tb_check(sb.collars[sb.gidx_of(1, second)].result.verdict == VERDICT_PASS &&
             sb.collars[sb.gidx_of(0, first)].result.verdict == VERDICT_PASS,
             $sformatf("%s: verdicts %s and %s, both collars must pass", name,
                       sb.collars[sb.gidx_of(1, second)].result.verdict.name(),
                       sb.collars[sb.gidx_of(0, first)].result.verdict.name()));
    $display("INFO: %s: RUN_DONE %s after the DONE of controller 1, %s after the restart ended", name,
             latency_text(first_latency), latency_text(second_latency));
  endtask

  // Every distance within RESTART_SPAN of the DONE, each aimed at up to
  // RESTART_ATTEMPTS times
  task sweep(bit by_timer);
    longint correction;
    longint delta;
    bit     valid;
    bit     hit;
    string  how;
    int     trials;
    how        = by_timer ? "period" : "RUN_START";
    correction = 0;
    trials     = 0;
    deltas.delete();
    latency_low  = -1;
    latency_high = -1;
    for (longint wanted = -longint'(RESTART_SPAN); wanted <= longint'(RESTART_SPAN); wanted++) begin
      hit = deltas.exists(wanted);
      for (int attempt = 0; attempt < RESTART_ATTEMPTS && !hit; attempt++) begin
        restart_trial(by_timer, wanted + correction,
                      $sformatf("restart by %s aimed at %0d", how, wanted), delta, valid);
        trials++;
        if (!valid) continue;
        hit = delta == wanted;
        correction += wanted - delta;
      end
    end
    for (longint wanted = -longint'(RESTART_SPAN); wanted <= longint'(RESTART_SPAN); wanted++) begin
      tb_check(deltas.exists(wanted),
               $sformatf("restart by %s: no trial put the START of controller 0 %0d cycles from the DONE of controller 1",
                         how, wanted));
    end
    $display("MEASURE: restart by %s: %0d trials, %0d distances from the DONE covered, RUN_DONE %0d to %0d cycles after the last DONE",
             how, trials, deltas.num(), latency_low, latency_high);
  endtask
endclass
