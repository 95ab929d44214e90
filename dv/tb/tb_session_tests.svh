// ============================================================================
// tb_session_tests.svh : March sessions, geometries and cycle counts
// ============================================================================

class test_jtag_mats extends tb_env;
  virtual task body();
    logic [31:0] idcode;
    jtag_port.read_idcode(idcode);
    tb_check(idcode == IDCODE_VALUE, $sformatf("IDCODE %h", idcode));
    test_mats(jtag_regs);
  endtask
endclass

class test_apb_mats extends tb_env;
  virtual task body();
    test_mats(apb_regs);
  endtask
endclass

class test_faults_mats extends tb_env;
  virtual task body();
    session_cfg  session;
    macro_model  mem;
    apb_regs.lock(8'h01);
    mem = sb.collars[0].mem;

    // Unrepairable: four rows and four IOs
    mem.add_fault(fault_at(FAULT_SA0, 5, 17));
    mem.add_fault(fault_at(FAULT_SA1, 100, 200));
    mem.add_fault(fault_at(FAULT_TF_UP, 37, 3));
    mem.add_fault(fault_at(FAULT_TF_DOWN, 200, 130));
    session = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)});
    run_and_check(apb_regs, session, 200000);
    tb_check(sb.fail_total(0) >= 3, $sformatf("only %0d fails predicted", sb.fail_total(0)));

    // Repairable: two cells of one row and one other row
    mem.clear_faults();
    mem.add_fault(fault_at(FAULT_SA1, 9, 40));
    mem.add_fault(fault_at(FAULT_TF_UP, 9, 41));
    mem.add_fault(fault_at(FAULT_SA0, 300, 255));
    session = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS, BG_CHECKER)});
    run_and_check(apb_regs, session, 200000);
    tb_check(sb.fail_total(0) >= 3, $sformatf("only %0d fails predicted", sb.fail_total(0)));

    // Clean rerun
    mem.clear_faults();
    session = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)});
    run_and_check(apb_regs, session, 200000);
    tb_check(sb.fail_total(0) == 0, "clean rerun predicted fails");
  endtask
endclass

