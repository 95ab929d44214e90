// ============================================================================
// tb_transparent_tests.svh : transparent March runs, faults and cycle counts
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

function automatic session_cfg transparent_session(int unsigned ctrl, int unsigned locals[$],
                                                   pair_cfg_t pairs[$], bit scramble = 1'b1);
  session_cfg session;
  session             = new(ctrl);
  session.mask        = '0;
  session.pairs       = pairs;
  session.scramble    = scramble;
  session.transparent = 1'b1;
  foreach (locals[i]) session.mask[locals[i]] = 1'b1;
  return session;
endfunction

// Functional writes scatter the random content before the run
task automatic stir_contents(session_cfg sessions[$], int unsigned cycles);
  foreach (sessions[s]) begin
    for (int k = 0; k < PER_CTRL; k++) begin
      if (sessions[s].mask[k]) client_traffic[sb.gidx_of(sessions[s].ctrl, k)] = 1'b1;
    end
  end
  wait_cycles(cycles);
endtask

// Every transparent collar of the run ended PASS with each applicable pair
// done and no signature record
task automatic expect_clean(session_cfg sessions[$]);
  collar_track track;
  foreach (sessions[s]) begin
    for (int k = 0; k < PER_CTRL; k++) begin
      if (!sessions[s].mask[k]) continue;
      track = sb.collars[sb.gidx_of(sessions[s].ctrl, k)];
      if (track.tp == null || !track.result_seen) continue;
      tb_check(track.result.verdict == VERDICT_PASS && track.tp.records.size() == 0,
               $sformatf("collar %0d.%0d: verdict %s with %0d signature records on a fault-free memory",
                         track.ctrl, track.local_index, track.result.verdict.name(),
                         track.tp.records.size()));
      tb_check(track.ops_seen == track.ops_expected,
               $sformatf("collar %0d.%0d: %0d operations, expected %0d", track.ctrl,
                         track.local_index, track.ops_seen, track.ops_expected));
      foreach (sessions[s].pairs[p]) begin
        if (track.tp.pair_done[p]) begin
          tb_check(track.tp.pred_sig[p] == track.tp.seen_sig[p],
                   $sformatf("collar %0d.%0d pair %0d: model signatures differ on a fault-free memory",
                             track.ctrl, track.local_index, p));
        end
      end
    end
  end
endtask

task automatic run_transparent(session_cfg sessions[$], longint max_cycles);
  stir_contents(sessions, 400);
  run_sessions(apb_regs, sessions, max_cycles);
  foreach (sessions[s]) begin
    check_results(apb_regs, sessions[s]);
    check_fifo(apb_regs, sessions[s].ctrl);
  end
  foreach (client_traffic[g]) client_traffic[g] = 1'b0;
endtask

// ============================================================================
// Built-in algorithms by port type
// ============================================================================

// Widths 8, 9 and 144 at RL 1 to 3. Intra-word k = 4 is zero on an 8-bit
// collar and k = 5 on collars of 16 bits or fewer, so those pairs are skipped
// there, as is main port B everywhere.
task automatic test_transparent_single_port();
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

// Reads on port a and writes on port b, main port B with no effect
task automatic test_transparent_two_port();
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

// Port a and main port B, RL 1 to 3
task automatic test_transparent_dual_port();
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

// ============================================================================
// User programs
// ============================================================================

// Element 0 writes ones, so every flip is taken against p0 = 1. A repeated
// element with two writes, a pause inside the form and a trailing pause that
// is never run.
task automatic test_transparent_user_program();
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

// ============================================================================
// Cycle counts
// ============================================================================

// One pair on the 16,384-word collar at RL 2. The scoreboard holds every idle
// cycle to the spacing rule, and the idle total must be exactly the spacing
// idles of the test pass.
task automatic measure_16k(sno_alg_e alg, string name, int unsigned factor);
  session_cfg  list[$];
  int unsigned gidx;
  int unsigned n;
  int unsigned rl;
  longint      measured;
  longint      spacing;
  gidx = sb.gidx_of(1, 0);
  n    = int'(CFG.collar[gidx].depth);
  rl   = int'(CFG.collar[gidx].latency);
  list.push_back(one_transparent(1, 0, '{make_pair(alg)}));
  run_transparent(list, 50 * n);
  expect_clean(list);
  measured = result_cycle[gidx] - grant_cycle[gidx];
  spacing  = (alg == ALG_MATS_PLUS ? 2 : 4) * (alg == ALG_MARCH_SS ? rl - 1 : rl) * n;
  $display("INFO: transparent %s %0d words RL %0d: %0d cycles = %0dn + %0d, %0d operations, %0d idle",
           name, n, rl, measured, factor, measured - factor * n, sb.collars[gidx].ops_seen,
           sb.collars[gidx].idle_cycles);
  tb_check(measured <= factor * n + 32,
           $sformatf("transparent %s took %0d cycles, over %0dn + 32", name, measured, factor));
  tb_check(sb.collars[gidx].idle_cycles == spacing,
           $sformatf("transparent %s: %0d idle cycles, the spacing rule gives %0d", name,
                     sb.collars[gidx].idle_cycles, spacing));
endtask

task automatic test_transparent_cycles_16k();
  apb_regs.lock(8'h02);
  measure_16k(ALG_MATS_PLUS, "MATS+", 12);
  measure_16k(ALG_MARCH_CM, "March C-", 22);
endtask

task automatic test_transparent_cycles_16k_ss();
  apb_regs.lock(8'h02);
  measure_16k(ALG_MARCH_SS, "March SS", 38);
endtask

// ============================================================================
// Signature fail, then a session that is not transparent
// ============================================================================

// Stuck cells make the transparent pairs fail with one signature record
// each. The next session on the controller is not transparent and must run
// as release 1.0 does, with the signature registers cleared by START and the
// fails, records and repair held to the 1.0 checks.
task automatic test_transparent_then_normal();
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

`TB_TEST(transparent_single_port)
`TB_TEST(transparent_two_port)
`TB_TEST(transparent_dual_port)
`TB_TEST(transparent_user_program)
`TB_TEST(transparent_cycles_16k)
`TB_TEST(transparent_cycles_16k_ss)
`TB_TEST(transparent_then_normal)
