// ============================================================================
// tb_rom_tests.svh : signature passes of ROM collars
// ============================================================================

// ============================================================================
// Model
// ============================================================================

// The model's signature of each ROM image, and the fault classes of a ROM
// read through the model. Only this test compares the model with the
// constants of the build, as a check of the model and of the script that
// wrote them. The other tests take their expected values from the model.
class test_rom_model extends tb_env;
  virtual function bit uses_design();
    return 1'b0;
  endfunction

  virtual task body();
    collar_track   track;
    macro_model    mem;
    fault_desc_t   desc;
    sig_t          seen;
    int unsigned   diffs;
    int unsigned   roms;
    int unsigned   rows;
    int unsigned   columns;
    string         kinds [8];
    roms  = 0;
    kinds = '{"cell", "bit line AND", "bit line OR", "bit line open", "decoder none",
              "decoder multi", "decoder shared", "decoder remap"};
    for (int g = 0; g < N; g++) begin
      if (CFG.collar[g].port_type != PORT_ROM) continue;
      roms++;
      track = sb.collars[g];
      $display("INFO: collar %0d.%0d ROM %0dx%0d, model signature %h, build constant %h", track.ctrl,
               track.local_index, track.geo.depth, track.geo.width, track.rom_good,
               CFG.collar[g].rom_signature);
      tb_check(track.rom_good == CFG.collar[g].rom_signature,
               $sformatf("self-check of the model against the build: collar %0d.%0d signature %h, constant %h",
                         track.ctrl, track.local_index, track.rom_good, CFG.collar[g].rom_signature));
      tb_check(rom_pass(track.mem, diffs) == track.rom_good && diffs == 0,
               $sformatf("collar %0d.%0d: the macro model read back %0d words off its image", track.ctrl,
                         track.local_index, diffs));

      // Each fault class, at a cell in the middle of the array
      rows    = track.geo.rows;
      columns = track.geo.width * track.geo.mux;
      foreach (kinds[i]) begin
        mem = new(track.geo);
        mem.load_words(track.rom_image);
        desc                  = fault_at(FAULT_SA0, rows / 2, columns / 2);
        desc.aggressor_row    = rows / 2;
        desc.aggressor_column = columns / 2 + 1;
        case (i)
          0: mem.flip_cell(rows / 2, columns / 2);
          1: desc.kind = FAULT_BITLINE_AND;
          2: desc.kind = FAULT_BITLINE_OR;
          3: desc.kind = FAULT_BITLINE_OPEN;
          4: desc.kind = FAULT_AF_NONE;
          5: desc.kind = FAULT_AF_MULTI;
          6: desc.kind = FAULT_AF_SHARED;
          default: desc.kind = FAULT_AF_REMAP;
        endcase
        if (i >= 4) desc.aggressor_row = rows / 2 + 1;
        if (i != 0) mem.add_fault(desc);
        seen = rom_pass(mem, diffs);
        $display("INFO:   %-15s %5d reads off the image, signature %s", kinds[i], diffs,
                 seen == track.rom_good ? "unchanged" : "changed");
        tb_check((diffs != 0) == (seen != track.rom_good),
                 $sformatf("collar %0d.%0d %s: %0d reads off the image, signature %s", track.ctrl,
                           track.local_index, kinds[i], diffs,
                           seen == track.rom_good ? "unchanged" : "changed"));
      end
    end
    tb_check(roms != 0, "the build has no ROM collar");

    // An image that does not parse is refused
    begin
      word_t image[];
      string error;
      tb_check(!rom_image_read("dv/tests/cases/rom_missing.hex", 64, 8, image, error),
               "a missing image was read");
      tb_check(!rom_image_read(rom_image_path(1536, 9), 64, 8, image, error),
               "an image of the wrong depth and width was read");
      $display("INFO: refused: %s", error);
    end
  endtask

  // The signature pass through a model, and the reads that differ from the image
  function sig_t rom_pass(macro_model mem, output int unsigned diffs);
    sig_t        state;
    int unsigned n;
    int unsigned addr;
    word_t       data;
    word_t       image [];
    string       error;
    state = '0;
    diffs = 0;
    n     = mem.geo.depth;
    void'(rom_image_read(rom_image_path(n, mem.geo.width), n, mem.geo.width, image, error));
    for (int i = 0; i < 2 * n; i++) begin
      addr  = (i < n) ? i : 2 * n - 1 - i;
      data  = mem.read(addr);
      if (data != image[addr]) diffs++;
      state = misr_step(state, data, sb.misr_w, misr_poly(sb.misr_w));
    end
    return state;
  endfunction
