// ============================================================================
// tb_transparent_tests.svh : transparent sessions and refusals
// ============================================================================

// ============================================================================
// Built-in algorithms by port type
// ============================================================================

// Widths 8, 9 and 144 at RL 1 to 3. Intra-word k = 4 is zero on an 8-bit
// collar and k = 5 on collars of 16 bits or fewer, so those pairs are skipped
// there, as is main port B everywhere.
class test_transparent_single_port extends tb_env;
  virtual task body();
    session_cfg list[$];
    pair_cfg_t  pairs[$];
    pairs = '{make_pair(ALG_MATS_PLUS), intra_pair(ALG_MARCH_CM, 1, 1'b1), intra_pair(ALG_MARCH_SS, 3),
              intra_pair(ALG_MATS_PLUS, 4), intra_pair(ALG_MATS_PLUS, 5, 1'b1),
              make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b0, 1'b1)};
    apb_regs.lock(8'h0F);
    list.push_back(transparent_session(0, '{2, 6, 8}, pairs));
    list.push_back(transparent_session(1, '{3, 11, 13}, pairs));
    list.push_back(transparent_session(2, '{8, 2, 10, 0}, pairs, 1'b0));
    list.push_back(transparent_session(3, '{9, 12}, pairs));
    run_transparent(list, 3000000);
    expect_clean(list);
    tb_check(sb.collars[sb.gidx_of(0, 6)].tp != null && sb.collars[sb.gidx_of(0, 6)].tp.pair_na,
             "8-bit collar 0.6 without pair_na");
  endtask
endclass

// Reads on port a and writes on port b, main port B with no effect
class test_transparent_two_port extends tb_env;
  virtual task body();
    session_cfg list[$];
    pair_cfg_t  pairs[$];
    pairs = '{make_pair(ALG_MATS_PLUS), intra_pair(ALG_MARCH_CM, 2),
              make_pair(ALG_MARCH_SS, BG_SOLID, 1'b1, 1'b1), intra_pair(ALG_MATS_PLUS, 8, 1'b1)};
    apb_regs.lock(8'h0F);
    list.push_back(transparent_session(0, '{0, 7}, pairs));
    list.push_back(transparent_session(1, '{6, 14}, pairs));
    list.push_back(transparent_session(2, '{9}, pairs));
    list.push_back(transparent_session(3, '{0, 2, 11}, pairs, 1'b0));
    run_transparent(list, 3000000);
    expect_clean(list);
  endtask
endclass

// Port a and main port B, RL 1 to 3
class test_transparent_dual_port extends tb_env;
  virtual task body();
    session_cfg list[$];
    pair_cfg_t  pairs[$];
    pairs = '{make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b0, 1'b1), intra_pair(ALG_MARCH_CM, 5, 1'b0, 1'b1),
              intra_pair(ALG_MARCH_SS, 6, 1'b1), make_pair(ALG_MARCH_CM, BG_SOLID, 1'b1),
              intra_pair(ALG_MATS_PLUS, 7, 1'b0, 1'b1)};
    apb_regs.lock(8'h0F);
    list.push_back(transparent_session(0, '{5, 14}, pairs));
    list.push_back(transparent_session(1, '{4, 9}, pairs));
    list.push_back(transparent_session(2, '{6, 12}, pairs, 1'b0));
    list.push_back(transparent_session(3, '{10, 14}, pairs));
    run_transparent(list, 3000000);
    expect_clean(list);
  endtask
endclass

// ============================================================================
// User programs
// ============================================================================

// Element 0 writes ones, so every flip is taken against p0 = 1. A repeated
// element with two writes, a pause inside the form and a trailing pause that
// is never run.
class test_transparent_user_program extends tb_env;
  virtual task body();
    session_cfg  list[$];
    session_cfg  session;
    word_list_t  prog;
    logic [31:0] data;
    prog = '{march_word(DIR_EITHER, '{OP_W1}),
             march_word(DIR_UP, '{OP_R1, OP_W0, OP_R0, OP_W1}, 2),
             march_word(DIR_DOWN, '{OP_R1, OP_R1, OP_W0}),
             pause_word(37),
             march_word(DIR_UP, '{OP_R0, OP_W1, OP_R1, OP_W0}, 1),
             march_word(DIR_DOWN, '{OP_R0, OP_W1}),
             march_word(DIR_EITHER, '{OP_R1}),
             pause_word(500)};
    tb_check(commit_reason(prog, prog.size()) == REJECT_NONE,
             $sformatf("test program fails commit rule %0d", commit_reason(prog, prog.size())));
    tb_check(transparent_rule(prog) == TRULE_NONE,
             $sformatf("test program breaks transparent rule %0d", transparent_rule(prog)));
    apb_regs.lock(8'h0F);
    list.push_back(transparent_session(0, '{3, 9}, '{make_pair(ALG_USER), intra_pair(ALG_USER, 2, 1'b1)}));
    list.push_back(transparent_session(1, '{6, 12}, '{make_pair(ALG_USER, BG_SOLID, 1'b1, 1'b1)}));
    list.push_back(transparent_session(2, '{11}, '{make_pair(ALG_USER), intra_pair(ALG_USER, 3)}, 1'b0));
    foreach (list[i]) list[i].user_program = prog;
    run_transparent(list, 3000000);
    expect_clean(list);
    for (int c = 0; c < 3; c++) begin
      apb_regs.read(ctrl_reg(c, CTRL_STATUS), data);
      tb_check(data[20] && data[19:17] == 0,
               $sformatf("controller %0d STATUS %h, program with a transparent form", c, data));
    end

    // The MATS+ listing as a user program, row-fast and column-fast
    prog = mats_plus_listing();
    session = transparent_session(3, '{1, 8}, '{make_pair(ALG_USER), intra_pair(ALG_USER, 1, 1'b1)});
    session.user_program = prog;
    list.delete();
    list.push_back(session);
    run_transparent(list, 1000000);
    expect_clean(list);
  endtask
endclass

class test_transparent_cycles_16k extends tb_env;
  virtual task body();
    apb_regs.lock(8'h02);
    measure_16k(ALG_MATS_PLUS, "MATS+", 12);
    measure_16k(ALG_MARCH_CM, "March C-", 22);
  endtask
endclass

class test_transparent_cycles_16k_ss extends tb_env;
  virtual task body();
    apb_regs.lock(8'h02);
    measure_16k(ALG_MARCH_SS, "March SS", 38);
  endtask
endclass

// ============================================================================
// Signature fail, then a session that is not transparent
// ============================================================================

// Stuck cells make the transparent pairs fail with one signature record
// each. The next session on the controller is not transparent and must run
// as release 1.0 does, with the signature registers cleared by START and the
// fails, records and repair held to the 1.0 checks.
class test_transparent_then_normal extends tb_env;
  virtual task body();
    session_cfg    list[$];
    session_cfg    session;
    macro_geometry geo;
    int unsigned   gidx;
    int unsigned   gidx_b;
    logic [31:0]   data;
    gidx   = sb.gidx_of(0, 2);
    gidx_b = sb.gidx_of(0, 12);
    geo    = sb.collars[gidx].geo;
    apb_regs.lock(8'h01);

    // Clean transparent run, then one with a stuck cell on collar 0.2
    list.push_back(transparent_session(0, '{2, 12}, '{make_pair(ALG_MARCH_CM), intra_pair(ALG_MATS_PLUS, 2)}));
    run_transparent(list, 1000000);
    expect_clean(list);
    sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA1, 17, 5));
    sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA0, 3, 40));
    run_transparent(list, 1000000);
    tb_check(sb.collars[gidx].result.verdict == VERDICT_FAIL,
             $sformatf("collar 0.2 with stuck cells: transparent verdict %s", sb.collars[gidx].result.verdict.name()));
    tb_check(sb.fail_total(0) >= 1 && sb.sig_first[0].valid && sb.sig_first[0].collar == 2,
             $sformatf("%0d signature records, first on collar %0d", sb.fail_total(0), sb.sig_first[0].collar));
    tb_check(sb.collars[gidx_b].result.verdict == VERDICT_PASS, "clean collar 0.12 did not pass");

    // Same controller, not transparent, the stuck cells still in place
    session = new(0);
    session.mask  = 16'h1004;
    session.pairs = '{make_pair(ALG_MARCH_CM), make_pair(ALG_MATS_PLUS, BG_CHECKER)};
    run_and_check(apb_regs, session, 1000000);
    tb_check(sb.fail_total(0) > 0, "stuck cells of collar 0.2 gave no fail in the 1.0 session");
    apb_regs.read_check(ctrl_reg(0, CTRL_SIG_INFO), 32'(sb.misr_w) << 16,
                        "SIG_INFO after a session that is not transparent");
    for (int w = 0; w < int'(SIG_WORDS); w++) begin
      apb_regs.read_check(ctrl_reg(0, CTRL_SIG_PRED_BASE + 12'(4 * w)), 32'h0, "SIG_PRED cleared by START");
      apb_regs.read_check(ctrl_reg(0, CTRL_SIG_SEEN_BASE + 12'(4 * w)), 32'h0, "SIG_SEEN cleared by START");
    end
    for (int k = 0; k < 2; k++) begin
      int unsigned local_index;
      local_index = k == 0 ? 2 : 12;
      apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * local_index)), data);
      tb_check(!data[13] && data[14],
               $sformatf("collar 0.%0d: RESULT %h of a 1.0 session, transparent must be clear and readback set",
                         local_index, data));
    end
    sb.collars[gidx].mem.clear_faults();

    // And a clean transparent run after it
    list.delete();
    list.push_back(transparent_session(0, '{2, 12}, '{make_pair(ALG_MARCH_SS, BG_SOLID, 1'b1)}));
    run_transparent(list, 1000000);
    expect_clean(list);
  endtask
endclass

class test_transparent_unrepaired_held extends tb_env;
  virtual task body();
    session_cfg   list[$];
    pair_cfg_t    pairs[$];
    fuse_model    model;
    otp_copy_t    copy;
    sno_repair_t  fused[2];
    int unsigned  fused_gidx[2];
    logic [31:0]  image[];
    logic [31:0]  data;
    table_words_t words;
    pairs = '{make_pair(ALG_MATS_PLUS), intra_pair(ALG_MARCH_CM, 2, 1'b1)};

    // Load from an empty OTP, as every test starts
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[5:4] == 2'b10 && data[3:0] == ERR_NONE && vif.repair_ready === 1'b1,
             $sformatf("FUSE_STATUS %h, repair_ready_o %b after the load", data, vif.repair_ready));
    for (int g = 0; g < N; g++) begin
      read_entry(apb_regs, g, words);
      tb_check(words[0] == 0 && words[1] == 0 && words[2] == 0 && words[3] == 0,
               $sformatf("REPAIR[%0d] %h %h %h %h after a load without records", g, words[0],
                         words[1], words[2], words[3]));
    end
    apb_regs.lock(8'h0F);
    list.push_back(transparent_session(0, '{6, 12, 14}, pairs));
    list.push_back(transparent_session(1, '{9, 11}, pairs));
    list.push_back(transparent_session(2, '{5, 11}, pairs, 1'b0));
    list.push_back(transparent_session(3, '{11, 14}, pairs));
    held_run(list, "load without records");

    // Records for collars 1.13 and 3.11, then a load that applies them
    fused_gidx = '{sb.gidx_of(1, 13), sb.gidx_of(3, 11)};
    fused[0]   = spare_rows_entry(21);
    fused[0].cols[0].io    = BIT_W'(7);
    fused[0].cols[0].state = SPARE_USED;
    fused[1]   = spare_rows_entry(5, 9, 1'b1);
    otp_clear();
    foreach (fused[i]) begin
      copy = record_copy(fused[i], fused_gidx[i]);
      otp_put(i, copy, copy);
    end
    model = new(CFG);
    otp_image(image);
    model.load(image);
    power_up(1'b0);
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[5:4] == 2'b10 && data[3:0] == ERR_NONE,
             $sformatf("FUSE_STATUS %h after the load with two records", data));
    for (int g = 0; g < N; g++) begin
      read_entry(apb_regs, g, words);
      for (int w = 0; w < 4; w++) begin
        tb_check(words[w] == repair_word(model.table_entries[g], 2'(w)),
                 $sformatf("REPAIR[%0d] word %0d is %h after the load, the records give %h", g, w,
                           words[w], repair_word(model.table_entries[g], 2'(w))));
      end
    end
    foreach (fused_gidx[i]) begin
      tb_check(model.used[fused_gidx[i]] && model.table_entries[fused_gidx[i]].applied,
               $sformatf("collar %0d has no applied record in the fuse model", fused_gidx[i]));
    end

    // Fused and plain collars in one run
    apb_regs.lock(8'h0F);
    list.delete();
    list.push_back(transparent_session(0, '{8, 12}, pairs));
    list.push_back(transparent_session(1, '{11, 13}, pairs));
    list.push_back(transparent_session(3, '{6, 11}, pairs, 1'b0));
    held_run(list, "collars 1.13 and 3.11 fused");
    otp_clear();
  endtask
endclass

class test_transp_refusals extends tb_env;
  virtual task body();
    session_cfg  session;
    logic [31:0] mats;
    logic [31:0] data;
    int unsigned local_index;
    local_index = 6;
    mats        = pair_word(make_pair(ALG_MATS_PLUS));
    apb_regs.lock(8'h01);

    // Algorithm
    refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_BWE))}, REFUSE_ALGORITHM, "BWE pair");
    refuse_case(apb_regs, 0, '{mats, pair_word(make_pair(ALG_MARCH_CM)),
                               pair_word(make_pair(ALG_BWE, BG_SOLID, 1'b1, 1'b1))},
                REFUSE_ALGORITHM, "BWE as the third pair");

    // Background
    refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MATS_PLUS, BG_CHECKER))}, REFUSE_BACKGROUND,
                "checkerboard pair");
    refuse_case(apb_regs, 0, '{mats, pair_word(make_pair(ALG_MARCH_SS, BG_INV_CHECKER))},
                REFUSE_BACKGROUND, "inverse checkerboard pair");
    refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MARCH_CM, BG_ROW_STRIPE, 1'b1))},
                REFUSE_BACKGROUND, "row stripe pair");
    refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MATS_PLUS, BG_COL_STRIPE, 1'b0, 1'b1))},
                REFUSE_BACKGROUND, "column stripe pair");
    refuse_case(apb_regs, 0, '{mats, pair_word(make_pair(ALG_MATS_PLUS, BG_INTRA, 1'b0, 1'b0, 0))},
                REFUSE_BACKGROUND, "intra-word 0 pair");

    // Diagnosis
    refuse_case(apb_regs, 0, '{mats}, REFUSE_DIAGNOSIS, "DIAG_STOP 1", 16'd1);
    refuse_case(apb_regs, 0, '{mats}, REFUSE_DIAGNOSIS, "DIAG_STOP 65535", 16'hFFFF);
    refuse_case(apb_regs, 0, '{mats}, REFUSE_DIAGNOSIS, "restart enable", 16'd0, 32'h1);
    refuse_case(apb_regs, 0, '{mats}, REFUSE_DIAGNOSIS, "repeat-read count 2", 16'd0, 32'(2 << 1));
    refuse_case(apb_regs, 0, '{mats}, REFUSE_DIAGNOSIS, "repeat-read count 4", 16'd0, 32'(4 << 1));

    // First cause in the order algorithm, background, diagnosis
    refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MATS_PLUS, BG_CHECKER)),
                               pair_word(make_pair(ALG_BWE))},
                REFUSE_ALGORITHM, "checkerboard, then BWE, with DIAG_STOP", 16'd3);
    refuse_case(apb_regs, 0, '{mats, pair_word(make_pair(ALG_MARCH_CM, BG_ROW_STRIPE))},
                REFUSE_BACKGROUND, "row stripe with repeat-read count 3", 16'd0, 32'(3 << 1));
    refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MATS_PLUS, BG_INTRA, 1'b0, 1'b0, 0))},
                REFUSE_BACKGROUND, "intra-word 0 with restart enable and DIAG_STOP", 16'd2, 32'h1);

    // Checked only up to PAIR_COUNT, and a repeat-read count of 1 is off
    apb_regs.write(ctrl_reg(0, CTRL_PAIR_BASE + 12'h4), pair_word(make_pair(ALG_BWE, BG_CHECKER)));
    session = one_transparent(0, local_index, '{make_pair(ALG_MATS_PLUS)});
    admit_case(apb_regs, session, "BWE behind PAIR_COUNT");
    admit_case(apb_regs, session, "repeat-read count 1", 32'(1 << 1));

    // A session that is not transparent runs the refused pairs as in 1.0
    session = one_collar(0, local_index, '{make_pair(ALG_BWE), make_pair(ALG_MATS_PLUS, BG_CHECKER)});
    run_and_check(apb_regs, session, 200000);
    apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
    tb_check(data[11:8] == ERR_NONE && data[23:21] == REFUSE_NONE,
             $sformatf("session that is not transparent: STATUS %h", data));
  endtask
endclass

class test_transp_programs extends tb_env;
  virtual task body();
    word_list_t  good [$];
    word_list_t  prog;
    session_cfg  session;
    logic [31:0] data;
    apb_regs.lock(8'h01);

    // One rule broken, or several with the first named
    broken_case('{march_word(DIR_EITHER, '{OP_W0, OP_R0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                  march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})},
                TRULE_FIRST, "T1, a read in element 0");
    broken_case('{march_word(DIR_EITHER, '{OP_W0, OP_R0}), march_word(DIR_UP, '{OP_W1})},
                TRULE_FIRST, "T1 ahead of T2, T4 and T6");
    broken_case('{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_W1, OP_R1}),
                  march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})},
                TRULE_READ_FIRST, "T2, element 1 starts with a write");
    broken_case('{march_word(DIR_EITHER, '{OP_W0}), pause_word(6), march_word(DIR_UP, '{OP_R0, OP_W1}),
                  march_word(DIR_DOWN, '{OP_W0, OP_R0})},
                TRULE_READ_FIRST, "T2 behind a pause");
    broken_case('{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}, 0, 1'b1),
                  march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})},
                TRULE_INTERACT, "T3, interaction in element 1");
    broken_case('{march_word(DIR_EITHER, '{OP_W0}, 0, 1'b1), march_word(DIR_UP, '{OP_R0, OP_W1}),
                  march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})},
                TRULE_INTERACT, "T3, interaction in element 0");
    broken_case('{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                  march_word(DIR_DOWN, '{OP_R1})},
                TRULE_RESTORE, "T4, ends on 1 after w0");
    broken_case('{march_word(DIR_EITHER, '{OP_W1}), march_word(DIR_UP, '{OP_R1, OP_W0}), pause_word(3),
                  march_word(DIR_DOWN, '{OP_R0, OP_R0}, 2)},
                TRULE_RESTORE, "T4, ends on 0 after w1");
    broken_case('{march_word(DIR_EITHER, '{OP_W0}), pause_word(8)},
                TRULE_READ_AFTER, "T5, a pause alone after element 0");
    broken_case('{march_word(DIR_EITHER, '{OP_W0, OP_W1})}, TRULE_READ_AFTER, "T5, element 0 alone");
    broken_case('{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                  march_word(DIR_DOWN, '{OP_R1, OP_W0})},
                TRULE_LAST_READS, "T6, MATS+ without its last read");
    broken_case('{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                  march_word(DIR_DOWN, '{OP_R1, OP_W0}), pause_word(2),
                  march_word(DIR_EITHER, '{OP_R0, OP_W0}), pause_word(9)},
                TRULE_LAST_READS, "T6, a write in the last element ahead of a pause");

    // A program without a form does not matter when no pair names it
    session = one_transparent(0, 6, '{make_pair(ALG_MARCH_CM)});
    admit_case(apb_regs, session, "committed program without a form, no user pair");

    // Programs that are not committed
    prog = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
             march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})};
    write_program(apb_regs, 0, prog, prog.size());
    apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
    tb_check(data[13:12] == PROG_EMPTY && data[20:17] == 4'h0, $sformatf("EMPTY program: STATUS %h", data));
    refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MATS_PLUS)), pair_word(make_pair(ALG_USER))},
                REFUSE_ALGORITHM, "user pair on an EMPTY program");
    prog = '{march_word(DIR_UP, '{OP_R0, OP_W1}), march_word(DIR_DOWN, '{OP_R1})};
    write_program(apb_regs, 0, prog, prog.size());
    apb_regs.write(ctrl_reg(0, CTRL_PROG_COMMIT), 32'h1);
    apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
    tb_check(data[13:12] == PROG_REJECTED && data[20:17] == 4'h0,
             $sformatf("REJECTED program: STATUS %h", data));
    refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_USER))}, REFUSE_ALGORITHM,
                "user pair on a REJECTED program");

    // Programs with a form, which must run
    good.push_back(mats_plus_listing());
    prog = '{march_word(DIR_EITHER, '{OP_W1}), pause_word(20),
             march_word(DIR_UP, '{OP_R1, OP_W0, OP_R0, OP_W1}, 1), march_word(DIR_DOWN, '{OP_R1, OP_W0}),
             march_word(DIR_UP, '{OP_R0, OP_W1}), march_word(DIR_EITHER, '{OP_R1}), pause_word(10)};
    good.push_back(prog);
    prog = '{march_word(DIR_EITHER, '{OP_W0, OP_W1}), march_word(DIR_UP, '{OP_R1, OP_W0}),
             march_word(DIR_DOWN, '{OP_R0, OP_W1, OP_R1, OP_W0}, 3), march_word(DIR_UP, '{OP_R0, OP_W1}),
             march_word(DIR_EITHER, '{OP_R1})};
    good.push_back(prog);
    foreach (good[i]) begin
      commit_rule_case(apb_regs, 0, good[i], TRULE_NONE, $sformatf("program %0d with a form", i));
      session              = one_transparent(0, 6, '{make_pair(ALG_USER)});
      session.user_program = good[i];
      admit_case(apb_regs, session, $sformatf("user pair on program %0d with a form", i));
      apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
      tb_check(data[13:12] == PROG_COMMITTED && data[20] && data[19:17] == 3'h0,
               $sformatf("program %0d after its run: STATUS %h", i, data));
    end

    // A write to PROG_LEN after the commit clears both fields
    apb_regs.write(ctrl_reg(0, CTRL_PROG_LEN), 32'(good[0].size()));
    apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
    tb_check(data[13:12] == PROG_EMPTY && data[20:17] == 4'h0,
             $sformatf("PROG_LEN written after the commit: STATUS %h", data));
  endtask
endclass

// ============================================================================
// Intra-word pairs that are zero on a narrow collar
// ============================================================================

// k = 4 is zero on 8 bits and not on 9, k = 5 is zero on 8 and 9 bits and
// not on 18. A skipped pair sets pair_na and the other pairs run.
class test_transp_narrow extends tb_env;
  virtual task body();
    session_cfg  session;
    logic [31:0] data;
    int unsigned picks   [3];
    bit          skipped [3];
    bit          held    [3];
    content_t    saved   [3];
    apb_regs.lock(8'h04);
    picks   = '{0, 2, 8};
    skipped = '{1'b1, 1'b0, 1'b1};
    tb_check(CFG.collar[sb.gidx_of(2, 0)].width == 8 && CFG.collar[sb.gidx_of(2, 2)].width == 18 &&
             CFG.collar[sb.gidx_of(2, 8)].width == 9, "narrow collars of controller 2 are not 8, 18 and 9 bits");
    session             = new(2);
    session.mask        = 16'h0105;
    session.transparent = 1'b1;
    session.pairs       = '{intra_pair(ALG_MATS_PLUS, 4), intra_pair(ALG_MATS_PLUS, 5, 1'b1),
                            make_pair(ALG_MATS_PLUS)};
    foreach (picks[i]) begin
      saved[i] = take_content(sb.gidx_of(2, picks[i]));
      expected_held(apb_regs, sb.gidx_of(2, picks[i]), held[i]);
    end
    run_and_check(apb_regs, session, 600000);
    apb_regs.read(ctrl_reg(2, CTRL_STATUS), data);
    tb_check(data[11:8] == ERR_NONE && data[23:21] == REFUSE_NONE,
             $sformatf("zero flip masks: STATUS %h", data));
    foreach (picks[i]) begin
      check_transparent_pass(apb_regs, sb.gidx_of(2, picks[i]), skipped[i], held[i],
                             "zero flip masks");
      check_content(sb.gidx_of(2, picks[i]), saved[i], "zero flip masks");
    end
  endtask
endclass
