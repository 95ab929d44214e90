// ============================================================================
// tb_program_tests.svh : user program and port interaction tests
// ============================================================================

// ============================================================================
// Program helpers
// ============================================================================

task automatic write_program(reg_layer regs, int unsigned ctrl, word_list_t prog,
                             int unsigned length);
  foreach (prog[e]) regs.write(ctrl_reg(ctrl, CTRL_PROG_BASE + 12'(4 * e)), prog[e]);
  regs.write(ctrl_reg(ctrl, CTRL_PROG_LEN), length);
endtask

task automatic expect_program_state(reg_layer regs, int unsigned ctrl, sno_prog_state_e state,
                                    sno_reject_e reason, string what);
  logic [31:0] data;
  regs.read(ctrl_reg(ctrl, CTRL_STATUS), data);
  tb_check(data[13:12] == state && (state != PROG_REJECTED || data[16:14] == reason),
           $sformatf("%s: STATUS %h gives prog state %0d reason %0d, expected %s %s", what, data,
                     data[13:12], data[16:14], state.name(), reason.name()));
endtask

// Commit against the loader model, which must agree with the reason the
// case was written for
task automatic commit_case(reg_layer regs, int unsigned ctrl, word_list_t prog,
                           int unsigned length, sno_reject_e reason, string what);
  sno_reject_e model;
  model = commit_reason(prog, length);
  tb_check(model == reason, $sformatf("%s: loader model gives %s, case written for %s", what,
                                      model.name(), reason.name()));
  write_program(regs, ctrl, prog, length);
  expect_program_state(regs, ctrl, PROG_EMPTY, REJECT_NONE, {what, " before the commit"});
  regs.write(ctrl_reg(ctrl, CTRL_PROG_COMMIT), 32'h1);
  expect_program_state(regs, ctrl, model == REJECT_NONE ? PROG_COMMITTED : PROG_REJECTED, model,
                       what);
endtask

// A session whose user pair finds no committed program admits nothing
task automatic expect_illegal_program(reg_layer regs, int unsigned ctrl, string what);
  logic [31:0] data;
  int unsigned admits_before;
  regs.write(ctrl_reg(ctrl, CTRL_MASK), 32'h0000_0063);
  regs.write(ctrl_reg(ctrl, CTRL_PAIR_COUNT), 32'h1);
  regs.write(ctrl_reg(ctrl, CTRL_PAIR_BASE), pair_word(make_pair(ALG_USER)));
  regs.write(hub(HUB_INT_STATUS), 32'h7F);
  admits_before = admits;
  regs.write(hub(HUB_RUN_START), 32'(1 << ctrl));
  wait_done(regs, 8'(1 << ctrl), 20000, 50);
  tb_check(admits == admits_before, $sformatf("%s: %0d admissions", what, admits - admits_before));
  regs.read(ctrl_reg(ctrl, CTRL_STATUS), data);
  tb_check(data[11:8] == ERR_ILLEGAL_PROGRAM, $sformatf("%s: session error %0d", what, data[11:8]));
  regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(data[16+ctrl] && data[8+ctrl] && !data[ctrl], $sformatf("%s: RUN_STATUS %h", what, data));
  regs.read_check(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_ERROR), {what, ": INT_RUN_ERROR"},
                  32'(1 << INT_RUN_ERROR));
  for (int k = 0; k < PER_CTRL; k++) begin
    regs.read_check(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * k)), 32'h0,
                    $sformatf("%s: RESULT[%0d]", what, k));
  end
  regs.write(hub(HUB_INT_STATUS), 32'h7F);
endtask

// ============================================================================
// User programs
// ============================================================================

task automatic test_user_programs();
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

// Operation count of every collar, passes included
task automatic check_ops(session_cfg session, string what);
  collar_track track;
  for (int k = 0; k < PER_CTRL; k++) begin
    if (!session.mask[k]) continue;
    track = sb.collars[sb.gidx_of(session.ctrl, k)];
    tb_check(track.ops_expected != 0 && track.ops_seen == track.ops_expected * (track.passes + 1),
             $sformatf("%s: collar %0d.%0d issued %0d operations, expected %0d x %0d passes", what,
                       session.ctrl, k, track.ops_seen, track.ops_expected, track.passes + 1));
  end
endtask

// ============================================================================
// Port interaction
// ============================================================================

task automatic test_port_interaction();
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