endclass

// ============================================================================
// Sessions
// ============================================================================

// Every collar of both controllers in one session, March C- with scramble on.
// One ROM has a wrong cell and the single-port RAM a stuck cell, so ROM and
// RAM records meet in the FIFO of controller 0.
class test_rom_mixed extends tb_env;
  virtual task body();
    session_cfg sessions [$];
    session_cfg session;
    int unsigned rom_fail;
    int unsigned ram_fail;
    rom_fail = rom_collar(0);
    ram_fail = sb.gidx_of(0, 1);
    tb_check(CFG.collar[ram_fail].port_type != PORT_ROM, "collar 0.1 is a ROM");
    sb.collars[rom_fail].mem.flip_cell(3, 9);
    sb.collars[ram_fail].mem.add_fault(fault_at(FAULT_SA1, 40, 17));
    apb_regs.lock(8'(rom_ctrl_mask()));
    for (int c = 0; c < NUM_CTRL; c++) begin
      session          = new(c);
      session.mask     = 16'((1 << PER_CTRL) - 1);
      session.pairs    = '{make_pair(ALG_MARCH_CM)};
      session.scramble = 1'b1;
      sessions.push_back(session);
    end
    run_sessions(apb_regs, sessions, 1500000);
    foreach (sessions[s]) begin
      check_results(apb_regs, sessions[s]);
      check_fifo(apb_regs, sessions[s].ctrl);
    end
    for (int g = 0; g < N; g++) begin
      if (!sb.collars[g].rom) continue;
      tb_check(sb.collars[g].result.verdict == (g == rom_fail ? VERDICT_FAIL : VERDICT_PASS),
               $sformatf("collar %0d: ROM verdict %s", g, sb.collars[g].result.verdict.name()));
      tb_check(sb.collars[g].rom_reads == 2 * sb.collars[g].geo.depth,
               $sformatf("collar %0d: %0d ROM reads", g, sb.collars[g].rom_reads));
    end
    tb_check(sb.collars[ram_fail].fails.size() != 0, "no fail predicted on the RAM with a stuck cell");
  endtask
endclass

// Power-on run from the strap, the reset session on every collar
class test_rom_por extends tb_env;
  virtual task body();
    logic [31:0] data;
    logic [7:0]  every;
    bit          ok;
    session_cfg  sessions [NUM_CTRL];
    every = 8'((1 << NUM_CTRL) - 1);
    for (int c = 0; c < NUM_CTRL; c++) begin
      sessions[c]      = new(c);
      sessions[c].mask = 16'((1 << PER_CTRL) - 1);
      sessions[c].pairs.push_back(make_pair(ALG_MATS_PLUS));
    end
    fork
      power_up(1'b1);
      begin
        @(posedge vif.rst_n);
        foreach (sessions[c]) sb.expect_session(sessions[c]);
      end
    join
    apb_regs.poll(hub(HUB_RUN_STATUS), 32'h0000_FFFF, {16'h0, every, 8'h00}, 40000, ok, data);
    tb_check(ok, $sformatf("RUN_STATUS %h after the power-on run", data));
    tb_check(data[23:16] == 0, $sformatf("RUN_STATUS %h has error bits", data));
    foreach (sessions[c]) check_results(apb_regs, sessions[c]);
    apb_regs.lock(every);
    foreach (sessions[c]) check_fifo(apb_regs, c);
    for (int g = 0; g < N; g++) begin
      if (!sb.collars[g].rom) continue;
      tb_check(sb.collars[g].result_seen && sb.collars[g].result.verdict == VERDICT_PASS,
               $sformatf("collar %0d: ROM not PASS in the power-on run", g));
    end
  endtask
endclass

// A transparent session with MATS+ pairs on the RAM collars, then an
// in-field run of the same sessions. One ROM has a wrong cell in the first.
class test_rom_transparent extends tb_env;
  virtual task body();
    session_cfg  sessions [$];
    logic [31:0] data;
    logic [7:0]  every;
    int unsigned rom_fail;
    string       error;
    every    = 8'(rom_ctrl_mask());
    rom_fail = rom_collar(1);
    apb_regs.lock(every);
    for (int c = 0; c < NUM_CTRL; c++) begin
      int unsigned locals[$];
      for (int k = 0; k < PER_CTRL; k++) locals.push_back(k);
      sessions.push_back(transparent_session(c, locals, '{intra_pair(ALG_MATS_PLUS, 1)}));
    end

    // Client writes scatter the RAM content, and the ROMs see reads only
    for (int g = 0; g < N; g++) client_traffic[g] = 1'b1;
    wait_cycles(400);
    foreach (client_traffic[g]) client_traffic[g] = 1'b0;
    wait_cycles(20);
    sb.collars[rom_fail].mem.flip_cell(sb.collars[rom_fail].geo.rows - 1, 0);
    run_sessions(apb_regs, sessions, 800000);
    foreach (sessions[s]) begin
      check_results(apb_regs, sessions[s]);
      check_fifo(apb_regs, sessions[s].ctrl);
    end
    tb_check(sb.collars[rom_fail].result.verdict == VERDICT_FAIL, "transparent ROM with a wrong cell not FAIL");
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_TRANSP_FAIL], $sformatf("INT_STATUS %h after a transparent ROM FAIL", data));
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_TRANSP_FAIL));

    // In-field run with the good image back
    tb_check(sb.collars[rom_fail].mem.load_image(error), error);
    foreach (sessions[s]) begin
      configure(apb_regs, sessions[s]);
      sb.expect_session(sessions[s]);
    end
    apb_regs.write(hub(HUB_RUN_START), 32'(every) | 32'(1 << RUN_START_INFIELD));
    wait_done(apb_regs, every, 800000);
    foreach (sessions[s]) begin
      check_results(apb_regs, sessions[s]);
      check_fifo(apb_regs, sessions[s].ctrl);
    end
    for (int g = 0; g < N; g++) begin
      if (!sb.collars[g].rom) continue;
      tb_check(sb.collars[g].result.verdict == VERDICT_PASS && sb.collars[g].result.transparent,
               $sformatf("collar %0d: in-field ROM RESULT %s transparent %b", g,
                         sb.collars[g].result.verdict.name(), sb.collars[g].result.transparent));
    end
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(!data[INT_TRANSP_FAIL], $sformatf("INT_STATUS %h after a clean in-field run", data));
  endtask
endclass

// One word of the image changed in the macro, then the good image again
class test_rom_wrong_image extends tb_env;
  virtual task body();
    collar_track track;
    session_cfg  session;
    word_t       image [];
    sig_t        bad;
    logic [31:0] data;
    int unsigned gidx;
    int unsigned addr;
    string       error;
    gidx  = rom_collar(1);
    track = sb.collars[gidx];
    apb_regs.lock(8'(1 << track.ctrl));
    image = track.rom_image;
    addr  = track.geo.depth / 2 + 3;
    image[addr] ^= word_t'(1) << (track.geo.width - 1);
    bad = rom_image_signature(image, sb.misr_w);
    tb_check(bad != track.rom_good, "the changed image keeps the signature");
    track.mem.load_words(image);

    session = one_collar(track.ctrl, track.local_index, '{make_pair(ALG_MATS_PLUS)});
    run_and_check(apb_regs, session, 200000);
    tb_check(track.result.verdict == VERDICT_FAIL, $sformatf("wrong image: verdict %s",
                                                             track.result.verdict.name()));
    tb_check(sb.fail_total(track.ctrl) == 1, $sformatf("wrong image: %0d records",
                                                        sb.fail_total(track.ctrl)));
    rom_check_sig(track.ctrl, track.local_index, 1'b1, track.rom_good, bad, "wrong image");
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(!data[INT_TRANSP_FAIL] && vif.error === 1'b0,
             $sformatf("wrong image: INT_STATUS %h, error_o %b after a ROM FAIL in a session that is not transparent",
                       data, vif.error));

    // Good image
    tb_check(track.mem.load_image(error), error);
    run_and_check(apb_regs, session, 200000);
    tb_check(track.result.verdict == VERDICT_PASS, $sformatf("good image: verdict %s",
                                                             track.result.verdict.name()));
    rom_check_sig(track.ctrl, track.local_index, 1'b0, '0, track.rom_good, "good image");
  endtask
endclass

// ============================================================================
// Pauses, aborts and diagnosis
// ============================================================================

// A PAUSE and RESUME from a lost and returned acknowledge, a RUN_ABORT and a
// quiesce timeout, each in the middle of a signature pass
class test_rom_pause_abort extends tb_env;
  virtual task body();
    session_cfg  session;
    collar_track first;
    collar_track track;
    collar_track next;
    int unsigned gidx;
    logic [31:0] data;
    first = sb.collars[rom_collar(0)];
    track = sb.collars[rom_collar(1)];
    gidx  = track.gidx;
    tb_check(first.ctrl == track.ctrl && first.local_index < track.local_index,
             "the first two ROM collars are not on one controller");
    apb_regs.lock(8'(rom_ctrl_mask()));

    // PAUSE and RESUME half way
    session = one_collar(track.ctrl, track.local_index, '{make_pair(ALG_MATS_PLUS)});
    start_session(apb_regs, session);
    rom_wait_reads(gidx, track.geo.depth, "pause");
    client_drop_back[gidx] = 60;
    client_drop_ack[gidx]  = 1'b1;
    wait_done(apb_regs, 8'(1 << track.ctrl), 100000, 200);
    client_drop_back[gidx] = 0;
    check_results(apb_regs, session);
    check_fifo(apb_regs, track.ctrl);
    tb_check(track.rom_held && track.rom_gaps != 0,
             $sformatf("pause: no PAUSE in the pass (held %b, %0d idle cycles)", track.rom_held,
                       track.rom_gaps));
    tb_check(track.result.verdict == VERDICT_PASS, $sformatf("pause: verdict %s",
                                                             track.result.verdict.name()));
    rom_check_sig(track.ctrl, track.local_index, 1'b0, '0, track.rom_good, "pause");

    // RUN_ABORT in the pass of the second ROM
    session      = one_collar(track.ctrl, track.local_index, '{make_pair(ALG_MATS_PLUS)});
    session.mask = 16'((1 << first.local_index) | (1 << track.local_index));
    start_session(apb_regs, session);
    rom_wait_reads(gidx, track.geo.depth / 2, "abort");
    apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << track.ctrl));
    wait_done(apb_regs, 8'(1 << track.ctrl), 100000, 200);
    check_results(apb_regs, session);
    check_fifo(apb_regs, track.ctrl);
    tb_check(track.result.verdict == VERDICT_ABORTED && track.result.error == ERR_ABORTED,
             $sformatf("abort: RESULT %s error %s", track.result.verdict.name(),
                       track.result.error.name()));
    tb_check(!track.rom_compared, "abort: the cut pass was compared");
    rom_check_sig(first.ctrl, first.local_index, 1'b0, '0, first.rom_good, "abort");

    // Quiesce timeout: PAUSE, then ABORT_COLLAR, and the session goes on
    // with the next collar. The deepest ROM that has a collar after it is
    // used, so the timeout is written well inside its pass.
    track = null;
    for (int g = 0; g < N; g++) begin
      if (sb.collars[g].rom && sb.collars[g].local_index + 1 < PER_CTRL &&
          (track == null || sb.collars[g].geo.depth > track.geo.depth)) track = sb.collars[g];
    end
    if (track == null) begin
      tb_fail("no ROM collar with a collar after it");
      return;
    end
    next         = sb.collars[track.gidx + 1];
    session      = one_collar(track.ctrl, track.local_index, '{make_pair(ALG_MATS_PLUS)});
    session.mask = 16'(3 << track.local_index);
    start_session(apb_regs, session);
    rom_wait_granted(track.gidx, "quiesce timeout");
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'd64);
    rom_wait_reads(track.gidx, track.geo.depth / 2, "quiesce timeout");
    client_drop_back[track.gidx] = 0;
    client_drop_ack[track.gidx]  = 1'b1;
    rom_wait_result(track.gidx, "quiesce timeout");
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'(QUIESCE_TIMEOUT_RESET));
    wait_done(apb_regs, 8'(1 << track.ctrl), 400000, 500);
    check_results(apb_regs, session);
    check_fifo(apb_regs, track.ctrl);
    tb_check(track.result.verdict == VERDICT_ABORTED && track.result.error == ERR_QUIESCE_TIMEOUT,
             $sformatf("quiesce timeout: RESULT %s error %s", track.result.verdict.name(),
                       track.result.error.name()));
    tb_check(track.rom_held, "quiesce timeout: no PAUSE before the ABORT_COLLAR");
    tb_check(!track.rom_compared, "quiesce timeout: the cut pass was compared");
    tb_check(next.result_seen, "quiesce timeout: the next collar did not run");
    if (next.rom) rom_check_sig(next.ctrl, next.local_index, 1'b0, '0, next.rom_good, "quiesce timeout");
    else rom_check_last_clear(track.ctrl, "quiesce timeout");
    apb_regs.read(hub(HUB_WEIGHT_SUM), data);
    tb_check(data == 0, $sformatf("WEIGHT_SUM %0d after the runs", data));
  endtask
endclass

// DIAG_STOP of 1 reached by the record of a failing ROM, resumed with the
// restart enable set
class test_rom_diag_stop extends tb_env;
  virtual task body();
    session_cfg  session;
    collar_track first;
    collar_track second;
    logic [31:0] data;
    first  = sb.collars[rom_collar(0)];
    second = sb.collars[rom_collar(1)];
    tb_check(first.ctrl == second.ctrl, "the first two ROM collars are not on one controller");
    apb_regs.lock(8'(1 << first.ctrl));
    first.mem.flip_cell(1, 2);
    session      = one_collar(first.ctrl, first.local_index, '{make_pair(ALG_MARCH_CM)});
    session.mask = 16'((1 << first.local_index) | (1 << second.local_index));
    configure(apb_regs, session);
    sb.expect_session(session);
    apb_regs.write(ctrl_reg(first.ctrl, CTRL_DIAG_STOP), 32'd1);
    apb_regs.write(hub(HUB_RUN_START), 32'(1 << first.ctrl));

    // Stopped after the compare, the collar still owned
    diag_wait_state(apb_regs, first.ctrl, 2'd2, 4000);
    tb_check(first.rom_compared && first.rom_reads == 2 * first.geo.depth,
             $sformatf("stopped after %0d of %0d reads", first.rom_reads, 2 * first.geo.depth));
    tb_check(!first.result_seen, "RESULT sent while the controller is stopped");
    tb_check(vif.owned[first.gidx] === 1'b1, "the ROM is not owned while the controller is stopped");
    apb_regs.read_check(ctrl_reg(first.ctrl, CTRL_FAIL_COUNT), 32'd1, "FAIL_COUNT at the stop");
    apb_regs.read_check(ctrl_reg(first.ctrl, CTRL_RESUME_POINT), 32'h0000_0010, "RESUME_POINT at the stop");
    apb_regs.read_check(ctrl_reg(first.ctrl, CTRL_RESUME_ADDR), 32'h0, "RESUME_ADDR at the stop");
    check_sig_last(apb_regs, first.ctrl);
    wait_cycles(100);
    tb_check(!first.result_seen && first.rom_reads == 2 * first.geo.depth,
             "reads or a RESULT while stopped");

    // A resume with the restart enable set is a plain resume
    apb_regs.write(ctrl_reg(first.ctrl, CTRL_DIAG_CTRL), 32'h0000_0101);
    wait_done(apb_regs, 8'(1 << first.ctrl), 100000, 200);
    apb_regs.write(ctrl_reg(first.ctrl, CTRL_DIAG_CTRL), 32'h0);
    apb_regs.write(ctrl_reg(first.ctrl, CTRL_DIAG_STOP), 32'h0);
    check_results(apb_regs, session);
    check_fifo(apb_regs, first.ctrl);
    tb_check(first.result.verdict == VERDICT_FAIL && !first.result.diagnostic,
             $sformatf("stopped ROM: verdict %s diagnostic %b", first.result.verdict.name(),
                       first.result.diagnostic));
    tb_check(second.result.verdict == VERDICT_PASS, $sformatf("next ROM: verdict %s",
                                                              second.result.verdict.name()));
    apb_regs.read(ctrl_reg(first.ctrl, CTRL_STATUS), data);
    tb_check(data[1:0] == 2'd3, $sformatf("STATUS %h after the resumed session", data));
  endtask
endclass

// ============================================================================
// Functional port and cycle count
// ============================================================================

// Functional clients read every ROM before, during and after runs, and try
// writes and port b requests, which are never granted
class test_rom_client extends tb_env;
  virtual task body();
    session_cfg sessions [$];
    session_cfg session;
    word_t       data;
    int unsigned addr;
    apb_regs.lock(8'(rom_ctrl_mask()));
    for (int g = 0; g < N; g++) client_traffic[g] = 1'b1;
    wait_cycles(300);
    for (int c = 0; c < NUM_CTRL; c++) begin
      session       = new(c);
      session.mask  = '0;
      session.pairs = '{make_pair(ALG_MATS_PLUS)};
      for (int k = 0; k < PER_CTRL; k++) begin
        if (sb.collars[sb.gidx_of(c, k)].rom && sb.collars[sb.gidx_of(c, k)].geo.depth <= 2048) begin
          session.mask[k] = 1'b1;
        end
      end
      if (session.mask != 0) sessions.push_back(session);
    end
    run_sessions(apb_regs, sessions, 200000);
    foreach (sessions[s]) begin
      check_results(apb_regs, sessions[s]);
      check_fifo(apb_regs, sessions[s].ctrl);
    end
    wait_cycles(300);
    foreach (client_traffic[g]) client_traffic[g] = 1'b0;
    wait_cycles(10);

    // One read of the first and last word of each ROM
    for (int g = 0; g < N; g++) begin
      if (!sb.collars[g].rom) continue;
      for (int i = 0; i < 2; i++) begin
        addr = i == 0 ? 0 : sb.collars[g].geo.depth - 1;
        client_access(g, 1'b0, addr, '0, data);
        tb_check(data == sb.collars[g].rom_image[addr],
                 $sformatf("collar %0d word %0d read %h, the image holds %h", g, addr, data,
                           sb.collars[g].rom_image[addr]));
      end
      $display("INFO: collar %0d: %0d functional ROM reads checked, %0d writes and port b requests refused",
               g, client_rom_reads[g], client_rom_refused[g]);
      tb_check(client_rom_reads[g] > 2 && client_rom_refused[g] > 0,
               $sformatf("collar %0d: %0d ROM reads checked and %0d refusals", g, client_rom_reads[g],
                         client_rom_refused[g]));
    end
  endtask
endclass

// The 16,384-word ROM at RL 2: 2n reads in 2n cycles, and GRANT to RESULT
// within 2n + 32 cycles
class test_rom_cycles_16k extends tb_env;
  virtual task body();
    session_cfg  session;
    collar_track track;
    longint      measured;
    longint      span;
    int unsigned n;
    track = null;
    for (int g = 0; g < N; g++) begin
      if (sb.collars[g].rom && sb.collars[g].geo.depth == 16384 && sb.collars[g].geo.latency == 2)
        track = sb.collars[g];
    end
    if (track == null) begin
      tb_fail("the build has no ROM of 16,384 words at RL 2");
      return;
    end
    n = track.geo.depth;
    apb_regs.lock(8'(1 << track.ctrl));
    session = one_collar(track.ctrl, track.local_index, '{make_pair(ALG_MARCH_SS)});
    run_and_check(apb_regs, session, 200000);
    measured = result_cycle[track.gidx] - grant_cycle[track.gidx];
    span     = track.last_op_cycle - track.first_op_cycle + 1;
    $display("MEASURE: ROM n=%0d grant to result %0d cycles, budget 2n+32 = %0d, %0d reads in %0d cycles",
             n, measured, 2 * n + 32, track.rom_reads, span);
    tb_check(track.rom_reads == 2 * n && span == 2 * n && track.rom_gaps == 0,
             $sformatf("%0d reads in %0d cycles with %0d idle, expected %0d in as many", track.rom_reads,
                       span, track.rom_gaps, 2 * n));
    tb_check(measured <= 2 * n + 32, $sformatf("ROM pass took %0d cycles, over 2n + 32", measured));
    tb_check(track.result.verdict == VERDICT_PASS, $sformatf("verdict %s", track.result.verdict.name()));
  endtask
endclass

// ============================================================================
// Repair chain and fuses
// ============================================================================

// Records of RAM collars load past the ROM collars, a record copy naming a
// ROM counts as damaged, and every held bit follows the readbacks
class test_rom_fuse extends tb_env;
  virtual task body();
    fuse_model   model;
    otp_copy_t   copy_a;
    otp_copy_t   copy_b;
    logic [31:0] image [];
    int unsigned rams  [$];
    int unsigned rom;
    session_cfg  session;
    rom = rom_collar(0);
    for (int g = 0; g < N; g++) if (CFG.collar[g].port_type != PORT_ROM) rams.push_back(g);
    if (rams.size() < 2) begin
      tb_fail("the build has fewer than two RAM collars");
      return;
    end

    // Copy A of the second record names the ROM, so only copy B is taken
    model = new(CFG);
    otp_clear();
    copy_a = record_copy(spare_rows_entry(5), rams[0]);
    otp_put(0, copy_a, copy_a);
    copy_a = record_copy(spare_rows_entry(2), rom);
    copy_b = record_copy(spare_col_entry(0), rams[rams.size()-1]);
    otp_put(1, copy_a, copy_b);
    otp_image(image);
    model.load(image);
    tb_check(!model.fuse_error && model.warnings == 1 && count_used(model) == 2,
             "fuse model: a copy naming a ROM is not taken as damaged");
    power_up_load(1'b0);
    check_fuse_load(apb_regs, model, "load past the ROM collars");
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "load past the ROM collars");
    fuse_command(FUSE_CMD_READBACK, "readback");
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "readback");

    // A broken link clears every held bit, the ROM's too
    chain_fault(CHAIN_LINK_BROKEN);
    fuse_command(FUSE_CMD_READBACK, "readback over a broken link");
    check_chain_state(apb_regs, model, 1'b1, no_collars(), "readback over a broken link");
    chain_fault(CHAIN_INTACT);
    fuse_command(FUSE_CMD_READBACK, "readback after the repair of the link");
    // Only a reload clears the CHAIN error of FUSE_STATUS
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "readback after the repair of the link",
                      1'b1);

    // A session leaves the ROM's table entry and held bit as loaded
    apb_regs.lock(8'(1 << (rom / PER_CTRL)));
    session = one_collar(rom / PER_CTRL, rom % PER_CTRL, '{make_pair(ALG_MATS_PLUS)});
    run_and_check(apb_regs, session, 200000);
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "after a ROM session", 1'b1);
  endtask
endclass