class test_march_geometries extends tb_env;
  virtual task body();
    session_cfg list[$];
    pair_cfg_t  pairs[$];
    int         picks[4][$];
    bit         scramble;
    picks[0] = '{0, 5, 7, 8};
    picks[1] = '{7, 9, 11};
    picks[2] = '{0, 6, 13};
    picks[3] = '{11, 14};
    pairs = '{make_pair(ALG_MATS_PLUS, BG_SOLID),
              make_pair(ALG_MARCH_CM, BG_CHECKER, 1'b1),
              make_pair(ALG_MARCH_SS, BG_INTRA, 1'b0, 1'b1, 3),
              make_pair(ALG_MARCH_CM, BG_COL_STRIPE, 1'b0, 1'b0)};
    apb_regs.lock(8'h0F);
    for (int c = 0; c < 4; c++) begin
      session_cfg session;
      session          = new(c);
      session.mask     = '0;
      for (int i = 0; i < picks[c].size(); i++) session.mask[picks[c][i]] = 1'b1;
      session.pairs    = pairs;
      session.scramble = (c != 2);
      list.push_back(session);
    end
    run_sessions(apb_regs, list, 3000000);
    foreach (list[i]) begin
      check_results(apb_regs, list[i]);
      check_fifo(apb_regs, list[i].ctrl);
    end
  endtask
endclass

class test_cycles_16k extends tb_env;
  virtual task body();
    session_cfg  session;
    longint      measured;
    int unsigned n;
    int unsigned gidx;
    gidx = sb.gidx_of(1, 0);
    n    = int'(CFG.collar[gidx].depth);
    apb_regs.lock(8'h02);
    session = one_collar(1, 0, '{make_pair(ALG_MARCH_CM)});
    run_and_check(apb_regs, session, 400000);
    measured = result_cycle[gidx] - grant_cycle[gidx];
    $display("MEASURE: March C- n=%0d grant to result %0d cycles, budget 10n+32 = %0d, idle %0d",
             n, measured, 10 * n + 32, sb.collars[gidx].idle_cycles);
    tb_check(measured <= 10 * n + 32, "March C- over 10n + 32 cycles");
    session = one_collar(1, 0, '{make_pair(ALG_MARCH_SS)});
    run_and_check(apb_regs, session, 800000);
    measured = result_cycle[gidx] - grant_cycle[gidx];
    $display("MEASURE: March SS n=%0d grant to result %0d cycles, budget 22n+32 = %0d, idle %0d",
             n, measured, 22 * n + 32, sb.collars[gidx].idle_cycles);
    tb_check(measured <= 22 * n + 32, "March SS over 22n + 32 cycles");
  endtask
endclass

class test_last_addr_1536 extends tb_env;
  virtual task body();
    session_cfg    session;
    macro_geometry geo;
    int unsigned   last_row;
    int unsigned   last_position;
    int unsigned   last_addr;
    bit            found;
    geo           = sb.collars[0].geo;
    last_row      = (geo.depth - 1) % geo.rows;
    last_position = (geo.depth - 1) / geo.rows;
    last_addr     = geo.logical_row(last_row, 1'b1) * geo.mux + last_position;
    apb_regs.lock(8'h01);

    // A stuck cell at the last sweep index names it in the fail record
    sb.collars[0].mem.add_fault(fault_at(FAULT_SA1, last_row,
                                         geo.physical_column(5, last_position, 1'b1)));
    session = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS), make_pair(ALG_MARCH_CM, BG_CHECKER)});
    run_and_check(apb_regs, session, 300000);
    found = 1'b0;
    foreach (sb.collars[0].turn_from[i]) begin
      if (sb.collars[0].turn_from[i] == last_addr && sb.collars[0].turn_to[i] == last_addr) found = 1'b1;
    end
    tb_check(found, $sformatf("no direction change at the last address %0d", last_addr));
    tb_check(sb.fail_total(0) > 0, "stuck cell at the last address not seen by the model");
    for (int i = 0; i < sb.ctrl_fails[0].size(); i++) begin
      tb_check(sb.ctrl_fails[0][i].row == last_row && sb.ctrl_fails[0][i].position == last_position,
               "predicted fail away from the last address");
    end
    sb.collars[0].mem.clear_faults();

    // Column-fast, scramble off
    session = one_collar(0, 0, '{make_pair(ALG_MARCH_SS, BG_ROW_STRIPE, 1'b1)}, 1'b0);
    run_and_check(apb_regs, session, 300000);
  endtask
endclass

class test_overflow extends tb_env;
  virtual task body();
    session_cfg    session;
    macro_geometry geo;
    int unsigned   gidx;
    gidx = sb.gidx_of(0, 2);
    geo  = sb.collars[gidx].geo;
    apb_regs.lock(8'h01);

    // 40 stuck cells in 40 words: one fail each under MATS+
    for (int i = 0; i < 40; i++) begin
      sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA0, i % geo.rows, (i * 7) % (geo.width * geo.mux)));
    end
    session = one_collar(0, 2, '{make_pair(ALG_MATS_PLUS)});
    run_and_check(apb_regs, session, 200000);
    tb_check(sb.fail_total(0) > FIFO_DEPTH, $sformatf("only %0d fails predicted", sb.fail_total(0)));

    // A stuck IO: one fail per word and per read
    sb.collars[gidx].mem.clear_faults();
    for (int r = 0; r < int'(geo.rows); r++) begin
      for (int c = 0; c < int'(geo.mux); c++) begin
        sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA1, r, 3 * geo.mux + c));
      end
    end
    session = one_collar(0, 2, '{make_pair(ALG_MARCH_CM)});
    run_and_check(apb_regs, session, 300000);
    tb_check(sb.fail_total(0) == 3 * geo.depth, $sformatf("%0d fails predicted for a stuck IO",
                                                          sb.fail_total(0)));
    sb.collars[gidx].mem.clear_faults();
  endtask
endclass

// Repairable and unrepairable maps against the exhaustive allocator
class test_bira_mats extends tb_env;
  virtual task body();
    macro_model mem;
    expect_bira = 1'b1;
    apb_regs.lock(8'h01);
    mem = sb.collars[0].mem;
    mem.add_fault(fault_at(FAULT_SA1, 9, 40));
    mem.add_fault(fault_at(FAULT_SA0, 9, 77));
    mem.add_fault(fault_at(FAULT_SA0, 300, 255));
    run_and_check(apb_regs, one_collar(0, 0, '{make_pair(ALG_MARCH_CM)}), 200000);
    mem.clear_faults();
    for (int r = 0; r < 3; r++) mem.add_fault(fault_at(FAULT_SA1, 20 + 50 * r, 8 + 9 * r));
    mem.add_fault(fault_at(FAULT_SA1, 7, 100));
    run_and_check(apb_regs, one_collar(0, 0, '{make_pair(ALG_MARCH_CM)}), 200000);
    mem.clear_faults();
    run_and_check(apb_regs, one_collar(0, 0, '{make_pair(ALG_MARCH_CM)}), 200000);
  endtask
endclass

// ============================================================================
// User programs
// ============================================================================

class test_user_programs extends tb_env;
  virtual task body();
    session_cfg session;
    word_list_t prog;
    word_list_t mats_listing;
    macro_model mem;
    apb_regs.lock(8'h0C);

    // Loader rejections, first on words still at their reset value
    prog = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0})};
    commit_case(apb_regs, 3, prog, 3, REJECT_WORD, "reset-value word below PROG_LEN");
    expect_illegal_program(apb_regs, 3, "session on a REJECTED prog");
    commit_case(apb_regs, 3, prog, 0, REJECT_LENGTH, "PROG_LEN 0");
    prog = '{march_word(DIR_UP, '{OP_R0, OP_W1}), march_word(DIR_DOWN, '{OP_R1})};
    commit_case(apb_regs, 3, prog, 2, REJECT_FIRST, "first operation a read");
    prog = '{pause_word(10), march_word(DIR_UP, '{OP_W0})};
    commit_case(apb_regs, 3, prog, 2, REJECT_FIRST, "pause first");
    prog = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R1, OP_W0})};
    commit_case(apb_regs, 3, prog, 2, REJECT_READ_VALUE, "r1 after w0");
    prog = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}, 1)};
    commit_case(apb_regs, 3, prog, 2, REJECT_READ_VALUE, "second pass reads the first pass's w1");
    prog = '{march_word(DIR_EITHER, '{OP_W1}), pause_word(100), march_word(DIR_DOWN, '{OP_R0})};
    commit_case(apb_regs, 3, prog, 3, REJECT_READ_VALUE, "read across a pause");
    prog = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                pause_word(1), march_word(DIR_DOWN, '{OP_R1})};
    commit_case(apb_regs, 3, prog, 4, REJECT_NONE, "good prog");
    apb_regs.write(ctrl_reg(3, CTRL_PROG_BASE + 12'h4), march_word(DIR_UP, '{OP_R0, OP_W1}));
    expect_program_state(apb_regs, 3, PROG_EMPTY, REJECT_NONE, "PROG written after a commit");
    expect_illegal_program(apb_regs, 3, "session on an EMPTY prog");
    apb_regs.write(ctrl_reg(3, CTRL_PROG_COMMIT), 32'h1);
    expect_program_state(apb_regs, 3, PROG_COMMITTED, REJECT_NONE, "recommit");
    apb_regs.write(ctrl_reg(3, CTRL_PROG_LEN), 32'h4);
    expect_program_state(apb_regs, 3, PROG_EMPTY, REJECT_NONE, "PROG_LEN written after a commit");

    // Words with a reserved kind, direction or bit are refused when written
    apb_regs.write(ctrl_reg(3, CTRL_PROG_BASE), 32'hC000_0000, ST_ILLEGAL);
    apb_regs.write(ctrl_reg(3, CTRL_PROG_BASE), 32'h0000_0002, ST_ILLEGAL);
    apb_regs.write(ctrl_reg(3, CTRL_PROG_BASE), march_word(DIR_EITHER, '{OP_W0}) | 32'h3000_0000,
                   ST_ILLEGAL);
    apb_regs.write(ctrl_reg(3, CTRL_PROG_BASE), march_word(DIR_EITHER, '{OP_W0}) | 32'h0001_0000,
                   ST_ILLEGAL);
    apb_regs.write(ctrl_reg(3, CTRL_PROG_BASE), pause_word(5) | 32'h0100_0000, ST_ILLEGAL);
    apb_regs.read_check(ctrl_reg(3, CTRL_PROG_BASE), march_word(DIR_EITHER, '{OP_W0}),
                        "PROG[0] after refused writes");

    // Repeats, pauses and every direction, with a fault to give records
    mem = sb.collars[sb.gidx_of(2, 9)].mem;
    mem.add_fault(fault_at(FAULT_SA1, 17, 40));
    mem.add_fault(fault_at(FAULT_TF_DOWN, 3, 101));
    session       = new(2);
    session.mask  = 16'h0262;
    session.pairs = '{make_pair(ALG_USER), make_pair(ALG_USER, BG_CHECKER, 1'b1, 1'b1),
                      make_pair(ALG_MATS_PLUS, BG_ROW_STRIPE)};
    session.user_program = '{march_word(DIR_EITHER, '{OP_W1}),
                             pause_word(37),
                             march_word(DIR_UP, '{OP_R1, OP_W0, OP_R0, OP_W1}, 1),
                             march_word(DIR_DOWN, '{OP_R1, OP_W1}, 3),
                             march_word(DIR_EITHER, '{OP_R1, OP_W0}),
                             pause_word(1),
                             march_word(DIR_DOWN, '{OP_R0, OP_R0, OP_R0}, 2),
                             march_word(DIR_UP, '{OP_R0}),
                             pause_word(20)};
    run_and_check(apb_regs, session, 600000);
    check_ops(session, "repeat and pause prog");
    mem.clear_faults();

    // Longest program: 16 elements, eight operations, deepest repeat
    prog.delete();
    prog.push_back(march_word(DIR_UP, '{OP_W0, OP_R0, OP_W1, OP_R1, OP_W0, OP_R0, OP_W1, OP_R1}));
    for (int e = 1; e < 15; e++) begin
      if (e % 5 == 0) prog.push_back(pause_word(e));
      else if (e % 2) prog.push_back(march_word(sno_dir_e'(e % 3), '{OP_R1}, e % 4));
      else prog.push_back(march_word(sno_dir_e'(e % 3), '{OP_R1, OP_W1}, e % 4));
    end
    prog.push_back(march_word(DIR_DOWN, '{OP_R1, OP_W0, OP_R0, OP_W1}, MAX_REPEAT - 1));
    session              = one_collar(2, 5, '{make_pair(ALG_USER, BG_INV_CHECKER)});
    session.user_program = prog;
    run_and_check(apb_regs, session, 400000);
    check_ops(session, "sixteen-element prog");

    // MATS+ as the reference document lists it, six operations per address
    mats_listing = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                     march_word(DIR_DOWN, '{OP_R1, OP_W0, OP_R0})};
    mem          = sb.collars[sb.gidx_of(2, 6)].mem;
    mem.add_fault(fault_at(FAULT_TF_DOWN, 9, 33));
    session              = one_collar(2, 6, '{make_pair(ALG_USER)});
    session.user_program = mats_listing;
    run_and_check(apb_regs, session, 200000);
    check_ops(session, "six-operation MATS+");
    tb_check(sb.collars[sb.gidx_of(2, 6)].ops_seen % (6 * 128) == 0,
             $sformatf("six-operation MATS+ issued %0d operations on 128 words",
                       sb.collars[sb.gidx_of(2, 6)].ops_seen));
    tb_check(sb.fail_total(2) > 0, "the 1-to-0 transition fault gave no predicted fail");
    mem.clear_faults();
  endtask
endclass

// ============================================================================
// Port interaction
// ============================================================================

class test_port_interaction extends tb_env;
  virtual task body();
    session_cfg  session;
    word_list_t  prog;
    int unsigned gidx;
    apb_regs.lock(8'h03);

    // Paired writes on 2P and DP collars, none on the single-port ones
    prog = '{march_word(DIR_EITHER, '{OP_W0}),
                march_word(DIR_UP, '{OP_R0, OP_W1}, 0, 1'b1),
                march_word(DIR_DOWN, '{OP_R1, OP_R1}, 0, 1'b1),
                march_word(DIR_DOWN, '{OP_R1, OP_W0, OP_R0, OP_W1}, 1, 1'b1),
                pause_word(12),
                march_word(DIR_EITHER, '{OP_R1, OP_W0, OP_R0}, 0, 1'b1),
                march_word(DIR_UP, '{OP_R0})};
    session              = new(1);
    session.mask         = 16'h0A50;
    session.pairs        = '{make_pair(ALG_USER), make_pair(ALG_USER, BG_CHECKER, 1'b1),
                             make_pair(ALG_USER, BG_COL_STRIPE, 1'b0, 1'b1)};
    session.user_program = prog;
    sb.collars[sb.gidx_of(1, 6)].mem.add_fault(fault_at(FAULT_SA0, 5, 70));
    run_and_check(apb_regs, session, 600000);
    check_ops(session, "interaction prog");
    for (int k = 0; k < PER_CTRL; k++) begin
      if (!session.mask[k]) continue;
      gidx = sb.gidx_of(1, k);
      $display("INFO: collar 1.%0d %s: %0d paired writes", k, CFG.collar[gidx].port_type.name(),
               sb.collars[gidx].paired_writes);
      if (CFG.collar[gidx].port_type == PORT_SP) begin
        tb_check(sb.collars[gidx].paired_writes == 0, $sformatf("collar 1.%0d: model paired a write on SP", k));
        tb_check(sb.collars[gidx].result.interact_na && sb.collars[gidx].result.verdict == VERDICT_PASS,
                 $sformatf("collar 1.%0d: SP result verdict %0d interact_na %0d", k,
                           sb.collars[gidx].result.verdict, sb.collars[gidx].result.interact_na));
      end else begin
        tb_check(sb.collars[gidx].paired_writes > 0, $sformatf("collar 1.%0d: no paired write", k));
      end
    end
    sb.collars[sb.gidx_of(1, 6)].mem.clear_faults();

    // Read, write, read to one address at read latency 3 with a read-destructive
    // cell, so any forwarding of write data would hide it
    gidx = sb.gidx_of(0, 14);
    tb_check(CFG.collar[gidx].latency == 3, "collar 0.14 is not at read latency 3");
    sb.collars[gidx].mem.add_fault(fault_at(FAULT_RDF, 13, 57));
    session = one_collar(0, 14, '{make_pair(ALG_MARCH_SS), make_pair(ALG_MARCH_SS, BG_CHECKER, 1'b1, 1'b1)});
    run_and_check(apb_regs, session, 400000);
    check_ops(session, "March SS at read latency 3");
    tb_check(sb.fail_total(0) > 0, "read-destructive cell gave no predicted fail");
    sb.collars[gidx].mem.clear_faults();
  endtask
endclass

// ============================================================================
// Intermittent cell
// ============================================================================

// Every run reads the cell at least three times, so each one sees a fail,
// and the core reset between rounds clears the repair the first round made
class test_fail_one_in_three extends tb_env;
  virtual task body();
    session_cfg    list[$];
    session_cfg    session;
    collar_track   track;
    macro_geometry geo;
    int unsigned   picks[4];
    int unsigned   runs;
    pair_cfg_t     pairs[4];
    picks = '{2, 4, 9, 12};
    pairs = '{make_pair(ALG_MARCH_CM), make_pair(ALG_MARCH_SS, BG_CHECKER),
              make_pair(ALG_MARCH_CM, BG_ROW_STRIPE, 1'b1), make_pair(ALG_MARCH_CM, BG_INV_CHECKER)};
    expect_bira = 1'b1;
    runs        = 0;
    for (int round = 0; round < 3; round++) begin
      if (round != 0) power_up(1'b0);
      apb_regs.lock(8'h0F);
      list.delete();
      for (int c = 0; c < NUM_CTRL; c++) begin
        geo = sb.collars[sb.gidx_of(c, picks[c])].geo;
        sb.collars[sb.gidx_of(c, picks[c])].mem.clear_faults();
        sb.collars[sb.gidx_of(c, picks[c])].mem.add_fault(
            fault_at(FAULT_INTERMITTENT, $urandom_range(geo.rows - 1),
                     $urandom_range(geo.width * geo.mux - 1)));
        list.push_back(one_collar(c, picks[c], '{pairs[(c + round) % 4]}));
      end
      run_sessions(apb_regs, list, 800000);
      foreach (list[i]) begin
        check_results(apb_regs, list[i]);
        check_fifo(apb_regs, list[i].ctrl);
        track = sb.collars[sb.gidx_of(list[i].ctrl, picks[list[i].ctrl])];
        runs++;
        tb_check(track.fails.size() > 0, $sformatf("collar %0d.%0d: the model saw no fail of the intermittent cell",
                                                   track.ctrl, track.local_index));
        tb_check(track.result.verdict == VERDICT_FAIL && track.result.bira == BIRA_REPAIRABLE,
                 $sformatf("collar %0d.%0d round %0d: intermittent cell gave verdict %s BIRA %s",
                           track.ctrl, track.local_index, round, track.result.verdict.name(),
                           track.result.bira.name()));
      end
    end
    $display("MEASURE: %0d runs with a cell failing one read in three", runs);
    foreach (picks[c]) sb.collars[sb.gidx_of(c, picks[c])].mem.clear_faults();
  endtask
endclass

// ============================================================================
// Test
// ============================================================================

class test_sweep extends tb_env;
  virtual task body();
    bit [3:0]    latency_tested;
    bit [3:0]    latency_built;
    int unsigned depth_range[2];
    int unsigned width_range[2];
    int unsigned tested_depth[2];
    int unsigned tested_width[2];
    int unsigned tested;
    expect_bira = 1'b1;
    foreach (sweep_tested[g]) sweep_tested[g] = 1'b0;
    foreach (sweep_shared[c]) sweep_shared[c] = 1'b0;

    // Build registers
    apb_regs.read_check(hub(HUB_CONFIG),
                        {16'h0, 2'(CFG.ring_stages), 2'(CFG.spare_cols), 3'(CFG.spare_rows),
                         5'(CFG.collars_per_ctrl), 4'(CFG.num_ctrl)}, "CONFIG of the build");
    apb_regs.lock(8'((1 << NUM_CTRL) - 1));

    sweep_random_session();
    sweep_repair_session();

    // What the sessions reached
    latency_tested = '0;
    latency_built  = '0;
    depth_range    = '{MAX_DEPTH, 0};
    width_range    = '{MAX_WIDTH, 0};
    tested_depth   = '{MAX_DEPTH, 0};
    tested_width   = '{MAX_WIDTH, 0};
    tested         = 0;
    for (int g = 0; g < N; g++) begin
      latency_built[CFG.collar[g].latency] = 1'b1;
      if (sweep_fits[g]) begin
        sweep_widen(depth_range, CFG.collar[g].depth);
        sweep_widen(width_range, CFG.collar[g].width);
      end
      if (!sweep_tested[g]) continue;
      tested++;
      sweep_widen(tested_depth, CFG.collar[g].depth);
      sweep_widen(tested_width, CFG.collar[g].width);
      latency_tested[CFG.collar[g].latency] = 1'b1;
    end
    $display("MEASURE: sweep: %0d of %0d collars tested, depth %0d to %0d, width %0d to %0d, read latencies %b of %b, %0d operations a controller and session",
             tested, N, tested_depth[0], tested_depth[1], tested_width[0], tested_width[1],
             latency_tested[3:1], latency_built[3:1], SWEEP_OPS_LIMIT);
    tb_check(latency_tested == latency_built, "a read latency of the build was never tested");
    // The repair session has its own pair list and may test a collar that the
    // random session's limit left out, so the tested range must cover the
    // fitting range, not equal it.
    tb_check(tested_depth[0] <= depth_range[0] && tested_depth[1] >= depth_range[1] &&
             tested_width[0] <= width_range[0] && tested_width[1] >= width_range[1],
             $sformatf("the sessions tested depths %0d to %0d and widths %0d to %0d of %0d to %0d and %0d to %0d",
                       tested_depth[0], tested_depth[1], tested_width[0], tested_width[1],
                       depth_range[0], depth_range[1], width_range[0], width_range[1]));
    for (int c = 0; c < NUM_CTRL; c++) begin
      tb_check(PER_CTRL == 1 || sweep_shared[c],
               $sformatf("controller %0d never tested two collars in one session", c));
    end
  endtask
endclass

// ============================================================================
// Mask stuck-at faults on SP, 2P and DP collars
// ============================================================================

class test_mask_faults extends tb_env;
  virtual task body();
    int unsigned collars [3];
    bit          write_b [3];
    int unsigned gidx;
    int unsigned bit_index;
    int unsigned fails;
    string       name;
    macro_model  mem;
    session_cfg  session;
    pair_cfg_t   pairs [$];

    // SP 2.5, 2P 1.6 and DP 2.6, where the 2P collar writes through port b
    collars = '{sb.gidx_of(2, 5), sb.gidx_of(1, 6), sb.gidx_of(2, 6)};
    foreach (collars[i]) write_b[i] = CFG.collar[collars[i]].port_type == PORT_2P;
    tb_check(CFG.collar[collars[0]].port_type == PORT_SP && CFG.collar[collars[1]].port_type == PORT_2P &&
             CFG.collar[collars[2]].port_type == PORT_DP, "mask test collars are not SP, 2P and DP");
    apb_regs.lock(8'h06);
    pairs = '{make_pair(ALG_MATS_PLUS), make_pair(ALG_BWE, BG_CHECKER)};

    // Stuck-at-1 on an even bit, then stuck-at-0 on an odd bit, of the write port
    for (int value = 1; value >= 0; value--) begin
      foreach (collars[i]) begin
        gidx      = collars[i];
        mem       = sb.collars[gidx].mem;
        bit_index = (int'(CFG.collar[gidx].width) / 2 & ~1) + (value ? 0 : 1);
        name      = $sformatf("collar %0d.%0d mask stuck-at-%0d on bit %0d of port %s",
                              sb.collars[gidx].ctrl, sb.collars[gidx].local_index, value,
                              bit_index, write_b[i] ? "b" : "a");
        mem.clear_faults();
        mem.add_mask_fault(write_b[i], bit_index, value);
        mask_run_every_record(apb_regs, one_collar(sb.collars[gidx].ctrl,
                                                   sb.collars[gidx].local_index, pairs), 2000000);
        tb_check(sb.collars[gidx].result.verdict == VERDICT_FAIL && mask_pair_fails(gidx, 1) != 0,
                 $sformatf("%s: verdict %s, %0d BWE fails in the model", name,
                           sb.collars[gidx].result.verdict.name(), mask_pair_fails(gidx, 1)));
        if (value) begin
          tb_check(mask_pair_fails(gidx, 0) == 0,
                   $sformatf("%s: %0d MATS+ fails in the model", name, mask_pair_fails(gidx, 0)));
        end
        $display("INFO: %s: %0d fails, %0d from BWE, %0d verify passes, BIRA %s", name,
                 sb.collars[gidx].fails.size(), mask_pair_fails(gidx, 1), sb.collars[gidx].passes,
                 sb.collars[gidx].result.bira.name());
      end
    end

    // Mask stuck-at-1 escapes the algorithms that enable every bit
    foreach (collars[i]) begin
      gidx      = collars[i];
      mem       = sb.collars[gidx].mem;
      bit_index = int'(CFG.collar[gidx].width) / 2 & ~1;
      mem.clear_faults();
      mem.add_mask_fault(write_b[i], bit_index, 1'b1);
      fails = mask_model_fails(gidx, make_pair(ALG_MATS_PLUS)) +
              mask_model_fails(gidx, make_pair(ALG_MARCH_CM, BG_CHECKER)) +
              mask_model_fails(gidx, make_pair(ALG_MARCH_SS, BG_INTRA, 1'b0, 1'b0, 1));
      tb_check(fails == 0, $sformatf("collar %0d: %0d model fails of mask stuck-at-1 under MATS+, March C- and March SS",
                                     gidx, fails));
      tb_check(mask_model_fails(gidx, make_pair(ALG_BWE)) != 0,
               $sformatf("collar %0d: the model misses mask stuck-at-1 under BWE", gidx));
    end
    session = one_collar(2, 5, '{make_pair(ALG_MARCH_CM, BG_CHECKER)});
    session.mask[6] = 1'b1;
    run_and_check(apb_regs, session, 400000);
    run_and_check(apb_regs, one_collar(1, 6, '{make_pair(ALG_MARCH_CM)}), 400000);
    foreach (collars[i]) begin
      tb_check(sb.collars[collars[i]].result.verdict == VERDICT_PASS && sb.collars[collars[i]].fails.size() == 0,
               $sformatf("collar %0d: March C- on mask stuck-at-1 gave %s with %0d model fails",
                         collars[i], sb.collars[collars[i]].result.verdict.name(),
                         sb.collars[collars[i]].fails.size()));
    end

    // Port b of the dual-port collar: only a BWE pair on main port B sees it
    gidx = collars[2];
    mem  = sb.collars[gidx].mem;
    mem.clear_faults();
    mem.add_mask_fault(1'b1, 3, 1'b1);
    mask_run_every_record(apb_regs, one_collar(2, 6, '{make_pair(ALG_BWE),
                                                       make_pair(ALG_BWE, BG_SOLID, 1'b0, 1'b1)}),
                          2000000);
    tb_check(mask_pair_fails(gidx, 0) == 0 && mask_pair_fails(gidx, 1) != 0,
             $sformatf("collar %0d port b mask stuck-at-1: %0d fails on port a, %0d on port b", gidx,
                       mask_pair_fails(gidx, 0), mask_pair_fails(gidx, 1)));
    foreach (sb.collars[gidx].fails[i]) begin
      if (sb.collars[gidx].fails[i].pair == 1 && !sb.collars[gidx].fails[i].port_b) begin
        tb_fail($sformatf("collar %0d: main port B fail record names port a", gidx));
        break;
      end
    end

    foreach (collars[i]) sb.collars[collars[i]].mem.clear_faults();
  endtask
endclass

// ============================================================================
// Repair with scrambling on and off
// ============================================================================

class test_scramble_both_ways extends tb_env;
  virtual task body();
    scramble_repair(0, 15, 1'b1);
    scramble_repair(0, 3, 1'b0);
  endtask
endclass
