// ============================================================================
// tb_access_tests.svh : register access, locks, resets and the ring
// ============================================================================

class test_locks extends tb_env;
  virtual task body();
    logic [31:0] data;
    jtag_regs.read_check(hub(HUB_LOCK_STATUS), 32'h0, "LOCK_STATUS after reset");
    apb_regs.lock(8'h01);
    apb_regs.lock(8'h01);
    jtag_regs.lock(8'h01, 8'h00, 1'b0, ST_LOCK);
    jtag_regs.lock(8'h03, 8'h00, 1'b0, ST_LOCK);
    jtag_regs.read_check(hub(HUB_LOCK_STATUS), 32'h2, "LOCK_STATUS after a refused acquire mask");
    jtag_regs.write(ctrl_reg(0, CTRL_MASK), 32'h1, ST_LOCK);
    jtag_regs.read(ctrl_reg(0, CTRL_MASK), data);
    jtag_regs.read(ctrl_reg(0, CTRL_FIFO_POP), data, ST_LOCK);
    jtag_regs.write(hub(HUB_RUN_START), 32'h1, ST_LOCK);
    jtag_regs.write(hub(HUB_RUN_ABORT), 32'h1, ST_LOCK);
    jtag_regs.lock(8'h00, 8'h01, 1'b0, ST_LOCK);
    apb_regs.lock(8'h02, 8'h00, 1'b1, ST_ILLEGAL);
    jtag_regs.read_check(hub(HUB_RUN_STATUS), 32'h0, "RUN_STATUS after refused starts");

    // JTAG force
    apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_LOCK_FORCED));
    tb_check(vif.irq == 1'b0, "irq_o high before the force");
    jtag_regs.lock(8'h01, 8'h00, 1'b1);
    jtag_regs.read_check(hub(HUB_LOCK_STATUS), 32'h1, "LOCK_STATUS after the force");
    jtag_regs.read_check(hub(HUB_LOCK_EVENT), 32'h1, "LOCK_EVENT after the force");
    jtag_regs.read_check(hub(HUB_INT_STATUS), 32'(1 << INT_LOCK_FORCED), "INT_STATUS after the force",
                         32'(1 << INT_LOCK_FORCED));
    wait_cycles(4);
    tb_check(vif.irq == 1'b1, "irq_o low after a forced lock with the enable set");
    tb_check(vif.error == 1'b0, "error_o high for LOCK_FORCED alone");
    apb_regs.write(ctrl_reg(0, CTRL_MASK), 32'h1, ST_LOCK);
    jtag_regs.write(ctrl_reg(0, CTRL_MASK), 32'h3);
    apb_regs.read_check(ctrl_reg(0, CTRL_MASK), 32'h3, "MASK written by the new owner");
    apb_regs.write(hub(HUB_LOCK_EVENT), 32'h1);
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_LOCK_FORCED));
    apb_regs.read_check(hub(HUB_LOCK_EVENT), 32'h0, "LOCK_EVENT after clear");
    wait_cycles(4);
    tb_check(vif.irq == 1'b0, "irq_o high after the clear");

    // Force on a free lock and release
    jtag_regs.lock(8'h04, 8'h00, 1'b1);
    jtag_regs.read_check(hub(HUB_LOCK_EVENT), 32'h0, "LOCK_EVENT after forcing a free lock");
    jtag_regs.lock(8'h00, 8'h05);
    jtag_regs.read_check(hub(HUB_LOCK_STATUS), 32'h0, "LOCK_STATUS after release");
    apb_regs.write({4'h0, HUB_LOCK_CTRL}, 32'h1, ST_OK);
    apb_port.strobe = 4'h3;
    apb_regs.write(ctrl_reg(0, CTRL_MASK), 32'h1, ST_ILLEGAL);
    apb_port.strobe = 4'hF;
    apb_regs.read_check(ctrl_reg(0, CTRL_MASK), 32'h3, "MASK after a partial-strobe write");
    apb_regs.read(16'hF000, data, ST_DECODE);

    // Diagnosis registers of an idle controller
    jtag_regs.lock(8'h04);
    jtag_regs.read_check(ctrl_reg(2, CTRL_RESUME_POINT), 32'h0, "RESUME_POINT after reset");
    jtag_regs.read_check(ctrl_reg(2, CTRL_RESUME_ADDR), 32'h0, "RESUME_ADDR after reset");
    jtag_regs.write(ctrl_reg(2, CTRL_DIAG_STOP), 32'h5);
    jtag_regs.read_check(ctrl_reg(2, CTRL_DIAG_STOP), 32'h5, "DIAG_STOP");
    jtag_regs.write(ctrl_reg(2, CTRL_RESTART_ADDR), 32'h123);
    jtag_regs.read_check(ctrl_reg(2, CTRL_RESTART_ADDR), 32'h123, "RESTART_ADDR");
    jtag_regs.write(ctrl_reg(2, CTRL_STATUS), 32'h1, ST_ILLEGAL);
  endtask
endclass

class test_resets extends tb_env;
  virtual task body();
    session_cfg      session;
    sno_access_out_t captured;
    logic [31:0]     idcode;
    logic [31:0]     data;
    int unsigned     not_ready;
    logic            launched_tag;
    for (int g = 1; g < 6; g++) client_traffic[g] = 1'b1;
    client_traffic[16 + 4] = 1'b1;

    // Core reset alone in mid-test, then an APB access in its first cycle
    apb_regs.lock(8'h01);
    jtag_regs.lock(8'h02);
    start_session(apb_regs, one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)}));
    while (sb.collars[0].ops_seen < 3000) @(posedge vif.clk);
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    wait_cycles(5);
    fork
      apb_regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID in the first cycle after the core reset");
    join_none
    @(negedge vif.clk);
    vif.rst_n = 1'b1;
    wait fork;
    tb_check(apb_port.last_wait_states >= 1, "APB access after reset without a wait state");
    tb_check(vif.quiesce_req == '0, "quiesce requests high after the core reset");
    apb_regs.read_check(hub(HUB_LOCK_STATUS), 32'h0, "LOCK_STATUS after the core reset");
    apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0, "RUN_STATUS after the core reset");
    apb_regs.read_check(ctrl_reg(0, CTRL_FAIL_COUNT), 32'h0, "FAIL_COUNT after the core reset");
    wait_repair_ready();

    // The TAP kept its instruction through the core reset
    jtag_regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID over JTAG after the core reset");

    // Core reset pulses shorter than one tck, swept across the launch of a
    // TAP write. A refused access must have had no effect.
    not_ready = 0;
    for (int step = 0; step < 14; step++) begin
      fork
        begin
          repeat (54) @(posedge vif.tck);
          @(negedge vif.tck);
          #(0.5 + 3.0 * step);
          vif.rst_n = 1'b0;
          #6 vif.rst_n = 1'b1;
        end
        jtag_port.access_scan(1'b0, 1'b1, hub(HUB_LOCK_CTRL), 32'h2, captured);
      join
      jtag_port.tag = ~jtag_port.tag;
      launched_tag  = jtag_port.tag;
      jtag_result(captured);
      wait_repair_ready();
      // The read below launches an access of its own and moves the tag on
      jtag_regs.read(hub(HUB_LOCK_STATUS), data);
      tb_check(captured.tag == launched_tag && (captured.status == ST_OK || captured.status == ST_NOT_READY),
               $sformatf("step %0d: access across a short core reset: status %0d tag %0d, expected tag %0d, overrun %0d, LOCK_STATUS %h",
                         step, captured.status, captured.tag, launched_tag, captured.overrun, data));
      if (captured.status == ST_NOT_READY) begin
        not_ready++;
        tb_check(data == 32'h0, $sformatf("step %0d: access answered NOT_READY was executed (LOCK_STATUS %h)",
                                          step, data));
      end
      if (data != 0) jtag_regs.lock(8'h00, 8'h02);
    end
    $display("MEASURE: %0d of 14 short core resets answered NOT_READY", not_ready);
    tb_check(not_ready > 0, "no short core reset met the TAP request");

    // Clean run after the core resets
    jtag_regs.lock(8'h01);
    run_and_check(jtag_regs, one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)}), 200000);

    // TAP reset alone while APB runs and a JTAG access is in flight
    jtag_regs.lock(8'h00, 8'h01);
    jtag_regs.lock(8'h02);
    apb_regs.lock(8'h01);
    session = one_collar(0, 0, '{make_pair(ALG_MARCH_CM)});
    start_session(apb_regs, session);
    while (sb.collars[0].ops_seen < 2000) @(posedge vif.clk);
    jtag_port.access_scan(1'b0, 1'b1, ctrl_reg(1, CTRL_DIAG_STOP), 32'h5, captured);
    @(negedge vif.tck);
    jtag.trst_n = 1'b0;
    @(negedge vif.tck);
    jtag.tms    = 1'b1;
    jtag.trst_n = 1'b1;
    jtag_port.ir_known = 1'b0;
    jtag_port.tag      = 1'b0;

    // First scan after the release: IDCODE is selected, then ACCESS is IDLE
    jtag_port.clock_tms(1'b0);
    begin
      logic [63:0] out;
      jtag_port.dr_scan(32, '0, out);
      idcode = out[31:0];
    end
    tb_check(idcode == IDCODE_VALUE, $sformatf("DR after the TAP reset reads %h, not IDCODE", idcode));
    jtag_port.access_scan(1'b1, 1'b0, '0, '0, captured);
    tb_check(captured.status == ST_IDLE && captured.tag == 1'b0 && !captured.overrun,
             $sformatf("first capture after the TAP reset: status %0d tag %0d overrun %0d",
                       captured.status, captured.tag, captured.overrun));
    jtag_regs.read_check(hub(HUB_LOCK_STATUS), 32'h6, "JTAG lock kept through the TAP reset", 32'hF);
    jtag_regs.read(ctrl_reg(1, CTRL_DIAG_STOP), data);
    tb_check(data == 32'h5 || data == 32'h0, $sformatf("DIAG_STOP %h after the interrupted write", data));
    wait_done(apb_regs, 8'h01, 200000);
    check_results(apb_regs, session);
    check_fifo(apb_regs, 0);
  endtask
endclass

// Register traffic and FIFO pops with flits corrupted on the ring
class test_ring_corrupt extends tb_env;
  virtual task body();
    logic [31:0] shadow[4][4];
    bit          known[4][4];
    logic [11:0] offsets[4];
    logic [31:0] masks[4];
    logic [31:0] value;
    logic [31:0] data;
    logic [31:0] links_before;
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] expected;
    int unsigned links;
    int unsigned ctrl;
    int unsigned index;
    reg_layer    regs;
    offsets = '{CTRL_MASK, CTRL_SESSION, CTRL_PAIR_BASE + 12'h8, CTRL_PAIR_BASE + 12'h4};
    masks   = '{32'hFFFF, 32'h1, 32'h1F77, 32'h1F77};
    foreach (known[c, i]) known[c][i] = 1'b0;
    apb_regs.lock(8'h03);
    jtag_regs.lock(8'h0C);
    apb_regs.read(hub(HUB_NET_LINK), links_before);

    // Random traffic, one packet in 500 corrupted
    ring_corrupt_enable = 1'b1;
    links = 0;
    for (int i = 0; i < 400; i++) begin
      ctrl  = $urandom_range(3);
      index = $urandom_range(3);
      regs  = ctrl < 2 ? apb_regs : jtag_regs;
      value = $urandom() & masks[index];
      if (index >= 2) begin
        value[2:0]  = 3'($urandom_range(3));
        value[6:4]  = 3'($urandom_range(5));
        value[11:8] = 4'($urandom_range(8));
      end
      regs.port.access(1'b1, ctrl_reg(ctrl, offsets[index]), value, regs.last_status, data);
      if (regs.last_status == ST_OK) begin
        shadow[ctrl][index] = value;
        known[ctrl][index]  = 1'b1;
      end else begin
        links++;
        tb_check(!regs.port.exact_status || regs.last_status == ST_LINK,
                 $sformatf("write of %h to %h under corruption ended with %s", value, ctrl_reg(ctrl, offsets[index]), regs.last_status.name()));
        known[ctrl][index] = 1'b0;
      end
      regs.port.access(1'b0, ctrl_reg(ctrl, offsets[index]), '0, regs.last_status, data);
      if (regs.last_status == ST_OK) begin
        if (known[ctrl][index]) begin
          tb_check(data == shadow[ctrl][index], $sformatf("controller %0d offset %h read %h, wrote %h",
                                                          ctrl, offsets[index], data, shadow[ctrl][index]));
        end
        shadow[ctrl][index] = data;
        known[ctrl][index]  = 1'b1;
      end else begin
        links++;
        tb_check(!regs.port.exact_status || regs.last_status == ST_LINK,
                 $sformatf("read under corruption ended with %s", regs.last_status.name()));
      end
    end
    $display("MEASURE: %0d flits corrupted, %0d accesses not OK", ring_corrupted, links);
    tb_check(ring_corrupted > 0, "no flit was corrupted");

    // A burst on the link into node 2 outlasts the retries
    ring_corrupt_enable = 1'b0;
    apb_regs.write(hub(HUB_INT_ENABLE), 32'h1);
    ring_burst[2] = RING_RETRY_LIMIT + 1;
    jtag_regs.write(ctrl_reg(2, CTRL_MASK), 32'h5, ST_LINK);
    ring_burst[2] = 0;
    apb_regs.read(hub(HUB_NET_LINK), data);
    tb_check(data > links_before, $sformatf("NET_LINK %0d after a forced LINK error", data));
    apb_regs.read_check(hub(HUB_INT_STATUS), 32'h1, "INT_STATUS LINK", 32'h1);
    tb_check(vif.error === 1'b1 && vif.irq === 1'b1, "error_o or irq_o low after a LINK error");
    apb_regs.write(hub(HUB_INT_STATUS), 32'h1);

    // Each FIFO pop has its response corrupted once, so it is resent
    for (int i = 0; i < 10; i++) sb.collars[2].mem.add_fault(fault_at(FAULT_SA0, i, 4 * i + 1));
    run_sessions(apb_regs, '{one_collar(0, 2, '{make_pair(ALG_MATS_PLUS)})}, 100000);
    apb_regs.read(ctrl_reg(0, CTRL_NODE_REPLAY), links_before);
    for (int i = 0; i < sb.fail_total(0); i++) begin
      ring_burst[NUM_CTRL] = 1;
      apb_regs.read(ctrl_reg(0, CTRL_FIFO_POP), low);
      apb_regs.read(ctrl_reg(0, CTRL_FIFO_HIGH), high);
      expected = fail_words(sb.ctrl_fails[0][i]);
      if ({high, low} !== expected) begin
        tb_fail($sformatf("record %0d after a resent pop:\n      seen     %s\n      expected %s", i,
                          fail_string({high, low}), fail_string(expected)));
      end
    end
    ring_burst[NUM_CTRL] = 0;
    apb_regs.read_check(ctrl_reg(0, CTRL_POP_COUNT), sb.fail_total(0), "POP_COUNT after resent pops");
    apb_regs.read_check(ctrl_reg(0, CTRL_FIFO_COUNT), 0, "FIFO_COUNT after resent pops");
    apb_regs.read(ctrl_reg(0, CTRL_NODE_REPLAY), data);
    tb_check(data >= links_before + sb.fail_total(0), $sformatf("NODE_REPLAY %0d, was %0d before %0d pops",
                                                                data, links_before, sb.fail_total(0)));
    sb.collars[2].mem.clear_faults();
  endtask
endclass

// ============================================================================
// Test
// ============================================================================

class test_robustness extends tb_env;
  virtual task body();
    fuse_model   model;
    int unsigned picks[4][$];
    int unsigned power_ups;
    int unsigned per_power_up;
    picks[0] = '{2, 3, 5, 6, 8, 12, 15};
    picks[1] = '{4, 6, 8, 9, 11, 15};
    picks[2] = '{0, 1, 2, 5, 6, 9, 11, 12, 14};
    picks[3] = '{2, 3, 6, 7, 10, 11, 14};
    if (!$value$plusargs("power_ups=%d", power_ups)) power_ups = 4;
    if (!$value$plusargs("sessions=%d", per_power_up)) per_power_up = 10;
    model            = new(CFG);
    robust_sessions  = 0;
    robust_correct   = 0;
    robust_reported  = 0;
    robust_worst     = 0;
    fuse_damaged     = 0;
    ring_corrupt_rate = 500;

    for (int p = 0; p < int'(power_ups); p++) begin
      ring_corrupt_enable = 1'b0;
      robust_power_up(model);
      ring_corrupt_enable = 1'b1;
      for (int s = 0; s < int'(per_power_up); s++) begin
        int unsigned ctrl;
        ctrl = $urandom_range(NUM_CTRL - 1);
        robust_session(ctrl, picks[ctrl]);
      end
    end
    ring_corrupt_enable = 1'b0;
    foreach (sb.collars[g]) sb.collars[g].mem.clear_faults();

    $display("robustness: %0d sessions, %0d correct, %0d reported errors, worst latency %0d cycles",
             robust_sessions, robust_correct, robust_reported, robust_worst);
    $display("MEASURE: %0d flits corrupted, %0d damaged fuse records", ring_corrupted, fuse_damaged);
    tb_check(robust_correct + robust_reported == robust_sessions,
             "a session ended with a wrong result and no reported error");
    tb_check(robust_worst <= ERROR_BOUND, $sformatf("worst latency %0d cycles over 2 ms", robust_worst));
    tb_check(ring_corrupted > 0 && fuse_damaged > 0, "no fault was injected");
  endtask
endclass

class test_run_lock_race extends tb_env;
  virtual task body();
    session_cfg  session;
    race_case_t  races[$];
    race_case_t  forced;
    int          coarse;
    int          fine_apb;
    int          fine_jtag;
    int          unused;
    int          order;
    session = one_collar(0, 8, '{make_pair(ALG_MATS_PLUS)});
    apb_regs.lock(8'h01);
    configure(apb_regs, session);
    jtag_regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID over JTAG");

    forced = '{name: "APB start, JTAG force", initial_owner: OWNER_APB, start_jtag: 1'b0,
               lock_word: 32'h8000_0001};

    // Coarse steps find where the APB access overtakes the JTAG one
    coarse = -1;
    for (int unsigned delay = 250; delay <= 500 && coarse < 0; delay += 10) begin
      race_trial(forced, session, delay, 1'b1, order);
      if (order == 1) coarse = int'(delay);
    end
    tb_check(coarse > 0, "the coarse sweep never saw the force before the start");
    if (coarse < 0) return;

    // Cycle steps across the meeting point, after each source in turn
    race_sweep(forced, session, coarse - 14, coarse + 2, 1'b1, fine_apb);
    race_sweep(forced, session, coarse - 14, coarse + 2, 1'b0, fine_jtag);
    tb_check(fine_apb > 0 && fine_jtag > 0, "a cycle sweep did not see both orders");

    // At the delay where both reach the arbiter together, the source that was
    // not served last goes first, so the order changes one step later after
    // a JTAG access than after an APB access
    tb_check(fine_jtag == fine_apb + 1,
             $sformatf("order changes at delay %0d after APB and %0d after JTAG, expected one apart",
                       fine_apb, fine_jtag));

    // Lock changes whose order cannot change the outcome
    races = '{
        '{name: "APB start, JTAG acquire", initial_owner: OWNER_FREE, start_jtag: 1'b0,
          lock_word: 32'h0000_0001},
        '{name: "APB start, JTAG release", initial_owner: OWNER_JTAG, start_jtag: 1'b0,
          lock_word: 32'h0000_0100},
        '{name: "JTAG start, APB acquire", initial_owner: OWNER_JTAG, start_jtag: 1'b1,
          lock_word: 32'h0000_0001},
        '{name: "JTAG start, APB release", initial_owner: OWNER_APB, start_jtag: 1'b1,
          lock_word: 32'h0000_0100},
        '{name: "JTAG start, APB acquire of a free lock", initial_owner: OWNER_FREE, start_jtag: 1'b1,
          lock_word: 32'h0000_0001}
    };
    foreach (races[i]) begin
      race_sweep(races[i], session, coarse - 8, coarse + 2, 1'b1, unused);
      race_sweep(races[i], session, coarse - 8, coarse + 2, 1'b0, unused);
    end
  endtask
endclass

// ============================================================================
// Read-only controller registers
// ============================================================================

// The registers are read after a failing transparent run, so that the
// signature, counter, result and allocation registers hold nonzero values a
// wrongly taken write would change. FIFO_POP is written but never read back,
// because a read pops.
class test_ctrl_read_only extends tb_env;
  virtual task body();
    session_cfg  list[$];
    logic [11:0] offsets[$];
    logic [31:0] kept[$];
    logic [31:0] data;
    int unsigned gidx;
    gidx = sb.gidx_of(0, 2);
    apb_regs.lock(8'h01);

    // Failing transparent run
    list.push_back(transparent_session(0, '{2}, '{make_pair(ALG_MATS_PLUS)}));
    sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA1, 17, 5));
    run_transparent(list, 1000000);
    tb_check(sb.collars[gidx].result_seen && sb.collars[gidx].result.verdict == VERDICT_FAIL,
             $sformatf("collar 0.2 with a stuck cell: transparent verdict %s",
                       sb.collars[gidx].result.verdict.name()));
    sb.collars[gidx].mem.clear_faults();

    // Contents before the writes
    offsets = '{CTRL_STATUS, CTRL_FIFO_COUNT, CTRL_FIFO_HIGH, CTRL_FAIL_COUNT, CTRL_OVERFLOW_COUNT,
                CTRL_POP_COUNT, CTRL_RESUME_POINT, CTRL_RESUME_ADDR, CTRL_NODE_DROP, CTRL_NODE_STALE,
                CTRL_NODE_REPLAY, CTRL_SIG_INFO, CTRL_RESULT_BASE + 12'(4 * 2)};
    for (int w = 0; w < int'(SIG_WORDS); w++) begin
      offsets.push_back(CTRL_SIG_PRED_BASE + 12'(4 * w));
      offsets.push_back(CTRL_SIG_SEEN_BASE + 12'(4 * w));
    end
    for (int word = 0; word < 4; word++) offsets.push_back(CTRL_ALLOC_BASE + 12'(16 * 2 + 4 * word));
    foreach (offsets[i]) begin
      apb_regs.read(ctrl_reg(0, offsets[i]), data);
      kept.push_back(data);
    end
    tb_check(kept[11][0] && kept[3] > 0 && kept[4] == 0 && kept[5] == kept[3],
             $sformatf("after the failing run: SIG_INFO %h FAIL_COUNT %0d OVERFLOW_COUNT %0d POP_COUNT %0d",
                       kept[11], kept[3], kept[4], kept[5]));
    tb_check(kept[13] != '0 || kept[14] != '0, "SIG_PRED[0] and SIG_SEEN[0] both zero after a mismatch");

    // Inverted contents written over APB
    foreach (offsets[i]) apb_regs.write(ctrl_reg(0, offsets[i]), ~kept[i], ST_ILLEGAL);
    apb_regs.write(ctrl_reg(0, CTRL_FIFO_POP), 32'hFFFF_FFFF, ST_ILLEGAL);
    foreach (offsets[i]) begin
      apb_regs.read_check(ctrl_reg(0, offsets[i]), kept[i],
                          $sformatf("controller 0 offset %h after an APB write", offsets[i]));
    end

    // JTAG gives the exact status
    apb_regs.lock(8'h00, 8'h01);
    jtag_regs.lock(8'h01);
    jtag_regs.write(ctrl_reg(0, CTRL_SIG_INFO), 32'h0, ST_ILLEGAL);
    for (int w = 0; w < int'(SIG_WORDS); w++) begin
      jtag_regs.write(ctrl_reg(0, CTRL_SIG_PRED_BASE + 12'(4 * w)), 32'h0, ST_ILLEGAL);
      jtag_regs.write(ctrl_reg(0, CTRL_SIG_SEEN_BASE + 12'(4 * w)), 32'h0, ST_ILLEGAL);
    end
    jtag_regs.write(ctrl_reg(0, CTRL_FIFO_POP), 32'h0, ST_ILLEGAL);
    foreach (offsets[i]) begin
      jtag_regs.read_check(ctrl_reg(0, offsets[i]), kept[i],
                           $sformatf("controller 0 offset %h after a JTAG write", offsets[i]));
    end
  endtask
endclass

class test_ring_retry extends tb_env;
  virtual task body();
    logic [31:0] retries_before;
    logic [31:0] drops_before;
    logic [31:0] replays_before;
    logic [31:0] links_before;
    apb_regs.lock(8'h03);
    apb_regs.read(hub(HUB_NET_RETRY), retries_before);
    apb_regs.read(hub(HUB_NET_LINK), links_before);
    apb_regs.read(ctrl_reg(0, CTRL_NODE_DROP), drops_before);
    apb_regs.read(ctrl_reg(0, CTRL_NODE_REPLAY), replays_before);

    // WRITE to unknown type 6, READ to RESP, WRITE to RESP, READ to type 0
    ring_retry_case(1'b1, 15, CTRL_PAIR_BASE + 12'h4, 32'h0000_0321);
    ring_retry_case(1'b0, 14, CTRL_PAIR_BASE + 12'h4, 32'h0000_0321);
    ring_retry_case(1'b1, 13, CTRL_PAIR_BASE + 12'h8, 32'h0000_0152);
    ring_retry_case(1'b0, 13, CTRL_PAIR_BASE + 12'h8, 32'h0000_0152);

    // One resend and one node drop for each, no replay and no LINK error
    apb_regs.read_check(hub(HUB_NET_RETRY), retries_before + 4, "NET_RETRY after four damaged sends");
    apb_regs.read_check(hub(HUB_NET_LINK), links_before, "NET_LINK after four damaged sends");
    apb_regs.read_check(ctrl_reg(0, CTRL_NODE_DROP), drops_before + 4,
                        "node 0 NODE_DROP after four damaged sends");
    apb_regs.read_check(ctrl_reg(0, CTRL_NODE_REPLAY), replays_before,
                        "node 0 NODE_REPLAY after four damaged sends");
  endtask
endclass

// ============================================================================
// TAP accesses across short core resets
// ============================================================================

// Each case is judged from the times seen at the pins: the launch edge, the
// fall and rise of rst_n_i, and the second clk rising edge after the rise,
// where the core leaves reset. Runs on the min build.
class test_tap_core_reset extends tb_env;
  localparam logic [31:0] WRITE_VALUE  = 32'h4001;
  localparam int unsigned READY_EDGES  = 4;
  localparam int unsigned LAUNCH_EDGE  = 55;
  localparam int unsigned CAPTURE_EDGE = 3;
  localparam int unsigned PHASES       = 3;
  localparam int unsigned MAX_EDGE     = 7;
  localparam int unsigned PROBE_IDLE   = 10;
  localparam int unsigned MAX_POLLS    = 40;
  localparam int unsigned SHOWN        = 4;

  // Sweeps
  localparam int unsigned SWEEPS       = 5;
  localparam int unsigned LAUNCH_RESET = 0;
  localparam int unsigned RESET_LAUNCH = 1;
  localparam int unsigned READY_LAUNCH = 2;
  localparam int unsigned READY_PROBE  = 3;
  localparam int unsigned READY_APB    = 4;

  string       sweep_name   [SWEEPS];
  int unsigned passed       [SWEEPS];
  int unsigned failed       [SWEEPS];
  int unsigned held_failed;
  int unsigned held_cases;
  bit          window_seen  [2][MAX_EDGE+1];
  realtime     clk_period;
  realtime     tck_period;

  // Pulse on rst_n_i, started after scan edge pulse_edge (0 for none)
  int unsigned scan_edge;
  int unsigned pulse_edge;
  int unsigned pulse_delay;
  int unsigned pulse_cycles;
  bit          pulse_done;
  realtime     fall_time;
  realtime     rise_time;
  realtime     ready_time;
  realtime     capture_time;
  realtime     launch_time;
  realtime     launch_lead;

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // rst_n_i moves 1 ns after a clk rising edge. The clocks have edges on
  // whole and half ns only, and these instants lie on neither a tck edge
  // nor a clk rising edge, so no case depends on the order of events in one
  // time step. A pulse of 0 cycles lasts 1 ns and covers no clk edge.
  task automatic pulse();
    repeat (pulse_delay + 1) @(posedge vif.clk);
    #1 vif.rst_n = 1'b0;
    fall_time = $realtime;
    if (pulse_cycles == 0) #1;
    else begin
      repeat (pulse_cycles) @(posedge vif.clk);
      #1;
    end
    vif.rst_n = 1'b1;
    rise_time = $realtime;
    repeat (2) @(posedge vif.clk);
    ready_time = $realtime;
    pulse_done = 1'b1;
  endtask

  task automatic clock_edge(bit tms, bit tdi, output bit tdo);
    jtag_port.clock(tms, tdi, tdo);
    scan_edge++;
    if (scan_edge == pulse_edge) begin
      fork
        pulse();
      join_none
    end
  endtask

  // Idle clocks, then one ACCESS scan from Run-Test/Idle back to it. Edges
  // count from 1, so the capture is edge idle + CAPTURE_EDGE and the launch
  // edge idle + LAUNCH_EDGE.
  task automatic scan(int unsigned idle, bit poll, logic [31:0] wdata,
                      output sno_access_out_t captured);
    sno_access_in_t         word;
    logic [ACCESS_DR_W-1:0] shifted;
    logic [ACCESS_DR_W-1:0] loaded;
    bit                     tdo;
    word.poll  = poll;
    word.write = !poll;
    word.addr  = hub(HUB_WATCHDOG);
    word.wdata = wdata;
    shifted    = word;
    scan_edge  = 0;

    repeat (idle) clock_edge(1'b0, 1'b0, tdo);
    clock_edge(1'b1, 1'b0, tdo);
    clock_edge(1'b0, 1'b0, tdo);
    clock_edge(1'b0, 1'b0, tdo);
    capture_time = $realtime;
    for (int i = 0; i < ACCESS_DR_W; i++) begin
      clock_edge(i == ACCESS_DR_W - 1, shifted[i], tdo);
      loaded[i] = tdo;
    end
    clock_edge(1'b1, 1'b0, tdo);
    clock_edge(1'b0, 1'b0, tdo);
    captured = sno_access_out_t'(loaded);

    if (!poll) begin
      launch_time = $realtime;
      if (captured.status === ST_PENDING) tb_fail("launch refused, an access was still pending");
      else jtag_port.tag = ~jtag_port.tag;
    end
  endtask

  // Idle clocks that put scan edge idle + last_edge at the wanted phase,
  // measured as the time from the edge to the next clk rising edge. With a
  // 3 ns clk and a 20 ns tck it is 0.5, 1.5 or 2.5 ns, and one tck edge
  // moves it by 1 ns.
  task automatic idle_for_phase(int unsigned phase, int unsigned last_edge,
                                output int unsigned idle);
    realtime start;
    realtime lead;
    realtime wanted;
    realtime candidate;
    bit      found;
    @(posedge vif.tck);
    start = $realtime;
    @(posedge vif.clk);
    lead   = $realtime - start;
    wanted = (phase + 0.5) * clk_period / PHASES;
    idle   = 0;
    found  = 1'b0;
    for (int i = 0; i < int'(PHASES); i++) begin
      candidate = lead - (i + last_edge) * tck_period;
      candidate = candidate - clk_period * $floor(candidate / clk_period);
      if (candidate > wanted - 0.1 && candidate < wanted + 0.1) begin
        idle        = i;
        launch_lead = candidate;
        found       = 1'b1;
      end
    end
    tb_check(found, $sformatf("no tck edge %.1f ns before a clk rising edge", wanted));
  endtask

  task automatic poll_result(output sno_access_out_t captured);
    int unsigned polls;
    polls = 0;
    do begin
      scan(2, 1'b1, '0, captured);
      polls++;
    end while (captured.status === ST_PENDING && polls < MAX_POLLS);
  endtask

  // A finished OK access, so that a later capture tells the ready view from
  // a NOT_READY result
  task automatic known_result();
    jtag_regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID before a case");
  endtask

  // tck edges between the edge that starts a pulse of cycles clk cycles and
  // the clk edge where the core leaves reset, less than cycles + 3 clk
  // periods later
  function int unsigned span(int unsigned cycles);
    return int'($floor((cycles + 3) * clk_period / tck_period));
  endfunction

  // ==========================================================================
  // Reference
  // ==========================================================================

  // tck rising edges after the core left reset, up to and including the edge
  // at time t
  function int unsigned edges_after_ready(realtime t);
    if (t < ready_time) return 0;
    return int'($ceil((t - ready_time) / tck_period));
  endfunction

  // The launch ends NOT_READY when the core is in reset at it, when it comes
  // within the first four tck edges after the core left reset, or when a
  // reset follows it before the answer
  function sno_status_e expected_status();
    if (fall_time > launch_time) return ST_NOT_READY;
    if (ready_time > launch_time) return ST_NOT_READY;
    if (edges_after_ready(launch_time) <= READY_EDGES) return ST_NOT_READY;
    return ST_OK;
  endfunction

  function string at(realtime t);
    realtime offset;
    offset = t - launch_time;
    return $sformatf("%s%.1f ns", offset < 0 ? "-" : "+", offset < 0 ? -offset : offset);
  endfunction

  function string pulse_text();
    return $sformatf("rst_n_i falls at %s and rises at %s (%s), core leaves reset at %s",
                     at(fall_time), at(rise_time),
                     pulse_cycles == 0 ? "1 ns" : $sformatf("%0d clk cycles", pulse_cycles),
                     at(ready_time));
  endfunction

  function void judge(int unsigned sweep, bit match, string stimulus, string expected,
                      string seen);
    if (match) passed[sweep]++;
    else begin
      failed[sweep]++;
      if (failed[sweep] <= SHOWN) begin
        tb_fail($sformatf("%s: %s\n      expected %s\n      seen     %s", sweep_name[sweep],
                          stimulus, expected, seen));
      end
    end
  endfunction

  // ==========================================================================
  // Cases
  // ==========================================================================

  // The WATCHDOG write with the launch edge at the given phase and the pulse
  // started edges_before tck edges before it, then the result over JTAG and
  // WATCHDOG over APB
  task automatic launch_case(int unsigned sweep, int unsigned phase, int unsigned edges_before,
                             int unsigned delay, int unsigned cycles,
                             bit ready_capture = 1'b0);
    sno_access_out_t captured;
    sno_access_out_t result;
    sno_status_e     expected;
    logic [31:0]     watchdog;
    logic [31:0]     expected_watchdog;
    int unsigned     idle;
    bit              match;
    string           stimulus;
    string           expected_rdata;
    idle_for_phase(phase, LAUNCH_EDGE, idle);
    pulse_edge   = idle + LAUNCH_EDGE - edges_before;
    pulse_delay  = delay;
    pulse_cycles = cycles;
    pulse_done   = 1'b0;
    scan(idle, 1'b0, WRITE_VALUE, captured);
    pulse_edge = 0;
    wait (pulse_done);

    // Results are polled once the ready view is back, so that a capture
    // of NOT_READY is the result of the access
    repeat (READY_EDGES) @(posedge vif.tck);
    poll_result(result);
    apb_regs.read(hub(HUB_WATCHDOG), watchdog);

    expected          = expected_status();
    expected_watchdog = expected == ST_OK ? WRITE_VALUE : 32'h0;
    if (expected == ST_OK) expected_rdata = "any";
    else expected_rdata = "0";
    match = result.status === expected && result.tag === jtag_port.tag &&
        watchdog === expected_watchdog && (expected != ST_NOT_READY || result.rdata === '0);
    stimulus = $sformatf("write of %h to WATCHDOG launched %.1f ns before a clk rising edge, %s",
                         WRITE_VALUE, launch_lead, pulse_text());
    if (ready_time < launch_time) begin
      stimulus = {stimulus, $sformatf(", launch at tck edge %0d after it",
                                      edges_after_ready(launch_time))};
    end

    // The capture of the launching scan came before the reset, so it shows
    // the earlier OK read of ID
    if (ready_capture) begin
      match &= captured.status === ST_OK && captured.rdata === HUB_ID_VALUE &&
          captured.tag === !jtag_port.tag;
      stimulus = {stimulus, $sformatf(", capture of the launching scan %s read data %h",
                                      captured.status.name(), captured.rdata)};
    end
    judge(sweep, match, stimulus,
          $sformatf("%s, tag %0d, read data %s, WATCHDOG %h", expected.name(), jtag_port.tag,
                    expected_rdata, expected_watchdog),
          $sformatf("%s, tag %0d, read data %h, WATCHDOG %h", result.status.name(), result.tag,
                    result.rdata, watchdog));
    if (sweep == RESET_LAUNCH && rise_time > launch_time) begin
      held_cases++;
      if (!match) held_failed++;
    end
  endtask

  // A launch at tck edge edges after the core left reset
  task automatic window_case(int unsigned phase, int unsigned edges, int unsigned cycles,
                             int unsigned length_index);
    int unsigned seen_edges;
    known_result();
    launch_case(READY_LAUNCH, phase, edges + span(cycles), 0, cycles, 1'b1);
    seen_edges = edges_after_ready(launch_time);
    tb_check(seen_edges == edges,
             $sformatf("launch at tck edge %0d after the core left reset, placed for %0d",
                       seen_edges, edges));
    if (seen_edges <= MAX_EDGE) window_seen[length_index][seen_edges] = 1'b1;
  endtask

  // A poll whose capture is tck edge edges after the core left reset
  task automatic probe_case(int unsigned phase, int unsigned edges, int unsigned cycles);
    sno_access_out_t captured;
    int unsigned     idle;
    int unsigned     seen_edges;
    bit              ready;
    bit              match;
    logic            tag;
    known_result();
    tag = jtag_port.tag;
    idle_for_phase(phase, PROBE_IDLE + CAPTURE_EDGE, idle);
    idle += PROBE_IDLE;
    pulse_edge   = idle + CAPTURE_EDGE - edges - span(cycles);
    pulse_delay  = 0;
    pulse_cycles = cycles;
    pulse_done   = 1'b0;
    scan(idle, 1'b1, '0, captured);
    pulse_edge = 0;
    wait (pulse_done);

    launch_time = capture_time;
    seen_edges  = edges_after_ready(capture_time);
    tb_check(seen_edges == edges,
             $sformatf("capture at tck edge %0d after the core left reset, placed for %0d",
                       seen_edges, edges));
    ready = seen_edges > READY_EDGES;
    match = ready ? captured.status === ST_OK && captured.tag === tag &&
        captured.rdata === HUB_ID_VALUE : captured.status === ST_NOT_READY;
    judge(READY_PROBE, match,
          {$sformatf("Capture-DR %.1f ns before a clk rising edge, at tck edge %0d after ",
                     launch_lead, seen_edges), "the core left reset, ", pulse_text()},
          ready ? $sformatf("OK, tag %0d, read data %h (the earlier read of ID)", tag,
                            HUB_ID_VALUE) : "NOT_READY",
          $sformatf("%s, tag %0d, read data %h", captured.status.name(), captured.tag,
                    captured.rdata));
    repeat (2 * READY_EDGES) @(posedge vif.tck);
  endtask

  // An APB access whose setup phase is in the first clk cycle after the core
  // left reset
  task automatic apb_case(bit write, int unsigned cycles);
    sno_status_e status;
    logic [31:0] data;
    logic [31:0] watchdog;
    int unsigned waits;
    bit          match;
    string       access;
    pulse_delay  = 0;
    pulse_cycles = cycles;
    pulse_done   = 1'b0;
    pulse();
    launch_time = ready_time;
    apb_port.access(write, write ? hub(HUB_WATCHDOG) : hub(HUB_ID), WRITE_VALUE, status, data);
    waits = apb_port.last_wait_states;
    apb_regs.read(hub(HUB_WATCHDOG), watchdog);
    match = status == ST_OK && (write ? watchdog === WRITE_VALUE : data === HUB_ID_VALUE);
    if (write) access = "write of WATCHDOG";
    else access = "read of ID";
    judge(READY_APB, match,
          $sformatf("APB %s in the first clk cycle after reset, %s", access, pulse_text()),
          write ? $sformatf("OK, WATCHDOG then reads %h", WRITE_VALUE) :
                  $sformatf("OK, read data %h", HUB_ID_VALUE),
          $sformatf("%s after %0d wait states, read data %h, WATCHDOG %h", status.name(), waits,
                    data, watchdog));
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  virtual task body();
    realtime start;
    sweep_name = '{"launch then reset", "reset at the launch", "launch after reset",
                   "capture after reset", "APB after reset"};
    foreach (passed[i]) begin
      passed[i] = 0;
      failed[i] = 0;
    end
    held_failed = 0;
    held_cases  = 0;
    pulse_edge  = 0;

    @(posedge vif.clk);
    start = $realtime;
    @(posedge vif.clk);
    clk_period = $realtime - start;
    @(posedge vif.tck);
    start = $realtime;
    @(posedge vif.tck);
    tck_period = $realtime - start;
    known_result();
    apb_regs.read_check(hub(HUB_WATCHDOG), 32'h0, "WATCHDOG after reset");

    // Reset falling 1.5 to 42.5 ns after the launch edge, 1 ns or 1 to 4
    // cycles long. The request crosses at the first tck edge after the launch
    // and the acknowledge needs two more to come back through its
    // synchronizer, so the answer reaches the TAP 60 ns after the launch at
    // the earliest and every reset here meets the access in flight.
    for (int phase = 0; phase < int'(PHASES); phase++) begin
      for (int delay = 0; delay <= 13; delay++) begin
        for (int cycles = 0; cycles <= 4; cycles++) begin
          launch_case(LAUNCH_RESET, phase, 0, delay, cycles);
        end
      end
    end

    // Reset falling 1.5 to 18.5 ns before the launch edge, 1 ns or 1 to 9
    // cycles long
    for (int phase = 0; phase < int'(PHASES); phase++) begin
      for (int delay = 0; delay <= 5; delay++) begin
        for (int cycles = 0; cycles <= 9; cycles++) begin
          launch_case(RESET_LAUNCH, phase, 1, delay, cycles);
        end
      end
    end

    // Launch and capture at tck edges 1 to 7 after the core left reset. A
    // capture at the first two edges after a short pulse is not checked,
    // because the ready view may fall as late as the second edge after the
    // reset.
    for (int phase = 0; phase < int'(PHASES); phase++) begin
      for (int edges = 1; edges <= int'(MAX_EDGE); edges++) begin
        window_case(phase, edges, 2, 0);
        window_case(phase, edges, 16, 1);
        if (edges > 2) probe_case(phase, edges, 2);
        probe_case(phase, edges, 16);
      end
    end
    foreach (window_seen[i, n]) begin
      if (n > 0) begin
        tb_check(window_seen[i][n],
                 $sformatf("no launch at tck edge %0d after a pulse of %0d cycles", n,
                           i == 0 ? 2 : 16));
      end
    end

    apb_case(1'b0, 0);
    apb_case(1'b1, 0);
    apb_case(1'b0, 4);
    apb_case(1'b1, 4);

    foreach (sweep_name[i]) begin
      $display("MEASURE: %s: %0d of %0d cases passed, %0d failed", sweep_name[i], passed[i],
               passed[i] + failed[i], failed[i]);
      tb_check(failed[i] == 0, $sformatf("%s: %0d cases failed", sweep_name[i], failed[i]));
    end
    $display("MEASURE: reset at the launch, rst_n_i low at the launch edge: %0d of %0d failed",
             held_failed, held_cases);
  endtask
endclass
