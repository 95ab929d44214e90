// ============================================================================
// tb_repair_tests.svh : fuse, repair chain and readback tests
// ============================================================================

// ============================================================================
// Fuse load and programming
// ============================================================================

class test_fuse_load extends tb_env;
  virtual task body();
    fuse_model     model;
    logic [31:0]   image[];
    logic [31:0]   data;
    otp_copy_t     copy;
    otp_copy_t     blank_copy;
    sno_repair_t   entry;
    macro_geometry geo;
    int unsigned   programs;
    int unsigned   slot;
    model      = new(CFG);
    blank_copy = '{default: '0};

    // Records: plain, one bad copy, both bad, blank copy B, a superseding record
    otp_clear();
    copy = record_copy(spare_rows_entry(17), 2);
    otp_put(0, copy, copy);
    copy = record_copy(spare_col_entry(5), 20);
    otp_put(1, copy, copy);
    entry = spare_rows_entry(3, 9, 1'b1);
    entry.rows[0].state = SPARE_BAD;
    copy = record_copy(entry, 35);
    otp_put(2, flip_bit(copy, 70), copy);
    copy = record_copy(spare_rows_entry(2), 50);
    otp_put(3, flip_bit(copy, 5), flip_bit(copy, 100));
    copy = record_copy(spare_col_entry(7), 63);
    otp_put(4, copy, blank_copy);
    copy = record_copy(spare_rows_entry(17, 40, 1'b1), 2);
    otp_put(5, copy, copy);
    otp_image(image);
    model.load(image);
    tb_check(model.warnings == 4 && model.fuse_error && model.first_blank == 6 &&
             model.used[2] && !model.used[50], "fuse model disagrees with the planted records");

    power_up(1'b0, 1'b1);
    check_fuse_load(apb_regs, model, "first load");
    apb_regs.write(hub(HUB_FUSE_CTRL), 32'h3, ST_ILLEGAL);
    apb_regs.write(hub(HUB_FUSE_CTRL), 32'h0);
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[4] == 1'b0, "FUSE_CTRL 0 started programming");

    // The fused spare rows cover two faulty rows of collar 0.2
    apb_regs.lock(8'h01);
    geo = sb.collars[2].geo;
    sb.collars[2].mem.add_fault(fault_at(FAULT_SA1, geo.physical_row(17), 9));
    sb.collars[2].mem.add_fault(fault_at(FAULT_SA0, geo.physical_row(40), 100));
    run_and_check(apb_regs, one_collar(0, 2, '{make_pair(ALG_MARCH_CM)}), 200000);
    tb_check(sb.fail_total(0) == 0, "the model saw fails in rows the fuses replace");
    tb_check(sb.collars[2].result.verdict == VERDICT_PASS, "fused collar did not pass");
    for (int w = 0; w < 3; w++) begin
      apb_regs.read_check(hub(HUB_REPAIR_BASE + 12'(16 * 2 + 4 * w)),
                          repair_word(model.table_entries[2], 2'(w)),
                          "fused spares after the run");
    end

    // A BIRA allocation is programmed into the next slot
    geo = sb.collars[3].geo;
    sb.collars[3].mem.add_fault(fault_at(FAULT_SA1, 5, 20));
    run_and_check(apb_regs, one_collar(0, 3, '{make_pair(ALG_MATS_PLUS)}), 200000);
    tb_check(sb.collars[3].result.verdict == VERDICT_FAIL &&
             sb.collars[3].result.bira == BIRA_REPAIRABLE && sb.collars[3].passes == 1,
             $sformatf("collar 0.3: verdict %0d BIRA %0d after %0d verify passes",
                       sb.collars[3].result.verdict, sb.collars[3].result.bira, sb.collars[3].passes));
    entry    = sb.collars[3].result.repair;
    programs = otp.programs;
    apb_regs.write(hub(HUB_FUSE_CTRL), 32'h1);
    wait_fuse_idle(apb_regs);
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[3:0] == ERR_NONE && data[5:4] == 2'b10, $sformatf("FUSE_STATUS %h after programming", data));
    tb_check(otp.programs - programs == 8, $sformatf("%0d OTP program requests for one record",
                                                       otp.programs - programs));
    slot = model.first_blank;
    copy = record_copy(entry, 3);
    for (int w = 0; w < 4; w++) begin
      tb_check(otp.words[4*slot+w] == copy[w] && otp.words[OTP_COPY_B+4*slot+w] == copy[w],
               $sformatf("slot %0d word %0d: copies %h %h, record %h", slot, w, otp.words[4*slot+w],
                         otp.words[OTP_COPY_B+4*slot+w], copy[w]));
      tb_check(otp.words[4*(slot+1)+w] == 0 && otp.words[OTP_COPY_B+4*(slot+1)+w] == 0,
               $sformatf("slot %0d written", slot + 1));
    end
    programs = otp.programs;
    apb_regs.write(hub(HUB_FUSE_CTRL), 32'h1);
    wait_fuse_idle(apb_regs);
    tb_check(otp.programs == programs, "a second program command wrote the OTP again");

    // Second power-up loads the new record, and the collar passes on its spare
    otp_image(image);
    model.load(image);
    tb_check(model.used[3], "fuse model did not take the programmed record");
    power_up(1'b0);
    check_fuse_load(apb_regs, model, "second load");
    apb_regs.lock(8'h01);
    run_and_check(apb_regs, one_collar(0, 3, '{make_pair(ALG_MATS_PLUS)}), 200000);
    tb_check(sb.collars[3].result.verdict == VERDICT_PASS, "collar 0.3 failed on its fused spare");
    sb.collars[2].mem.clear_faults();
    sb.collars[3].mem.clear_faults();
  endtask
endclass

// ============================================================================
// Power-on run
// ============================================================================

// The strap starts every controller with the reset values of its registers,
// which test every collar with MATS+
class test_power_on_run extends tb_env;
  virtual task body();
    logic [31:0] data;
    bit          ok;
    int unsigned admits_before;
    int unsigned starts_before [NUM_CTRL];
    int unsigned dones_before  [NUM_CTRL];
    int unsigned aborts_before [NUM_CTRL];
    session_cfg  sessions      [NUM_CTRL];
    foreach (starts_before[c]) begin
      starts_before[c] = starts[c];
      dones_before[c]  = dones[c];
    end
    admits_before = admits;

    // Reset values: every collar, PAIR[0] = MATS+ solid row-fast port A, scrambling on
    for (int c = 0; c < NUM_CTRL; c++) begin
      session_cfg session;
      session      = new(c);
      session.mask = 16'((1 << PER_CTRL) - 1);
      session.pairs.push_back(make_pair(ALG_MATS_PLUS));
      sessions[c]  = session;
    end

    // The scoreboard is cleared by the core reset, so the sessions are expected
    // from its release on
    fork
      power_up(1'b1);
      begin
        @(posedge vif.rst_n);
        foreach (sessions[c]) sb.expect_session(sessions[c]);
      end
    join
    apb_regs.poll(hub(HUB_RUN_STATUS), 32'h0000_FFFF, 32'h0000_0F00, 40000, ok, data);
    tb_check(data[15:0] == 16'h0F00, $sformatf("RUN_STATUS %h after the power-on run", data));
    tb_check(data[23:16] == 0, $sformatf("RUN_STATUS %h has error bits", data));
    for (int c = 0; c < NUM_CTRL; c++) begin
      tb_check(starts[c] == starts_before[c] + 1 && dones[c] == dones_before[c] + 1,
               $sformatf("controller %0d: %0d START and %0d DONE in the power-on run", c,
                         starts[c] - starts_before[c], dones[c] - dones_before[c]));
      tb_check(start_cycle[c] >= ready_cycle,
               $sformatf("controller %0d started %0d cycles before repair_ready_o", c,
                         ready_cycle - start_cycle[c]));
      check_results(apb_regs, sessions[c]);
    end
    apb_regs.lock(8'h0F);
    for (int c = 0; c < NUM_CTRL; c++) begin
      check_fifo(apb_regs, c);
    end
    tb_check(admits == admits_before + NUM_CTRL * PER_CTRL,
             $sformatf("%0d admissions in the power-on run, expected one per collar",
                       admits - admits_before));
    apb_regs.read_check(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_DONE), "INT_STATUS after the power-on run",
                        32'(1 << INT_RUN_DONE) | 32'(1 << INT_RUN_ERROR));

    // ABORT to idle controllers is not sent and changes nothing
    apb_regs.lock(8'h0F);
    foreach (aborts_before[c]) begin
      aborts_before[c] = aborts[c];
      dones_before[c]  = dones[c];
    end
    apb_regs.write(hub(HUB_RUN_ABORT), 32'h0F);
    wait_cycles(200);
    foreach (aborts_before[c]) begin
      tb_check(aborts[c] == aborts_before[c] && dones[c] == dones_before[c],
               $sformatf("controller %0d: RUN_ABORT while idle gave %0d ABORT and %0d DONE", c,
                         aborts[c] - aborts_before[c], dones[c] - dones_before[c]));
    end
    apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0000_0F00, "RUN_STATUS after RUN_ABORT while idle");

    // A configured run after the power-on run
    run_and_check(apb_regs, one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)}), 200000);
    vif.por_run = 1'b0;
  endtask
endclass

// ============================================================================
// Readback after a clean load
// ============================================================================

class test_readback_clean extends tb_env;
  virtual task body();
    fuse_model    model;
    table_words_t words;
    logic [31:0]  data;
    plant_records(model);
    power_up_load(1'b1);
    tb_check(vif.repair_ready === 1'b1, "repair_ready_o low after a clean load");
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "clean load");
    for (int g = 0; g < N; g++) begin
      read_entry(apb_regs, g, words);
      tb_check(words[3][0] == model.used[g], $sformatf("REPAIR[%0d] applied %b after a clean load", g,
                                                       words[3][0]));
    end

    // A readback moves no pin
    watch_pins();
    fuse_command(FUSE_CMD_READBACK, "readback after a clean load");
    stop_watch();
    foreach (pin_moved[g]) begin
      tb_check(!pin_moved[g], $sformatf("collar %0d pins moved during a readback", g));
    end
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "readback after a clean load");
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(!data[INT_CHAIN] && vif.error === 1'b0,
             $sformatf("INT_STATUS %h, error_o %b after a clean readback", data, vif.error));
  endtask
endclass

// ============================================================================
// Chain faults at power-up
// ============================================================================

class test_readback_chain_faults extends tb_env;
  virtual task body();
    fuse_model    model;
    collar_set_t  mismatch;
    chain_fault_e faults[3];
    string        name;
    faults = '{CHAIN_OUT_LOW, CHAIN_OUT_HIGH, CHAIN_LINK_BROKEN};
    plant_records(model);

    // No collar holds after a stuck output or a broken link, nor in a readback
    foreach (faults[i]) begin
      name = faults[i].name();
      chain_fault(faults[i]);
      power_up_load(i == 0);
      check_chain_state(apb_regs, model, 1'b1, no_collars(), {name, " load"});
      watch_pins();
      fuse_command(FUSE_CMD_READBACK, {name, " readback"});
      stop_watch();
      foreach (pin_moved[g]) begin
        tb_check(!pin_moved[g], $sformatf("%s: collar %0d pins moved during a readback", name, g));
      end
      check_chain_state(apb_regs, model, 1'b1, no_collars(), {name, " readback"});
      chain_fault(CHAIN_INTACT);
    end

    // Row address bit flipped in collar 40
    mismatch     = no_collars();
    mismatch[40] = 1'b1;
    flip_update(model, 40, 0);
    power_up_load(1'b0);
    check_chain_state(apb_regs, model, 1'b0, mismatch, "collar 40 row bit flipped");
    fuse_command(FUSE_CMD_READBACK, "readback with collar 40 flipped");
    check_chain_state(apb_regs, model, 1'b0, mismatch, "readback with collar 40 flipped");
    release_updates();

    // Flips in two collars, one without a record, name the lower
    mismatch     = no_collars();
    mismatch[17] = 1'b1;
    mismatch[50] = 1'b1;
    flip_update(model, 50, CHAIN_W - 1);
    flip_update(model, 17, MAX_SPARE_ROWS * (ROW_W + 2) + BIT_W);
    power_up_load(1'b0);
    check_chain_state(apb_regs, model, 1'b0, mismatch, "collars 17 and 50 flipped");
    release_updates();
  endtask
endclass

class test_readback_reload extends tb_env;
  virtual task body();
    fuse_model   model;
    collar_set_t mismatch;
    plant_records(model);

    // Stuck chain output, repaired before the reload
    chain_fault(CHAIN_OUT_LOW);
    power_up_load(1'b0);
    check_chain_state(apb_regs, model, 1'b1, no_collars(), "stuck output");

    // A reload over the stuck chain fails its check and updates nothing
    watch_pins();
    fuse_command(FUSE_CMD_RELOAD, "reload over a stuck output");
    stop_watch();
    foreach (pin_moved[g]) begin
      tb_check(!pin_moved[g], $sformatf("collar %0d pins moved in a failed reload", g));
    end
    check_chain_state(apb_regs, model, 1'b1, no_collars(), "reload over a stuck output");
    chain_fault(CHAIN_INTACT);
    reload_and_check(model, "reload after a stuck output");

    // Update bit dropped in collar 0, the rest hold their fused spares
    mismatch    = no_collars();
    mismatch[0] = 1'b1;
    flip_update(model, 0, 12);
    power_up_load(1'b0);
    check_chain_state(apb_regs, model, 1'b0, mismatch, "collar 0 state bit flipped");
    release_updates();
    reload_and_check(model, "reload after a flipped update bit");

    // A reload with every collar held changes no pin
    reload_and_check(model, "reload with every collar held");
  endtask
endclass

class test_readback_test_run extends tb_env;
  virtual task body();
    fuse_model    model;
    session_cfg   session;
    logic [N-1:0] held;
    logic [N-1:0] only_recovered;
    int unsigned  aborted;
    logic [31:0]  data;
    word_t        pattern;
    word_t        seen;
    int unsigned  addr;
    int unsigned  bit_high;
    int unsigned  bit_low;
    plant_records(model);
    recover_word(addr, bit_high, bit_low);
    pattern           = word_t'(16'h5A3C);
    pattern[bit_high] = 1'b0;
    pattern[bit_low]  = 1'b1;

    // The chain stays stuck, so the load applies no spare
    chain_fault(CHAIN_OUT_HIGH);
    power_up_load(1'b1);
    check_chain_state(apb_regs, model, 1'b1, no_collars(), "stuck output before the test run");
    tb_check(!pins_replace_row(vif.mem_req[RECOVER_GIDX].red, RECOVER_ROW),
             "spare row applied although the chain load failed");

    // The faulty row reads wrong through the functional port
    client_access(RECOVER_GIDX, 1'b1, addr, pattern, seen);
    client_access(RECOVER_GIDX, 1'b0, addr, '0, seen);
    tb_check(seen == ((pattern | (word_t'(1) << bit_high)) & ~(word_t'(1) << bit_low)),
             $sformatf("row %0d without its spare read %h after writing %h", RECOVER_ROW, seen, pattern));

    // The run is allowed after a failed load and applies the fused spare
    apb_regs.lock(8'h01);
    session = one_collar(0, RECOVER_GIDX, '{make_pair(ALG_MATS_PLUS)});
    run_and_check(apb_regs, session, 200000);
    tb_check(sb.collars[RECOVER_GIDX].result.verdict == VERDICT_PASS &&
             sb.collars[RECOVER_GIDX].result.held,
             $sformatf("collar 0.%0d: verdict %s held %b after the test run", RECOVER_GIDX,
                       sb.collars[RECOVER_GIDX].result.verdict.name(),
                       sb.collars[RECOVER_GIDX].result.held));
    apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * RECOVER_GIDX)), data);
    tb_check(data[12], $sformatf("collar 0.%0d: RESULT %h, held clear", RECOVER_GIDX, data));
    for (int w = 0; w < 4; w++) begin
      sno_repair_t entry;
      entry         = model.table_entries[RECOVER_GIDX];
      entry.applied = 1'b1;
      apb_regs.read_check(hub(HUB_REPAIR_BASE + 12'(16 * RECOVER_GIDX + 4 * w)), repair_word(entry, 2'(w)),
                          $sformatf("REPAIR[%0d] word %0d after the test run", RECOVER_GIDX, w));
    end

    // An aborted run of collar 1.1 holds its entry too, and sets only applied
    aborted = sb.gidx_of(1, 1);
    apb_regs.lock(8'h02);
    start_session(apb_regs, one_collar(1, 1, '{make_pair(ALG_MATS_PLUS)}));
    wait (grant_open[1] === 1'b1);
    wait_cycles(2000);
    apb_regs.write(hub(HUB_RUN_ABORT), 32'h2);
    wait_done(apb_regs, 8'h02, 40000, 200);
    apb_regs.read(ctrl_reg(1, CTRL_RESULT_BASE + 12'h4), data);
    $display("INFO: collar 1.1 RESULT %h after an abort %0d cycles into its grant", data,
             vif.cycle - grant_cycle[aborted]);
    tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == ERR_ABORTED && data[12],
             $sformatf("collar 1.1: RESULT %h after an abort in mid-run, expected ABORTED with held", data));
    for (int w = 0; w < 4; w++) begin
      sno_repair_t entry;
      entry         = model.table_entries[aborted];
      entry.applied = 1'b1;
      apb_regs.read_check(hub(HUB_REPAIR_BASE + 12'(16 * aborted + 4 * w)), repair_word(entry, 2'(w)),
                          $sformatf("REPAIR[%0d] word %0d after an aborted run", aborted, w));
    end
    tb_check(pins_match(vif.mem_req[aborted].red, entry_pins(model.table_entries[aborted], CFG)),
             $sformatf("collar 1.1 pins %h after an aborted run, record gives %h", vif.mem_req[aborted].red,
                       entry_pins(model.table_entries[aborted], CFG)));

    read_held(apb_regs, held);
    only_recovered               = '0;
    only_recovered[RECOVER_GIDX] = 1'b1;
    only_recovered[aborted]      = 1'b1;
    tb_check(held == only_recovered, $sformatf("REPAIR_HELD %h after the test runs", held));
    tb_check(vif.repair_ready === 1'b0, "repair_ready_o high with two collars held");

    // A reload over the stuck chain fails and keeps both held bits
    watch_pins();
    fuse_command(FUSE_CMD_RELOAD, "reload over a stuck output after the test runs");
    stop_watch();
    foreach (pin_moved[g]) begin
      tb_check(!pin_moved[g], $sformatf("collar %0d pins moved in a failed reload", g));
    end
    check_chain_state(apb_regs, model, 1'b1, no_collars(), "reload over a stuck output after the test runs",
                      1'b0, only_recovered);
    tb_check(pins_match(vif.mem_req[RECOVER_GIDX].red, entry_pins(model.table_entries[RECOVER_GIDX], CFG)),
             $sformatf("collar 0.%0d pins %h after the test run, record gives %h", RECOVER_GIDX,
                       vif.mem_req[RECOVER_GIDX].red, entry_pins(model.table_entries[RECOVER_GIDX], CFG)));

    // The spare row now serves the functional port
    client_access(RECOVER_GIDX, 1'b1, addr, pattern, seen);
    client_access(RECOVER_GIDX, 1'b0, addr, '0, seen);
    tb_check(seen == pattern, $sformatf("row %0d on its spare read %h after writing %h", RECOVER_ROW, seen,
                                        pattern));
    pattern = ~pattern & sb.collars[RECOVER_GIDX].geo.width_mask;
    client_access(RECOVER_GIDX, 1'b1, addr, pattern, seen);
    client_access(RECOVER_GIDX, 1'b0, addr, '0, seen);
    tb_check(seen == pattern, $sformatf("row %0d on its spare read %h after writing %h", RECOVER_ROW, seen,
                                        pattern));

    // With the chain repaired a reload brings the rest
    chain_fault(CHAIN_INTACT);
    reload_and_check(model, "reload after the test runs");
    sb.collars[RECOVER_GIDX].mem.clear_faults();
  endtask
endclass

// ============================================================================
// FUSE_CTRL rules
// ============================================================================

class test_readback_fuse_ctrl extends tb_env;
  virtual task body();
    fuse_model   model;
    logic [31:0] data;
    logic [31:0] illegal[8];
    int unsigned programs;
    bit          busy_seen;
    illegal = '{32'h3, 32'h5, 32'h6, 32'h7, 32'h8, 32'h10, 32'h8000_0002, 32'hFFFF_FFFF};
    plant_records(model);
    power_up_load(1'b1);
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "clean load");

    // Reserved values, zero and the read-only registers
    programs = otp.programs;
    foreach (illegal[i]) begin
      jtag_regs.write(hub(HUB_FUSE_CTRL), illegal[i], ST_ILLEGAL);
      jtag_regs.read(hub(HUB_FUSE_STATUS), data);
      tb_check(data[5:4] == 2'b10, $sformatf("FUSE_STATUS %h after FUSE_CTRL %h", data, illegal[i]));
    end
    jtag_regs.write(hub(HUB_FUSE_CTRL), 32'h0);
    jtag_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[5:4] == 2'b10, $sformatf("FUSE_STATUS %h after FUSE_CTRL 0", data));
    jtag_regs.read_check(hub(HUB_FUSE_CTRL), 32'h0, "FUSE_CTRL read");
    jtag_regs.write(hub(HUB_FUSE_CHAIN), 32'h0, ST_ILLEGAL);
    jtag_regs.write(hub(HUB_REPAIR_HELD_BASE), 32'h0, ST_ILLEGAL);
    tb_check(otp.programs == programs, "a refused FUSE_CTRL write programmed the OTP");
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "after refused commands");

    // Commands and runs while a readback or a reload is busy. APB reports a
    // refusal only as an error, so one exact status per command comes from
    // JTAG. JTAG is too slow for more within a readback.
    apb_regs.lock(8'h01);
    jtag_regs.lock(8'h02);
    for (int command = FUSE_CMD_READBACK; command <= FUSE_CMD_RELOAD; command++) begin
      apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << command));
      jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << (FUSE_CMD_READBACK + FUSE_CMD_RELOAD - command)),
                      ST_BUSY);
      apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_READBACK), ST_BUSY);
      apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_RELOAD), ST_BUSY);
      apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_PROGRAM), ST_BUSY);
      apb_regs.write(hub(HUB_RUN_START), 32'h1, ST_BUSY);
      apb_regs.read(hub(HUB_FUSE_STATUS), data);
      tb_check(data[4], $sformatf("FUSE_STATUS %h, command %0d ended before the BUSY checks", data,
                                  command));
      if (command == FUSE_CMD_RELOAD) begin
        jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_RELOAD), ST_BUSY);
        jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_PROGRAM), ST_BUSY);
        jtag_regs.write(hub(HUB_RUN_START), 32'h2, ST_BUSY);
        apb_regs.read(hub(HUB_FUSE_STATUS), data);
        tb_check(data[4], $sformatf("FUSE_STATUS %h, reload ended before the BUSY checks", data));
      end
      wait_fuse_done($sformatf("command %0d", command), busy_seen);
      check_chain_state(apb_regs, model, 1'b0, no_collars(), $sformatf("after command %0d", command));
    end
    tb_check(otp.programs == programs, "a refused program command wrote the OTP");

    // Readback and reload while a controller runs
    start_session(apb_regs, one_collar(0, 11, '{make_pair(ALG_MARCH_CM)}));
    jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_READBACK), ST_BUSY);
    jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_RELOAD), ST_BUSY);
    jtag_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[0], $sformatf("RUN_STATUS %h, the run ended before the BUSY checks", data));
    jtag_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[4] == 1'b0, $sformatf("FUSE_STATUS %h, a command refused during the run started", data));
    wait_done(apb_regs, 8'h01, 200000, 500);
    check_results(apb_regs, sb.sessions[0]);
    model.table_entries[11].status  = BIRA_REPAIRABLE;
    model.table_entries[11].applied = 1'b1;

    // The run wrote the entry at grant, so a readback still passes
    fuse_command(FUSE_CMD_READBACK, "readback after a test run");
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "readback after a test run");
  endtask
endclass

// ============================================================================
// Recovery by the power-on run
// ============================================================================

// The strap run starts when the failed load ends, and its grants write every
// collar's entry, so repair_ready_o rises at its end without a reload
class test_readback_power_on_run extends tb_env;
  virtual task body();
    fuse_model    model;
    session_cfg   sessions[NUM_CTRL];
    logic [31:0]  data;
    logic [N-1:0] held;
    bit           ok;
    word_t        pattern;
    word_t        seen;
    int unsigned  addr;
    int unsigned  bit_high;
    int unsigned  bit_low;
    plant_records(model);
    recover_word(addr, bit_high, bit_low);
    for (int c = 0; c < NUM_CTRL; c++) begin
      sessions[c]      = new(c);
      sessions[c].mask = 16'((1 << PER_CTRL) - 1);
      sessions[c].pairs.push_back(make_pair(ALG_MATS_PLUS));
    end

    // Failed load with the strap set
    chain_fault(CHAIN_OUT_LOW);
    fork
      power_up_load(1'b0, 1'b1);
      begin
        @(posedge vif.rst_n);
        foreach (sessions[c]) sb.expect_session(sessions[c]);
      end
    join
    jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_READBACK), ST_BUSY);
    jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_RELOAD), ST_BUSY);
    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[7:0] == 8'h0F, $sformatf("RUN_STATUS %h after a failed load with the strap set", data));
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[3:0] == ERR_CHAIN, $sformatf("FUSE_STATUS %h after a failed load", data));
    apb_regs.read_check(hub(HUB_FUSE_CHAIN), 32'h200, "FUSE_CHAIN after a failed load");
    tb_check(vif.repair_ready === 1'b0, "repair_ready_o high after a failed load");

    // Every collar tested and held
    apb_regs.poll(hub(HUB_RUN_STATUS), 32'h0000_FFFF, 32'h0000_0F00, 40000, ok, data);
    tb_check(ok, $sformatf("RUN_STATUS %h, power-on run not done", data));
    for (int c = 0; c < NUM_CTRL; c++) check_results(apb_regs, sessions[c]);
    read_held(apb_regs, held);
    tb_check(held == '1, $sformatf("REPAIR_HELD %h after the power-on run", held));
    tb_check(vif.repair_ready === 1'b1, "repair_ready_o low with every collar held");
    for (int g = 0; g < N; g++) begin
      tb_check(pins_match(vif.mem_req[g].red, entry_pins(model.table_entries[g], CFG)),
               $sformatf("collar %0d pins %h after the power-on run, record gives %h", g,
                         vif.mem_req[g].red, entry_pins(model.table_entries[g], CFG)));
      model.table_entries[g].status  = BIRA_REPAIRABLE;
      model.table_entries[g].applied = 1'b1;
    end
    pattern = word_t'(16'hC3A5);
    client_access(RECOVER_GIDX, 1'b1, addr, pattern, seen);
    client_access(RECOVER_GIDX, 1'b0, addr, '0, seen);
    tb_check(seen == pattern, $sformatf("row %0d on its spare read %h after writing %h", RECOVER_ROW, seen,
                                        pattern));

    // With the chain repaired a readback agrees, and the CHAIN error stays
    chain_fault(CHAIN_INTACT);
    fuse_command(FUSE_CMD_READBACK, "readback after the power-on run");
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "readback after the power-on run", 1'b1);
    sb.collars[RECOVER_GIDX].mem.clear_faults();
    vif.por_run = 1'b0;
  endtask
endclass

// ============================================================================
// RESULT held follows the update stage readback
// ============================================================================

class test_held_readback extends tb_env;
  virtual task body();
    fuse_model    model;
    session_cfg   session;
    sno_repair_t  entry;
    sno_repair_t  forced;
    logic [N-1:0] held;
    logic [31:0]  data;
    int unsigned  gidx;
    int           spare;
    int unsigned  position;
    gidx = RECOVER_GIDX;
    plant_records(model);
    power_up_load(1'b0);
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "clean load");

    // Row address bit 1 of the used spare, so it replaces the wrong row
    entry = model.table_entries[gidx];
    spare = -1;
    for (int s = 0; s < int'(CFG.spare_rows); s++) begin
      if (spare < 0 && entry.rows[s].state == SPARE_USED) spare = s;
    end
    tb_check(spare >= 0, $sformatf("collar %0d has no used spare row", gidx));
    if (spare < 0) return;
    position       = spare * (ROW_W + 2) + 1;
    forced         = entry;
    forced.applied = 1'b1;
    forced.rows[spare].row[1] = ~forced.rows[spare].row[1];

    // Stuck stage from the first cycle the collar is owned
    apb_regs.lock(8'h01);
    session = one_collar(0, gidx, '{make_pair(ALG_MATS_PLUS)});
    trace_collar(0, gidx);
    configure(apb_regs, session);
    sb.expect_session(session);
    sb.collars[gidx].stage_stuck = 1'b1;
    fork
      begin
        do @(negedge vif.clk); while (vif.owned[gidx] !== 1'b1);
        flip_update(model, gidx, position);
        sb.collars[gidx].pass_red = entry_pins(forced, CFG);
      end
    join_none
    apb_regs.write(hub(HUB_RUN_START), 32'h1);
    wait_done(apb_regs, 8'h01, 200000);
    check_results(apb_regs, session);
    check_fifo(apb_regs, 0);

    $display("INFO: stuck stage run: %s", trace_string());
    tb_check(trace_readback_seen && trace_readback == vif.update_flip_value[gidx],
             $sformatf("test bus readback %h, stuck stage holds %h", trace_readback,
                       vif.update_flip_value[gidx]));
    tb_check(pins_replace_row(vif.mem_req[gidx].red, int'(forced.rows[spare].row)),
             $sformatf("pins %h do not show the stuck row address", vif.mem_req[gidx].red));
    tb_check(sb.collars[gidx].result.verdict == VERDICT_PASS,
             $sformatf("stuck stage run verdict %s", sb.collars[gidx].result.verdict.name()));
    apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * gidx)), data);
    tb_check(!data[12], $sformatf("RESULT %h, held set over a stuck update stage", data));
    read_held(apb_regs, held);
    tb_check(!held[gidx], $sformatf("REPAIR_HELD %h, bit %0d set over a stuck update stage",
                                              held, gidx));
    for (int g = 0; g < N; g++) begin
      if (g != gidx) tb_check(held[g], $sformatf("REPAIR_HELD bit %0d cleared by a run of collar %0d", g,
                                                 gidx));
    end
    tb_check(vif.repair_ready === 1'b0, "repair_ready_o high over a stuck update stage");
    wait_cycles(20);
    tb_check(vif.repair_ready === 1'b0, "repair_ready_o rose with the update stage still stuck");

    // Same run with the stage free
    release_updates();
    sb.collars[gidx].stage_stuck = 1'b0;
    trace_collar(0, gidx);
    run_and_check(apb_regs, session, 200000);
    $display("INFO: free stage run: %s", trace_string());
    apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * gidx)), data);
    tb_check(data[2:0] == VERDICT_PASS && data[12], $sformatf("RESULT %h after the run with the stage free",
                                                             data));
    read_held(apb_regs, held);
    tb_check(held == '1, $sformatf("REPAIR_HELD %h after the run with the stage free", held));
    tb_check(vif.repair_ready === 1'b1, "repair_ready_o low after the run with the stage free");
    entry.applied = 1'b1;
    tb_check(pins_match(vif.mem_req[gidx].red, entry_pins(entry, CFG)),
             $sformatf("pins %h after the run with the stage free, entry gives %h", vif.mem_req[gidx].red,
                       entry_pins(entry, CFG)));
    trace_enable = 1'b0;
  endtask
endclass

// ============================================================================
// Failed reload keeps REPAIR_HELD
// ============================================================================

class test_reload_keeps_held extends tb_env;
  virtual task body();
    fuse_model    model;
    session_cfg   session;
    logic [N-1:0] held;
    logic [N-1:0] only_recovered;
    logic [31:0]  data;
    sno_repair_t  entry;
    int unsigned  gidx;
    gidx = RECOVER_GIDX;
    plant_records(model);
    chain_fault(CHAIN_OUT_LOW);
    power_up_load(1'b0);
    check_chain_state(apb_regs, model, 1'b1, no_collars(), "stuck output");

    // A test run restores one collar
    apb_regs.lock(8'h01);
    session = one_collar(0, gidx, '{make_pair(ALG_MATS_PLUS)});
    run_and_check(apb_regs, session, 200000);
    only_recovered       = '0;
    only_recovered[gidx] = 1'b1;
    read_held(apb_regs, held);
    tb_check(held == only_recovered, $sformatf("REPAIR_HELD %h after the test run", held));
    model.table_entries[gidx].status  = BIRA_REPAIRABLE;
    model.table_entries[gidx].applied = 1'b1;
    entry = model.table_entries[gidx];
    tb_check(pins_match(vif.mem_req[gidx].red, entry_pins(entry, CFG)),
             $sformatf("collar %0d pins %h after the test run, entry gives %h", gidx, vif.mem_req[gidx].red,
                       entry_pins(entry, CFG)));

    // Reload over the stuck output
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_CHAIN));
    watch_pins();
    fuse_command(FUSE_CMD_RELOAD, "reload over a stuck output");
    stop_watch();
    foreach (pin_moved[g]) tb_check(!pin_moved[g], $sformatf("collar %0d pins moved in a failed reload", g));
    read_held(apb_regs, held);
    tb_check(held == only_recovered, $sformatf("REPAIR_HELD %h after a failed reload, was %h", held,
                                               only_recovered));
    tb_check(vif.repair_ready === 1'b0, "repair_ready_o high after a failed reload");
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[3:0] == ERR_CHAIN && data[5:4] == 2'b10, $sformatf("FUSE_STATUS %h after a failed reload",
                                                                    data));
    apb_regs.read_check(hub(HUB_FUSE_CHAIN), 32'h200, "FUSE_CHAIN after a failed reload");
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_CHAIN], $sformatf("INT_STATUS %h, CHAIN clear after a failed reload", data));
    for (int g = 0; g < N; g++) begin
      for (int w = 0; w < 4; w++) begin
        sno_repair_t expected;
        expected = model.table_entries[g];
        if (g != gidx) expected.applied = 1'b0;
        apb_regs.read_check(hub(HUB_REPAIR_BASE + 12'(16 * g + 4 * w)), repair_word(expected, 2'(w)),
                            $sformatf("REPAIR[%0d] word %0d after a failed reload", g, w));
      end
    end

    // Reload with the chain repaired
    chain_fault(CHAIN_INTACT);
    reload_and_check(model, "reload after the stuck output");
    read_held(apb_regs, held);
    tb_check(held == '1, $sformatf("REPAIR_HELD %h after a passing reload", held));
    tb_check(vif.repair_ready === 1'b1, "repair_ready_o low after a passing reload");
    for (int g = 0; g < N; g++) begin
      apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * g + 12)), data);
      tb_check(data[0], $sformatf("REPAIR[%0d] applied clear after a passing reload", g));
    end
  endtask
endclass

// ============================================================================
// Abort during the verify pass
// ============================================================================

class test_abort_after_repair extends tb_env;
  virtual task body();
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
    limit = vif.cycle + 100000;
    while ((track.passes == 0 || track.ops_seen < track.ops_expected + 300) && !track.result_seen &&
           vif.cycle < limit) begin
      @(posedge vif.clk);
    end
    tb_check(track.passes == 1 && !track.result_seen,
             $sformatf("no verify pass under way: %0d passes, result seen %0d", track.passes,
                       track.result_seen));
    tb_check(pins_replace_row(vif.mem_req[gidx].red, row_b),
             $sformatf("verify pass pins %h do not replace row %0d", vif.mem_req[gidx].red, row_b));

    // Acknowledge dropped for good
    client_drop_back[gidx] = 0;
    client_drop_ack[gidx]  = 1'b1;
    drop_cycle             = vif.cycle;
    last_pins              = vif.mem_req[gidx].red;
    limit                  = vif.cycle + 20000;
    while (vif.quiesce_req[gidx] === 1'b1 && vif.cycle < limit) begin
      @(negedge vif.clk);
      if (vif.quiesce_req[gidx] === 1'b1) last_pins = vif.mem_req[gidx].red;
    end
    $display("MEASURE: collar 0.3 released %0d cycles after its acknowledge fell in verify operation %0d",
             vif.cycle - drop_cycle, track.ops_seen - track.ops_expected);
    tb_check(vif.quiesce_req[gidx] === 1'b0, "quiesce request still high after the timeout");
    tb_check(vif.cycle - drop_cycle > 300, $sformatf("collar released %0d cycles after the acknowledge fell",
                                                 vif.cycle - drop_cycle));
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
    tb_check(pins_match(vif.mem_req[gidx].red, granted_pins),
             $sformatf("pins %h after the release", vif.mem_req[gidx].red));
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
endclass
