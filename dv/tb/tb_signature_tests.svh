// ============================================================================
// tb_signature_tests.svh : SIGNATURE pairs on RAM and register-file collars
// ============================================================================

// ============================================================================
// Shared steps
// ============================================================================

class sig_env extends tb_env;

  // Table loaded through the functional port, and its entry
  task table_entry(int unsigned ctrl, int unsigned local_index, int unsigned seed,
                   output content_t words);
    int unsigned gidx;
    gidx  = sb.gidx_of(ctrl, local_index);
    words = make_table(gidx, seed);
    load_table(gidx, words);
    sig_expect_write(apb_regs, ctrl, local_index, table_signature(gidx, words), 1'b1);
  endtask

  // Results, FIFO, SIG registers and the model's own findings after DONE
  task sig_checks(session_cfg sessions[$], string what);
    logic [31:0] data;
    logic [7:0]  mask;
    mask = ctrl_mask(sessions);
    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check((data[7:0] & mask) == 0 && (data[15:8] & mask) == mask && (data[23:16] & mask) == 0,
             $sformatf("%s: RUN_STATUS %h after the run of %h", what, data, mask));
    foreach (sessions[s]) begin
      check_results(apb_regs, sessions[s]);
      check_fifo(apb_regs, sessions[s].ctrl);
      check_sig_last_regs(apb_regs, sessions[s].ctrl, what);
    end
    check_sig_grants(sessions, what);
  endtask
endclass

// ============================================================================
// Tables on two collars of one controller, in the field
// ============================================================================

// Collars 2.5 and 2.14 hold different tables with their own entries, and
// the entry of 2.6 is not valid, so its SIGNATURE pair is not applicable
class test_sig_tables extends sig_env;
  virtual task body();
    session_cfg   session;
    content_t     first;
    content_t     second;
    saved_words_t kept [3];
    int unsigned  picks [3];
    apb_regs.lock(8'h04);
    table_entry(2, 5, 11, first);
    table_entry(2, 14, 23, second);
    sig_expect_write(apb_regs, 2, 6, '0, 1'b0);
    tb_check(table_signature(sb.gidx_of(2, 5), first) != table_signature(sb.gidx_of(2, 14), second),
             "the two tables have the same signature");
    sig_expect_check(apb_regs, 2, 5, "table of collar 2.5");
    sig_expect_check(apb_regs, 2, 14, "table of collar 2.14");
    sig_expect_check(apb_regs, 2, 6, "entry of collar 2.6");

    picks = '{sb.gidx_of(2, 5), sb.gidx_of(2, 6), sb.gidx_of(2, 14)};
    foreach (picks[i]) save_words(picks[i], kept[i]);
    session = transparent_session(2, '{5, 6, 14}, '{signature_pair()});
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    sig_run('{session}, 1'b1, 40000, "in-field run of two tables");
    sig_checks('{session}, "in-field run of two tables");
    expect_clean('{session});
    foreach (picks[i]) compare_words(picks[i], kept[i], "in-field run of two tables");

    tb_check(sb.collars[picks[0]].tp.pair_done[0] && sb.collars[picks[2]].tp.pair_done[0] &&
             !sb.collars[picks[1]].tp.pair_done[0] && sb.collars[picks[1]].tp.pair_na &&
             !sb.collars[picks[0]].tp.pair_na && !sb.collars[picks[2]].tp.pair_na,
             "the model did not compare 2.5 and 2.14 and skip 2.6");
    tb_check(sig_last_valid[2] && sig_last_collar[2] == 14 && !sig_last_mismatch[2],
             "the model's last signature is not the intact table of 2.14");
    check_transp_fail(1'b0, "in-field run of two tables");
  endtask
endclass

// ============================================================================
// March C- and SIGNATURE in one transparent session
// ============================================================================

// Four collars, each with a table of its own. The third pair reads port b,
// which the single-port collars lack.
class test_sig_transparent extends sig_env;
  virtual task body();
    session_cfg  session;
    content_t    words;
    int unsigned locals [4];
    apb_regs.lock(8'h04);
    locals = '{5, 6, 11, 14};
    tb_check(CFG.collar[sb.gidx_of(2, 6)].port_type == PORT_DP, "collar 2.6 is not dual-port");
    foreach (locals[i]) table_entry(2, locals[i], 100 + locals[i], words);
    session = transparent_session(2, '{5, 6, 11, 14},
                                  '{make_pair(ALG_MARCH_CM), signature_pair(),
                                    signature_pair(1'b1)});
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    sig_run('{session}, 1'b0, 120000, "March C- and SIGNATURE");
    sig_checks('{session}, "March C- and SIGNATURE");
    expect_clean('{session});
    tb_check(sb.collars[sb.gidx_of(2, 6)].tp.pair_done[2] &&
             !sb.collars[sb.gidx_of(2, 6)].tp.pair_na,
             "the port b SIGNATURE pair did not run on dual-port collar 2.6");
    tb_check(sb.collars[sb.gidx_of(2, 11)].tp.pair_na && sb.collars[sb.gidx_of(2, 11)].tp.pair_done[1],
             "collar 2.11 did not run pair 1 and skip pair 2");
    check_transp_fail(1'b0, "March C- and SIGNATURE");
  endtask
endclass

// ============================================================================
// SIGNATURE in a session that is not transparent
// ============================================================================

class test_sig_normal_refused extends sig_env;
  virtual task body();
    session_cfg session;
    apb_regs.lock(8'h02);
    signature_refusal(1, '{pair_word(make_pair(ALG_MATS_PLUS)), pair_word(signature_pair())}, 2,
                      1'b0, "MATS+ and SIGNATURE");
    signature_refusal(1, '{pair_word(make_pair(ALG_BWE)), pair_word(make_pair(ALG_USER)),
                           pair_word(signature_pair(1'b1))}, 3, 1'b0,
                      "BWE, an empty user program and SIGNATURE");
    signature_refusal(1, '{pair_word(signature_pair())}, 1, 1'b1, "in-field SIGNATURE");

    // A SIGNATURE word at or above PAIR_COUNT is not part of the session
    apb_regs.write(ctrl_reg(1, CTRL_PAIR_BASE + 12'h4), pair_word(signature_pair()));
    session = one_collar(1, 11, '{make_pair(ALG_MATS_PLUS)});
    run_and_check(apb_regs, session, 40000);
    apb_regs.read_check(ctrl_reg(1, CTRL_STATUS), 32'h0, "STATUS after a session with SIGNATURE past PAIR_COUNT",
                        32'h00E0_0F00);
  endtask
endclass

// ============================================================================
// Pair word fields
// ============================================================================

class test_sig_pair_word extends sig_env;
  virtual task body();
    logic [31:0] kept_word;
    logic [31:0] word;
    logic [31:0] bad [$];
    session_cfg  session;
    content_t    words;
    apb_regs.lock(8'h04);
    jtag_regs.lock(8'h08);
    kept_word = pair_word(make_pair(ALG_MARCH_CM, BG_INTRA, 1'b1, 1'b0, 3));
    apb_regs.write(ctrl_reg(2, CTRL_PAIR_BASE + 12'h8), kept_word);
    jtag_regs.write(ctrl_reg(3, CTRL_PAIR_BASE + 12'h8), kept_word);

    // Background, intra-word pattern or order nonzero
    bad = '{pair_word(make_pair(ALG_SIGNATURE, BG_CHECKER)),
            pair_word(make_pair(ALG_SIGNATURE, BG_INTRA, 1'b0, 1'b0, 4)),
            pair_word(make_pair(ALG_SIGNATURE, BG_SOLID, 1'b0, 1'b0, 4)),
            pair_word(make_pair(ALG_SIGNATURE, BG_SOLID, 1'b1)),
            pair_word(make_pair(ALG_SIGNATURE, BG_COL_STRIPE, 1'b1, 1'b1, 1))};
    foreach (bad[i]) begin
      apb_regs.write(ctrl_reg(2, CTRL_PAIR_BASE + 12'h8), bad[i], ST_ILLEGAL);
      apb_regs.read_check(ctrl_reg(2, CTRL_PAIR_BASE + 12'h8), kept_word,
                          $sformatf("PAIR[2] after the SIGNATURE word %h", bad[i]));
      jtag_regs.write(ctrl_reg(3, CTRL_PAIR_BASE + 12'h8), bad[i], ST_ILLEGAL);
      jtag_regs.read_check(ctrl_reg(3, CTRL_PAIR_BASE + 12'h8), kept_word,
                           $sformatf("PAIR[2] of controller 3 after the SIGNATURE word %h", bad[i]));
    end

    // The same words with those fields zero
    for (int i = 0; i < 2; i++) begin
      word = pair_word(signature_pair(i[0]));
      apb_regs.write(ctrl_reg(2, CTRL_PAIR_BASE + 12'h8), word);
      apb_regs.read_check(ctrl_reg(2, CTRL_PAIR_BASE + 12'h8), word, "PAIR[2] after a SIGNATURE word");
      jtag_regs.write(ctrl_reg(3, CTRL_PAIR_BASE + 12'h8), word);
      jtag_regs.read_check(ctrl_reg(3, CTRL_PAIR_BASE + 12'h8), word,
                           "PAIR[2] of controller 3 after a SIGNATURE word");
    end

    // and a session that runs it
    table_entry(2, 5, 7, words);
    session = one_transparent(2, 5, '{signature_pair()});
    sig_run('{session}, 1'b0, 20000, "SIGNATURE word with zero fields");
    sig_checks('{session}, "SIGNATURE word with zero fields");
    expect_clean('{session});
  endtask
endclass

// ============================================================================
// SIG_EXPECT register rules
// ============================================================================

class test_sig_expect_regs extends sig_env;
  virtual task body();
    session_cfg  session;
    session_cfg  busy_session;
    session_cfg  stop_session;
    content_t    words;
    sig_t        signature;
    sig_t        wrong;
    logic [31:0] data;
    int unsigned gidx;
    int unsigned outside [4];
    int unsigned entries [2];
    jtag_regs.lock(8'h02);
    gidx = sb.gidx_of(1, 11);

    // Valid resets to 0
    for (int k = 0; k < PER_CTRL; k++) begin
      jtag_regs.read_check(reg_layer::sig_expect_addr(1, k, SIG_EXPECT_VALID_WORD), 32'h0,
                           $sformatf("SIG_EXPECT[%0d] valid after reset", k));
    end

    // Entries at and above collars_per_ctrl, words 6 and 7
    outside = '{0, SIG_EXPECT_VALID_WORD, 6, 7};
    foreach (outside[i]) begin
      jtag_regs.read(reg_layer::sig_expect_addr(1, PER_CTRL, outside[i]), data, ST_DECODE);
      jtag_regs.write(reg_layer::sig_expect_addr(1, PER_CTRL, outside[i]), 32'h1, ST_DECODE);
    end
    entries = '{0, PER_CTRL - 1};
    foreach (entries[i]) begin
      for (int word = 6; word < 8; word++) begin
        jtag_regs.read(reg_layer::sig_expect_addr(1, entries[i], word), data, ST_DECODE);
        jtag_regs.write(reg_layer::sig_expect_addr(1, entries[i], word), 32'h0, ST_DECODE);
      end
    end

    // Signature words and valid are written separately
    words     = make_table(gidx, 5);
    signature = table_signature(gidx, words);
    wrong     = signature ^ (sig_t'(1) << (sb.misr_w - 1));
    sig_expect_write(jtag_regs, 1, 11, wrong, 1'b0);
    sig_expect_check(jtag_regs, 1, 11, "entry 11 written with valid clear");
    jtag_regs.write(reg_layer::sig_expect_addr(1, 11, SIG_EXPECT_VALID_WORD), 32'h1);
    sig_valid[gidx] = 1'b1;
    sig_expect_check(jtag_regs, 1, 11, "entry 11 after a write of valid alone");
    jtag_regs.write(reg_layer::sig_expect_addr(1, 11, 0), wrong[31:0] ^ 32'h5);
    sig_table[gidx][31:0] = wrong[31:0] ^ 32'h5;
    sig_expect_check(jtag_regs, 1, 11, "entry 11 after a write of word 0 alone");

    // Bits at and above M, and bits of word 5 other than valid
    for (int b = sb.misr_w; b < 32 * SIG_WORDS; b += 5) begin
      jtag_regs.write(reg_layer::sig_expect_addr(1, 11, b / 32), 32'(1) << (b % 32), ST_ILLEGAL);
    end
    jtag_regs.write(reg_layer::sig_expect_addr(1, 11, SIG_EXPECT_VALID_WORD), 32'h3, ST_ILLEGAL);
    jtag_regs.write(reg_layer::sig_expect_addr(1, 11, SIG_EXPECT_VALID_WORD), 32'h8000_0000, ST_ILLEGAL);
    jtag_regs.write(reg_layer::sig_expect_addr(1, 11, SIG_EXPECT_VALID_WORD), 32'h2, ST_ILLEGAL);
    sig_expect_check(jtag_regs, 1, 11, "entry 11 after ILLEGAL writes");

    // BUSY from START to DONE of a session on another collar
    busy_session = one_collar(1, 5, '{make_pair(ALG_MATS_PLUS)});
    configure(jtag_regs, busy_session);
    sb.expect_session(busy_session);
    mark_dones();
    jtag_regs.write(hub(HUB_RUN_START), 32'h2);
    sig_expect_write(jtag_regs, 1, 11, signature, 1'b1, ST_BUSY);
    sig_expect_write(jtag_regs, 1, 0, signature, 1'b1, ST_BUSY);
    jtag_regs.read(ctrl_reg(1, CTRL_STATUS), data);
    tb_check(data[1:0] == 2'd1, $sformatf("controller 1 state %0d after the BUSY writes, the run was too short",
                                          data[1:0]));
    sig_expect_check(jtag_regs, 1, 11, "entry 11 after BUSY writes");
    wait_dones(8'h02, 400000, "session of collar 1.5");
    check_results(jtag_regs, busy_session);

    // BUSY while STOPPED on the first fail of a stuck cell of collar 1.8
    sb.collars[sb.gidx_of(1, 8)].mem.add_fault(fault_at(FAULT_SA1, 3, 40));
    stop_session = one_collar(1, 8, '{make_pair(ALG_MATS_PLUS)});
    configure(jtag_regs, stop_session);
    sb.expect_session(stop_session);
    jtag_regs.write(ctrl_reg(1, CTRL_DIAG_STOP), 32'd1);
    mark_dones();
    jtag_regs.write(hub(HUB_RUN_START), 32'h2);
    diag_wait_state(jtag_regs, 1, 2'd2, 40);
    sig_expect_write(jtag_regs, 1, 11, signature, 1'b1, ST_BUSY);
    sig_expect_check(jtag_regs, 1, 11, "entry 11 after writes while STOPPED");
    sb.stop_gap(sb.gidx_of(1, 8));
    jtag_regs.write(ctrl_reg(1, CTRL_DIAG_CTRL), DIAG_RESUME);
    wait_dones(8'h02, 40000, "stopped session of collar 1.8");
    jtag_regs.write(ctrl_reg(1, CTRL_DIAG_STOP), 32'd0);
    tb_check(sb.collars[sb.gidx_of(1, 8)].result_seen &&
             sb.collars[sb.gidx_of(1, 8)].result.verdict == VERDICT_FAIL,
             "collar 1.8 with a stuck cell did not end FAIL after the resume");
    jtag_regs.lock(8'h00, 8'h02);
    apb_regs.lock(8'h02);

    // An executed write is used by the next session: first the wrong entry,
    // then the table's own
    load_table(gidx, words);
    session = one_transparent(1, 11, '{signature_pair()});
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    sig_run('{session}, 1'b0, 20000, "entry 11 wrong");
    sig_checks('{session}, "entry 11 wrong");
    tb_check(sb.collars[gidx].result.verdict == VERDICT_FAIL,
             $sformatf("entry 11 wrong: verdict %s", sb.collars[gidx].result.verdict.name()));
    check_transp_fail(1'b1, "entry 11 wrong");
    sig_expect_write(apb_regs, 1, 11, signature, 1'b1);
    sig_run('{session}, 1'b0, 20000, "entry 11 right");
    sig_checks('{session}, "entry 11 right");
    expect_clean('{session});
    check_transp_fail(1'b0, "entry 11 right");

    // A core reset clears valid
    reset_all();
    jtag_regs.read_check(reg_layer::sig_expect_addr(1, 11, SIG_EXPECT_VALID_WORD), 32'h0,
                         "SIG_EXPECT[11] valid after a core reset");
    tb_check(!sig_valid[gidx], "the model kept valid across a core reset");
  endtask
endclass

// ============================================================================
// Register-file table loaded by its client
// ============================================================================

class test_sig_regfile extends sig_env;
  virtual task body();
    session_cfg   session;
    session_cfg   long_session;
    content_t     words;
    content_t     corrupted;
    saved_words_t kept;
    sig_t         seen;
    logic [31:0]  data;
    word_t        rdata;
    int unsigned  gidx;
    int unsigned  long_gidx;
    int unsigned  address;
    longint       limit;
    apb_regs.lock(8'h04);
    gidx = sb.gidx_of(2, 5);

    // Intact
    table_entry(2, 5, 31, words);
    foreach (words[a]) begin
      client_access(gidx, 1'b0, a, '0, rdata);
      tb_check((rdata & sb.collars[gidx].geo.width_mask) == words[a],
               $sformatf("client read %h from word %0d of its table, wrote %h", rdata, a, words[a]));
    end
    session = one_transparent(2, 5, '{signature_pair()});
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    sig_run('{session}, 1'b1, 20000, "intact table");
    sig_checks('{session}, "intact table");
    expect_clean('{session});
    tb_check(sb.collars[gidx].result.verdict == VERDICT_PASS,
             $sformatf("intact table: verdict %s", sb.collars[gidx].result.verdict.name()));
    check_transp_fail(1'b0, "intact table");

    // One word changed by the client
    address             = 37;
    corrupted           = new[words.size()](words);
    corrupted[address] ^= word_t'(16'h0410);
    client_access(gidx, 1'b1, address, corrupted[address], rdata);
    save_words(gidx, kept);
    sig_run('{session}, 1'b1, 20000, "corrupted table");
    sig_checks('{session}, "corrupted table");
    compare_words(gidx, kept, "corrupted table");
    tb_check(sb.collars[gidx].result.verdict == VERDICT_FAIL && sb.fail_total(2) == 1,
             $sformatf("corrupted table: verdict %s with %0d records in the model",
                       sb.collars[gidx].result.verdict.name(), sb.fail_total(2)));
    tb_check(sb.sig_first[2].valid && sb.sig_first[2].predicted == table_signature(gidx, words) &&
             sb.sig_first[2].seen == table_signature(gidx, corrupted),
             "corrupted table: the model's signatures are not those of the loaded and the corrupted table");
    apb_regs.read_sig_last(2, data, seen);
    tb_check(data == 32'h0000_0053 && seen == table_signature(gidx, corrupted),
             $sformatf("corrupted table: SIG_LAST_INFO %h SIG_LAST %h, expected 00000053 and %h", data,
                       seen, table_signature(gidx, corrupted)));
    check_transp_fail(1'b1, "corrupted table");

    // ABORT inside a long pass: no compare, no record, no sweep
    long_gidx = sb.gidx_of(2, 13);
    sig_expect_write(apb_regs, 2, 13, table_signature(long_gidx, take_content(long_gidx)), 1'b1);
    save_words(long_gidx, kept);
    long_session = one_transparent(2, 13, '{signature_pair()});
    configure_all('{long_session});
    sig_arm('{long_session});
    expect_sessions('{long_session});
    mark_dones();
    apb_regs.write(hub(HUB_RUN_START), 32'h4);
    limit = vif.cycle + 60000;
    wait (sig_ops[long_gidx] >= 1000 || vif.cycle > limit);
    tb_check(sig_ops[long_gidx] >= 1000, "no signature read of collar 2.13 in time");
    apb_regs.write(hub(HUB_RUN_ABORT), 32'h4);
    wait_dones(8'h04, 40000, "aborted signature pass");
    wait_cycles(20);
    tb_check(sig_aborted[long_gidx] && sig_compares[long_gidx] == 0 &&
             sig_reads[long_gidx] < 2 * sb.collars[long_gidx].geo.depth,
             $sformatf("aborted signature pass: abort seen %0d, %0d reads, %0d compares",
                       sig_aborted[long_gidx], sig_reads[long_gidx], sig_compares[long_gidx]));
    $display("INFO: aborted signature pass: %0d of %0d reads, last one %0d cycles after the ABORT",
             sig_reads[long_gidx], 2 * sb.collars[long_gidx].geo.depth,
             sig_last_op[long_gidx] - sig_abort_at[long_gidx]);
    tb_check(sb.collars[long_gidx].result_seen &&
             sb.collars[long_gidx].result.verdict == VERDICT_ABORTED &&
             sb.collars[long_gidx].result.error == ERR_ABORTED,
             $sformatf("aborted signature pass: RESULT %s error %s",
                       sb.collars[long_gidx].result.verdict.name(),
                       sb.collars[long_gidx].result.error.name()));
    check_aborted_word(2, 13, ERR_ABORTED, sb.collars[long_gidx].result.held,
                       "aborted signature pass");
    check_counts(2, 0, 0, 0, 0, "aborted signature pass");
    check_no_signature(2, "aborted signature pass");
    check_sig_last_regs(apb_regs, 2, "aborted signature pass");
    compare_words(long_gidx, kept, "aborted signature pass");
    check_no_transp_fail("aborted signature pass");
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
  endtask
endclass

// ============================================================================
// PAUSE and RESUME inside a signature pass
// ============================================================================

class test_sig_pause extends sig_env;
  int unsigned pauses;
  int unsigned resumes;

  task count_pauses(int unsigned ctrl, int unsigned local_index);
    forever begin
      @(posedge vif.clk);
      if (vif.sb_down[ctrl].valid && vif.sb_down_ready[ctrl] &&
          int'(vif.sb_down[ctrl].collar) == local_index) begin
        if (vif.sb_down[ctrl].kind == SB_PAUSE) pauses++;
        if (vif.sb_down[ctrl].kind == SB_RESUME) resumes++;
      end
    end
  endtask

  // Acknowledge low for a while once the pass of the grant after cycle
  // after has issued reads reads
  task drop_at(int unsigned gidx, longint after, int unsigned reads, int unsigned low);
    wait (sig_taken[gidx] && sig_grant_at[gidx] > after && sig_reads[gidx] >= reads);
    @(negedge vif.clk);
    client_drop_back[gidx] = low;
    client_drop_ack[gidx]  = 1'b1;
    wait (!client_drop_ack[gidx]);
    wait_cycles(low + 8);
  endtask

  virtual task body();
    session_cfg  session;
    sig_t        plain;
    sig_t        paused;
    logic [31:0] info;
    int unsigned gidx;
    int unsigned n;
    longint      after;
    apb_regs.lock(8'h04);
    gidx = sb.gidx_of(2, 13);
    n    = sb.collars[gidx].geo.depth;
    tb_check(CFG.collar[gidx].latency == 2, "collar 2.13 is not at RL 2");
    sig_expect_write(apb_regs, 2, 13, table_signature(gidx, take_content(gidx)), 1'b1);
    session = one_transparent(2, 13, '{signature_pair()});
    fork
      count_pauses(2, 13);
    join_none

    // Uninterrupted
    sig_run('{session}, 1'b0, 40000, "signature pass without a pause");
    sig_checks('{session}, "signature pass without a pause");
    expect_clean('{session});
    apb_regs.read_sig_last(2, info, plain);
    tb_check(result_cycle[gidx] - grant_cycle[gidx] <= 2 * n + 32,
             $sformatf("signature pass of %0d words at RL 2: %0d cycles from GRANT to RESULT, at most 2n + 32",
                       n, result_cycle[gidx] - grant_cycle[gidx]));

    // Paused in the up sweep, at the turn and in the down sweep
    pauses  = 0;
    resumes = 0;
    after   = vif.cycle;
    fork
      begin
        drop_at(gidx, after, n / 3, 150);
        drop_at(gidx, after, n - 2, 60);
        drop_at(gidx, after, n + n / 2, 300);
      end
    join_none
    sig_run('{session}, 1'b0, 60000, "signature pass with pauses");
    sig_checks('{session}, "signature pass with pauses");
    expect_clean('{session});
    apb_regs.read_sig_last(2, info, paused);
    $display("INFO: %0d PAUSE and %0d RESUME in the signature pass", pauses, resumes);
    tb_check(pauses == 3 && resumes == 3,
             $sformatf("%0d PAUSE and %0d RESUME reached collar 2.13, expected 3 of each", pauses,
                       resumes));
    tb_check(paused == plain && plain == sig_table[gidx] && info == 32'h0000_00D1,
             $sformatf("signature %h after pauses, %h without, entry %h, SIG_LAST_INFO %h", paused,
                       plain, sig_table[gidx], info));
    client_drop_back[gidx] = 0;
  endtask
endclass

// ============================================================================
// Entries that are not valid
// ============================================================================

// Collar 3.14 had a valid entry and lost it, 3.11 was never written and 3.6
// has its table. Only 3.6 compares, and the others run MATS+ with pair_na.
class test_sig_not_valid extends sig_env;
  virtual task body();
    session_cfg  session;
    content_t    words;
    int unsigned skipped [2];
    apb_regs.lock(8'h08);
    tb_check(CFG.collar[sb.gidx_of(3, 14)].port_type == PORT_DP &&
             CFG.collar[sb.gidx_of(3, 6)].port_type == PORT_2P, "collars 3.14 and 3.6 are not DP and 2P");
    table_entry(3, 14, 3, words);
    apb_regs.write(reg_layer::sig_expect_addr(3, 14, SIG_EXPECT_VALID_WORD), 32'h0);
    sig_valid[sb.gidx_of(3, 14)] = 1'b0;
    sig_expect_check(apb_regs, 3, 14, "entry 14 after valid was cleared");
    words = make_table(sb.gidx_of(3, 6), 9);
    poke_table(sb.gidx_of(3, 6), words);
    sig_expect_write(apb_regs, 3, 6, table_signature(sb.gidx_of(3, 6), words), 1'b1);
    apb_regs.read_check(reg_layer::sig_expect_addr(3, 11, SIG_EXPECT_VALID_WORD), 32'h0,
                        "valid of entry 11, never written");

    session = transparent_session(3, '{6, 11, 14},
                                  '{signature_pair(), make_pair(ALG_MATS_PLUS), signature_pair(1'b1)});
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    sig_run('{session}, 1'b0, 40000, "entries not valid");
    sig_checks('{session}, "entries not valid");
    expect_clean('{session});
    skipped = '{sb.gidx_of(3, 11), sb.gidx_of(3, 14)};
    foreach (skipped[i]) begin
      tb_check(sig_compares[skipped[i]] == 0 && sb.collars[skipped[i]].tp.pair_na &&
               sb.collars[skipped[i]].tp.pair_done[1],
               $sformatf("collar %0d: %0d compares, pair_na %0d, MATS+ done %0d", skipped[i],
                         sig_compares[skipped[i]], sb.collars[skipped[i]].tp.pair_na,
                         sb.collars[skipped[i]].tp.pair_done[1]));
    end
    tb_check(sig_compares[sb.gidx_of(3, 6)] == 2 && !sb.collars[sb.gidx_of(3, 6)].tp.pair_na,
             "collar 3.6 did not compare both SIGNATURE pairs, main_b having no effect on 2P");
    check_transp_fail(1'b0, "entries not valid");
  endtask
endclass

// ============================================================================
// SIG_LAST and SIG_LAST_INFO
// ============================================================================

// Every compared pass replaces them, START clears them and March pairs
// leave them alone. The dual-port collar 2.6 holds a wrong entry and fails
// both SIGNATURE pairs, the second on port b.
class test_sig_last extends sig_env;
  virtual task body();
    session_cfg  both;
    session_cfg  march;
    session_cfg  second;
    content_t    first_words;
    content_t    second_words;
    logic [31:0] info;
    sig_t        seen;
    int unsigned gidx;
    apb_regs.lock(8'h04);
    gidx = sb.gidx_of(2, 6);
    tb_check(CFG.collar[gidx].port_type == PORT_DP, "collar 2.6 is not dual-port");
    table_entry(2, 5, 41, first_words);
    second_words = make_table(gidx, 43);
    load_table(gidx, second_words);
    sig_expect_write(apb_regs, 2, 6, table_signature(gidx, second_words) ^ sig_t'(1), 1'b1);

    // A match, then two mismatches, with a MATS+ pair between
    both = transparent_session(2, '{5, 6}, '{signature_pair(), make_pair(ALG_MATS_PLUS),
                                               signature_pair(1'b1)});
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    sig_run('{both}, 1'b0, 40000, "match and mismatch");
    sig_checks('{both}, "match and mismatch");
    tb_check(sig_last_valid[2] && sig_last_mismatch[2] && sig_last_collar[2] == 6 &&
             sig_last_pair[2] == 2 && sig_last_seen[2] == table_signature(gidx, second_words),
             "the model's last pass is not the second mismatch of collar 2.6");
    tb_check(sb.fail_total(2) == 2 && !sb.ctrl_fails[2][0].port_b && sb.ctrl_fails[2][1].port_b,
             "the model does not give collar 2.6 one record on port a and one on port b");
    tb_check(sb.collars[gidx].result.verdict == VERDICT_FAIL &&
             sb.collars[sb.gidx_of(2, 5)].result.verdict == VERDICT_PASS,
             "collar 2.6 did not fail or collar 2.5 did not pass");
    check_transp_fail(1'b1, "match and mismatch");

    // START clears them, and a session without a signature pass leaves them clear
    march = one_transparent(2, 5, '{make_pair(ALG_MATS_PLUS)});
    sig_run('{march}, 1'b0, 20000, "MATS+ alone");
    check_results(apb_regs, march);
    check_fifo(apb_regs, 2);
    expect_clean('{march});
    apb_regs.read_sig_last(2, info, seen);
    tb_check(info == 32'h0 && seen == '0,
             $sformatf("MATS+ alone: SIG_LAST_INFO %h SIG_LAST %h, START clears them", info, seen));

    // The entry put right
    sig_expect_write(apb_regs, 2, 6, table_signature(gidx, second_words), 1'b1);
    second = one_transparent(2, 6, '{make_pair(ALG_MATS_PLUS), signature_pair()});
    sig_run('{second}, 1'b0, 20000, "entry put right");
    sig_checks('{second}, "entry put right");
    expect_clean('{second});
    apb_regs.read_sig_last(2, info, seen);
    tb_check(info == 32'h0000_0161 && seen == table_signature(gidx, second_words),
             $sformatf("entry put right: SIG_LAST_INFO %h SIG_LAST %h", info, seen));
    check_transp_fail(1'b0, "entry put right");
  endtask
endclass

// ============================================================================
// RUN_ABORT around the last read of a pass
// ============================================================================

// The entry of collar 2.5 is wrong, so a pass that reaches its compare
// leaves a record and SIG_LAST. The abort is moved across the last read,
// and the runs must show both outcomes.
class test_sig_abort_edge extends sig_env;
  virtual task body();
    session_cfg  session;
    content_t    words;
    longint      after;
    longint      limit;
    int unsigned gidx;
    int unsigned n;
    int unsigned compared;
    int unsigned cut;
    apb_regs.lock(8'h04);
    gidx = sb.gidx_of(2, 5);
    n    = sb.collars[gidx].geo.depth;
    words = make_table(gidx, 57);
    load_table(gidx, words);
    sig_expect_write(apb_regs, 2, 5, table_signature(gidx, words) ^ (sig_t'(1) << 7), 1'b1);
    session  = one_transparent(2, 5, '{signature_pair()});
    compared = 0;
    cut      = 0;
    for (int target = 2 * n - 18; target < 2 * n; target++) begin
      string what;
      what = $sformatf("abort after %0d of %0d reads", target, 2 * n);
      configure_all('{session});
      sig_arm('{session});
      expect_sessions('{session});
      apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
      mark_dones();
      after = vif.cycle;
      apb_regs.write(hub(HUB_RUN_START), 32'h4);
      limit = vif.cycle + 20000;
      wait ((sig_taken[gidx] && sig_grant_at[gidx] > after && sig_ops[gidx] >= target) ||
            vif.cycle > limit);
      apb_regs.write(hub(HUB_RUN_ABORT), 32'h4);
      wait_dones(8'h04, 20000, what);
      wait_cycles(20);
      $display("INFO: %s: abort %s, %0d reads, last read %0d cycles after the ABORT, %0d compares, RESULT %s",
               what, sig_aborted[gidx] ? "taken" : "not taken", sig_ops[gidx],
               sig_last_op[gidx] - sig_abort_at[gidx], sig_compares[gidx],
               sb.collars[gidx].result.verdict.name());
      if (sig_aborted[gidx] && sig_compares[gidx] != 0) compared++;
      if (sig_aborted[gidx] && sig_compares[gidx] == 0) cut++;
      check_results(apb_regs, session);
      check_fifo(apb_regs, 2);
      check_sig_last_regs(apb_regs, 2, what);
      check_sig_grants('{session}, what);
      compare_words(gidx, words, what);
    end
    $display("MEASURE: %0d aborted passes reached their compare, %0d were cut off", compared, cut);
    tb_check(compared > 0 && cut > 0,
             $sformatf("the aborts did not cross the last read: %0d compared, %0d cut off", compared,
                       cut));
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
  endtask
endclass
