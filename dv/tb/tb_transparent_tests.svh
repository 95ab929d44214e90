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

`ifndef SNO_TB_PORTS_ONLY

// ============================================================================
// Read-back at grant after the power-up load
// ============================================================================

// One transparent run over the list. Every granted collar must read back
// its table entry as the load left it, so REPAIR_HELD stays set,
// repair_ready_o never falls and no REPAIR word moves.
task automatic held_run(session_cfg sessions[$], string what);
  logic [N-1:0] held_before;
  logic [N-1:0] held_after;
  table_words_t start_words [N];
  table_words_t end_words;
  collar_track  track;
  int unsigned  low_cycles;
  bit           watching;
  read_held(apb_regs, held_before);
  for (int g = 0; g < N; g++) read_entry(apb_regs, g, start_words[g]);
  tb_check(&held_before && repair_ready === 1'b1,
           $sformatf("%s: REPAIR_HELD %h, repair_ready_o %b before the run", what, held_before,
                     repair_ready));

  low_cycles = 0;
  watching   = 1'b1;
  fork
    while (watching) begin
      @(posedge clk);
      if (repair_ready !== 1'b1) low_cycles++;
    end
  join_none
  run_transparent(sessions, 1000000);
  expect_clean(sessions);
  watching = 1'b0;

  // Results
  foreach (sessions[s]) begin
    for (int k = 0; k < PER_CTRL; k++) begin
      if (!sessions[s].mask[k]) continue;
      track = sb.collars[sb.gidx_of(sessions[s].ctrl, k)];
      tb_check(track.result_seen && track.result.readback && track.result.held,
               $sformatf("%s: collar %0d.%0d RESULT readback %0d held %0d, the stage holds its table entry",
                         what, sessions[s].ctrl, k, track.result.readback, track.result.held));
    end
  end

  // Hub state
  read_held(apb_regs, held_after);
  tb_check(&held_after, $sformatf("%s: REPAIR_HELD %h after the run", what, held_after));
  tb_check(low_cycles == 0 && repair_ready === 1'b1,
           $sformatf("%s: repair_ready_o low for %0d cycles of the run", what, low_cycles));
  for (int g = 0; g < N; g++) begin
    read_entry(apb_regs, g, end_words);
    for (int w = 0; w < 4; w++) begin
      tb_check(end_words[w] == start_words[g][w],
               $sformatf("%s: REPAIR[%0d] word %0d is %h after the run, was %h", what, g, w,
                         end_words[w], start_words[g][w]));
    end
  end
endtask

task automatic test_transparent_unrepaired_held();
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
  tb_check(data[5:4] == 2'b10 && data[3:0] == ERR_NONE && repair_ready === 1'b1,
           $sformatf("FUSE_STATUS %h, repair_ready_o %b after the load", data, repair_ready));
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

`TB_TEST(transparent_unrepaired_held)

`endif
