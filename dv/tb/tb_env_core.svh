// ============================================================================
// tb_env_core.svh : sessions, result checks and environment monitors
// ============================================================================

// ============================================================================
// Waits and addresses
// ============================================================================

task wait_cycles(int unsigned count);
  repeat (count) @(posedge vif.clk);
endtask

function logic [15:0] hub(logic [11:0] offset);
  return {4'h0, offset};
endfunction

function logic [15:0] ctrl_reg(int unsigned ctrl, logic [11:0] offset);
  return reg_layer::ctrl_addr(ctrl, offset);
endfunction

task reset_all();
  vif.rst_n       = 1'b0;
  vif.por_run     = 1'b0;
  jtag.trst_n = 1'b0;
  jtag.tms    = 1'b1;
  jtag.tdi    = 1'b0;
  apb.req     = '0;
  wait_cycles(20);
  @(negedge vif.clk);
  vif.rst_n = 1'b1;
  jtag_port.reset();
  wait_repair_ready();
endtask

task wait_repair_ready();
  int unsigned waited;
  waited = 0;
  while (vif.repair_ready !== 1'b1 && waited < 200000) begin
    @(posedge vif.clk);
    waited++;
  end
  if (vif.repair_ready !== 1'b1) tb_fail("repair_ready_o not raised after reset");
endtask

// ============================================================================
// Sessions
// ============================================================================

task configure(reg_layer regs, session_cfg session);
  int unsigned ctrl;
  logic [31:0] data;
  ctrl = session.ctrl;
  regs.write(ctrl_reg(ctrl, CTRL_MASK), 32'(session.mask));
  regs.write(ctrl_reg(ctrl, CTRL_SESSION), {30'h0, session.transparent, session.scramble});
  regs.write(ctrl_reg(ctrl, CTRL_PAIR_COUNT), session.pairs.size());
  foreach (session.pairs[p]) begin
    regs.write(ctrl_reg(ctrl, CTRL_PAIR_BASE + 12'(4 * p)), pair_word(session.pairs[p]));
  end
  if (session.user_program.size() != 0) begin
    foreach (session.user_program[e]) regs.write(ctrl_reg(ctrl, CTRL_PROG_BASE + 12'(4 * e)), session.user_program[e]);
    regs.write(ctrl_reg(ctrl, CTRL_PROG_LEN), session.user_program.size());
    regs.write(ctrl_reg(ctrl, CTRL_PROG_COMMIT), 32'h1);
    regs.read(ctrl_reg(ctrl, CTRL_STATUS), data);
    tb_check(data[13:12] == PROG_COMMITTED, $sformatf("controller %0d program state %0d after commit",
                                                      ctrl, data[13:12]));
  end
endtask

task wait_done(reg_layer regs, logic [7:0] mask, longint max_cycles,
                         int unsigned poll_gap = 2000);
  logic [31:0] data;
  longint      start;
  start = vif.cycle;
  forever begin
    regs.read(hub(HUB_RUN_STATUS), data);
    if ((data[15:8] & mask) == mask && (data[7:0] & mask) == 8'h0) break;
    if (vif.cycle - start > max_cycles) begin
      tb_fail($sformatf("run of mask %h not done after %0d cycles, RUN_STATUS %h", mask, max_cycles,
                        data));
      break;
    end
    wait_cycles(poll_gap);
  end
`ifdef SNO_TB_PORTS_ONLY
  port_results(regs, mask);
`endif
endtask

task run_sessions(reg_layer regs, session_cfg sessions[$], longint max_cycles);
  logic [7:0] mask;
  mask = '0;
  foreach (sessions[i]) begin
    configure(regs, sessions[i]);
    sb.expect_session(sessions[i]);
    mask[sessions[i].ctrl] = 1'b1;
  end
`ifdef SNO_TB_PORTS_ONLY
  port_grant_entries(regs, mask);
`endif
  regs.write(hub(HUB_RUN_START), 32'(mask));
  wait_done(regs, mask, max_cycles);
endtask

function bit pair_na_expected(session_cfg session, int unsigned gidx);
  foreach (session.pairs[p]) begin
    if (session.pairs[p].main_b && CFG.collar[gidx].port_type == PORT_SP) return 1'b1;
  end
  return 1'b0;
endfunction

// Result register and sideband result of every collar of the mask
task check_results(reg_layer regs, session_cfg session);
  logic [31:0] data;
  int unsigned gidx;
  collar_track track;
  sno_result_t result;
  if (session.transparent) begin
    check_transparent_results(regs, session);
    return;
  end
  for (int k = 0; k < PER_CTRL; k++) begin
    if (!session.mask[k]) continue;
    gidx  = sb.gidx_of(session.ctrl, k);
    track = sb.collars[gidx];
    if (track.rom) begin
      check_rom_result(regs, track);
      continue;
    end
    if (track.cam) begin
      check_cam_result(regs, track);
      continue;
    end
    regs.read(ctrl_reg(session.ctrl, CTRL_RESULT_BASE + 12'(4 * k)), data);
    if (!track.result_seen) begin
      tb_fail($sformatf("collar %0d.%0d: no RESULT on the sideband", session.ctrl, k));
      continue;
    end
    result = track.result;
    $display("INFO: collar %0d.%0d verdict %0d bira %0d error %0d, %0d of %0d operations, %0d fails, grant to result %0d cycles",
             session.ctrl, k, result.verdict, result.bira, result.error, track.ops_seen,
             track.ops_expected, track.fails.size(), result_cycle[gidx] - grant_cycle[gidx]);
    tb_check(data[12:0] == {result.held, result.diagnostic, result.interact_na, result.pair_na,
                            result.error, result.bira, result.verdict},
             $sformatf("collar %0d.%0d: RESULT register %h differs from the sideband result",
                       session.ctrl, k, data));
    check_verdict(track, sno_verdict_e'(data[2:0]), sno_bira_e'(data[4:3]), sno_err_e'(data[8:5]));
    tb_check(data[9] == pair_na_expected(session, gidx),
             $sformatf("collar %0d.%0d: pair_na %0d", session.ctrl, k, data[9]));
    tb_check(data[10] == interact_na_expected(session, gidx),
             $sformatf("collar %0d.%0d: interact_na %0d", session.ctrl, k, data[10]));
    tb_check(data[11] == 1'b0, $sformatf("collar %0d.%0d: diagnostic set", session.ctrl, k));
    if (track.fails.size() != 0) check_alloc(regs, track);
    check_table_entry(regs, track);
    if (result.held) check_repair_held(regs, gidx);
  end
endtask

// A result with held marks its collar as holding the table entry
task check_repair_held(reg_layer regs, int unsigned gidx);
  logic [31:0] data;
  regs.read(hub(HUB_REPAIR_HELD_BASE + 12'(4 * (gidx / 32))), data);
  tb_check(data[gidx%32], $sformatf("collar %0d: REPAIR_HELD bit clear after a result with held",
                                    gidx));
endtask

// An interaction element on a single-port collar runs without its paired writes
function bit interact_na_expected(session_cfg session, int unsigned gidx);
  if (CFG.collar[gidx].port_type != PORT_SP) return 1'b0;
  foreach (session.pairs[p]) begin
    if (session.pairs[p].main_b) continue;
    if (session.pairs[p].alg == ALG_USER && program_interacts(session.user_program)) return 1'b1;
  end
  return 1'b0;
endfunction

// A PASS or FAIL result replaces the repair table entry of its collar, and
// any other result with held sets only the applied flag
task check_table_entry(reg_layer regs, collar_track track);
  logic [31:0] data;
  if (!track.result_seen || !track.table_known) return;
  for (int w = 0; w < 4; w++) begin
    regs.read(hub(HUB_REPAIR_BASE + 12'(16 * track.gidx + 4 * w)), data);
    tb_check(data == repair_word(track.table_entry, 2'(w)),
             $sformatf("collar %0d.%0d: REPAIR word %0d is %h after a %s result, the model gives %h",
                       track.ctrl, track.local_index, w, data, track.result.verdict.name(),
                       repair_word(track.table_entry, 2'(w))));
  end
endtask

task check_verdict(collar_track track, sno_verdict_e verdict, sno_bira_e bira,
                             sno_err_e error);
  string    name;
  bit       fixable;
  name    = $sformatf("collar %0d.%0d", track.ctrl, track.local_index);
  fixable = sb.collar_repairable(track.gidx);
  if (track.fails.size() == 0) begin
    tb_check(verdict == VERDICT_PASS, $sformatf("%s: verdict %s, expected PASS", name, verdict.name()));
    tb_check(bira == BIRA_REPAIRABLE, $sformatf("%s: clean memory with BIRA %s", name, bira.name()));
  end else begin
    tb_check(verdict == VERDICT_FAIL, $sformatf("%s: verdict %s with %0d predicted fails", name,
                                                verdict.name(), track.fails.size()));
    if (!fixable) begin
      tb_check(bira != BIRA_REPAIRABLE, $sformatf("%s: BIRA calls an unrepairable map REPAIRABLE",
                                                  name));
    end else if (expect_bira) begin
      tb_check(bira == BIRA_REPAIRABLE, $sformatf("%s: BIRA %s on a repairable map", name,
                                                  bira.name()));
    end
  end
  tb_check(error == ERR_NONE, $sformatf("%s: result error %s", name, error.name()));
endtask

// A REPAIRABLE allocation covers every failing cell with the spares that exist
task check_alloc(reg_layer regs, collar_track track);
  logic [31:0] words[4];
  bit          covered;
  int unsigned used_rows;
  int unsigned used_cols;
  for (int w = 0; w < 4; w++) begin
    regs.read(ctrl_reg(track.ctrl, CTRL_ALLOC_BASE + 12'(16 * track.local_index + 4 * w)), words[w]);
  end
  if (words[3][2:1] != BIRA_REPAIRABLE) return;
  used_rows = 0;
  used_cols = 0;
  for (int s = 0; s < 4; s++) begin
    if (words[s/2][16*(s%2)+12+:2] == SPARE_USED) begin
      used_rows++;
      tb_check(s < int'(CFG.spare_rows), $sformatf("ALLOC uses spare row %0d, which does not exist", s));
    end
  end
  for (int s = 0; s < 2; s++) begin
    if (words[2][16*s+8+:2] == SPARE_USED) begin
      used_cols++;
      tb_check(s < int'(CFG.spare_cols), $sformatf("ALLOC uses spare column %0d, which does not exist", s));
    end
  end
  foreach (track.cells[i]) begin
    covered = 1'b0;
    for (int s = 0; s < int'(CFG.spare_rows); s++) begin
      if (words[s/2][16*(s%2)+12+:2] == SPARE_USED && words[s/2][16*(s%2)+:12] == track.cells[i].row)
        covered = 1'b1;
    end
    for (int s = 0; s < int'(CFG.spare_cols); s++) begin
      if (words[2][16*s+8+:2] == SPARE_USED && words[2][16*s+:8] == track.cells[i].io) covered = 1'b1;
    end
    tb_check(covered, $sformatf("collar %0d.%0d: ALLOC leaves row %0d IO %0d uncovered", track.ctrl,
                                track.local_index, track.cells[i].row, track.cells[i].io));
  end
endtask

// Counters, then every record popped against the model, in order
task check_fifo(reg_layer regs, int unsigned ctrl);
  logic [31:0] count;
  logic [31:0] fails;
  logic [31:0] overflow;
  logic [31:0] pops;
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] expected;
  int unsigned total;
  int unsigned stored;
  total  = sb.fail_total(ctrl);
  stored = total < FIFO_DEPTH ? total : FIFO_DEPTH;
  regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), count);
  regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), fails);
  regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), overflow);
  regs.read(ctrl_reg(ctrl, CTRL_POP_COUNT), pops);
  tb_check(fails == total, $sformatf("controller %0d FAIL_COUNT %0d, model %0d", ctrl, fails, total));
  tb_check(count == stored, $sformatf("controller %0d FIFO_COUNT %0d, model %0d", ctrl, count, stored));
  tb_check(overflow == total - stored, $sformatf("controller %0d OVERFLOW_COUNT %0d, model %0d", ctrl,
                                                 overflow, total - stored));
  tb_check(pops == 0, $sformatf("controller %0d POP_COUNT %0d before any pop", ctrl, pops));
  tb_check(count + pops + overflow == fails,
           $sformatf("controller %0d: FIFO %0d + pops %0d + overflow %0d != fails %0d", ctrl, count,
                     pops, overflow, fails));
  for (int i = 0; i < int'(stored); i++) begin
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
    expected = fail_words(sb.ctrl_fails[ctrl][i]);
    if ({high, low} !== expected) begin
      tb_fail($sformatf("controller %0d record %0d:\n      seen     %s\n      expected %s", ctrl, i,
                        fail_string({high, low}), fail_string(expected)));
    end
  end
  regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
  regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
  tb_check(low == 0 && high == 0, $sformatf("controller %0d pop of an empty FIFO gave %h %h", ctrl,
                                            high, low));
  if (sb.sessions[ctrl] != null && (sb.sessions[ctrl].transparent || sb.sig_tracked[ctrl])) begin
    check_signatures(regs, ctrl);
  end
  if (sb.sig_tracked[ctrl]) check_sig_last(regs, ctrl);
  regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), count);
  regs.read(ctrl_reg(ctrl, CTRL_POP_COUNT), pops);
  regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), fails);
  regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), overflow);
  tb_check(count == 0 && pops == stored, $sformatf("controller %0d after pops: FIFO_COUNT %0d POP_COUNT %0d",
                                                   ctrl, count, pops));
  tb_check(count + pops + overflow == fails,
           $sformatf("controller %0d: FIFO %0d + pops %0d + overflow %0d != fails %0d", ctrl, count,
                     pops, overflow, fails));
endtask

function session_cfg one_collar(int unsigned ctrl, int unsigned local_index,
                                          pair_cfg_t pairs[$], bit scramble = 1'b1);
  session_cfg session;
  session          = new(ctrl);
  session.mask     = 16'(1) << local_index;
  session.pairs    = pairs;
  session.scramble = scramble;
  return session;
endfunction

task run_and_check(reg_layer regs, session_cfg session, longint max_cycles);
  session_cfg list[$];
  list.push_back(session);
  run_sessions(regs, list, max_cycles);
  check_results(regs, session);
  check_fifo(regs, session.ctrl);
endtask

// ============================================================================
// Transparent sessions
// ============================================================================

function session_cfg one_transparent(int unsigned ctrl, int unsigned local_index,
                                               pair_cfg_t pairs[$], bit scramble = 1'b1);
  session_cfg session;
  session             = one_collar(ctrl, local_index, pairs, scramble);
  session.transparent = 1'b1;
  return session;
endfunction

function pair_cfg_t intra_pair(sno_alg_e alg, int unsigned k, bit col_fast = 1'b0,
                                         bit main_b = 1'b0);
  return make_pair(alg, BG_INTRA, col_fast, main_b, k);
endfunction

// RESULT of every collar of a transparent session against the scoreboard.
// A granted collar compares its update stage with the table entry at grant,
// leaves the entry as it was and gets its verdict from the signatures.
task check_transparent_results(reg_layer regs, session_cfg session);
  logic [31:0]  data;
  logic [31:0]  words[4];
  int unsigned  gidx;
  collar_track  track;
  sno_result_t  result;
  sno_verdict_e verdict;
  string        name;
  for (int k = 0; k < PER_CTRL; k++) begin
    if (!session.mask[k]) continue;
    gidx  = sb.gidx_of(session.ctrl, k);
    track = sb.collars[gidx];
    name  = $sformatf("collar %0d.%0d", session.ctrl, k);
    if (track.rom) begin
      check_rom_result(regs, track);
      continue;
    end
    if (track.cam) begin
      check_cam_result(regs, track);
      continue;
    end
    regs.read(ctrl_reg(session.ctrl, CTRL_RESULT_BASE + 12'(4 * k)), data);
    verdict = sno_verdict_e'(data[2:0]);
    tb_check(data[13], $sformatf("%s: RESULT %h of a transparent session without transparent", name,
                                 data));
    if (track.denied) begin
      tb_check(verdict == VERDICT_DENIED && data[8:5] == track.deny_reason && !data[12] && !data[14],
               $sformatf("%s: RESULT %h after a DENY with %s", name, data, track.deny_reason.name()));
      continue;
    end
    if (!track.result_seen || track.tp == null) begin
      tb_fail($sformatf("%s: no RESULT on the sideband", name));
      continue;
    end
    result = track.result;
    $display("INFO: %s transparent verdict %s, %0d of %0d operations, %0d records, held %0d, grant to result %0d cycles",
             name, result.verdict.name(), track.ops_seen, track.ops_expected, track.tp.records.size(),
             result.held, result_cycle[gidx] - grant_cycle[gidx]);
    tb_check(data[14:0] == {result.readback, result.transparent, result.held, result.diagnostic,
                            result.interact_na, result.pair_na, result.error, result.bira,
                            result.verdict},
             $sformatf("%s: RESULT register %h differs from the sideband result", name, data));
    tb_check(data[4:3] == BIRA_NONE, $sformatf("%s: transparent RESULT with BIRA status %0d", name,
                                               data[4:3]));
    tb_check(!data[10] && !data[11], $sformatf("%s: transparent RESULT %h with interact_na or diagnostic",
                                              name, data));
    tb_check(data[9] == track.tp.pair_na, $sformatf("%s: pair_na %0d, the model gives %0d", name,
                                                    data[9], track.tp.pair_na));
    tb_check(track.tp.readback_fits(data[14]),
             $sformatf("%s: readback %0d, own_gnt %s seen before the abort was taken", name,
                       data[14], track.tp.readback_seen ? "was" : "was not"));
    tb_check(data[12] == (data[14] && track.tp.held_expected),
             $sformatf("%s: held %0d, the update stage at own_gnt %s the granted entry, applied included",
                       name, data[12], track.tp.held_expected ? "equals" : "differs from"));
    if (verdict == VERDICT_ABORTED) begin
      tb_check(data[8:5] == track.tp.abort_reason,
               $sformatf("%s: ABORTED with error %0d, first abort reason %s", name, data[8:5],
                         track.tp.abort_reason.name()));
    end else begin
      tb_check(verdict == track.tp.verdict_expected() && data[8:5] == ERR_NONE,
               $sformatf("%s: verdict %s error %0d, the model gives %s", name, verdict.name(),
                         data[8:5], track.tp.verdict_expected().name()));
    end

    // The table entry stays as granted, applied flag included, and only a
    // result with readback moves the held bit
    check_table_entry(regs, track);
    if (result.readback) begin
      regs.read(hub(HUB_REPAIR_HELD_BASE + 12'(4 * (gidx / 32))), data);
      tb_check(data[gidx%32] == result.held,
               $sformatf("%s: REPAIR_HELD bit %0d after a transparent RESULT with held %0d", name,
                         data[gidx%32], result.held));
    end
  end
endtask

// SIG_INFO, SIG_PRED and SIG_SEEN hold the first mismatching pair since START
task check_signatures(reg_layer regs, int unsigned ctrl);
  logic [31:0]             data;
  logic [31:0]             expected;
  logic [32*SIG_WORDS-1:0] predicted;
  logic [32*SIG_WORDS-1:0] seen;
  sig_record_t             first;
  first     = sb.sig_first[ctrl];
  predicted = first.valid ? first.predicted : '0;
  seen      = first.valid ? first.seen : '0;
  expected = 32'(sb.misr_w) << 16;
  if (first.valid) begin
    expected[0]     = 1'b1;
    expected[7:4]   = 4'(first.collar);
    expected[11:8]  = 4'(first.pair);
    expected[14:12] = 3'(first.bg);
  end
  regs.read_check(ctrl_reg(ctrl, CTRL_SIG_INFO), expected, $sformatf("controller %0d SIG_INFO", ctrl));
  for (int w = 0; w < int'(SIG_WORDS); w++) begin
    regs.read_check(ctrl_reg(ctrl, CTRL_SIG_PRED_BASE + 12'(4 * w)),
                    predicted[32*w+:32],
                    $sformatf("controller %0d SIG_PRED[%0d]", ctrl, w));
    regs.read_check(ctrl_reg(ctrl, CTRL_SIG_SEEN_BASE + 12'(4 * w)),
                    seen[32*w+:32],
                    $sformatf("controller %0d SIG_SEEN[%0d]", ctrl, w));
  end
endtask

// ============================================================================
// ROM collars
// ============================================================================

// RESULT, ALLOC, repair table entry and held bit of a ROM collar. The tests
// start from a clean power-up load, which sets every held bit.
task check_rom_result(reg_layer regs, collar_track track);
  logic [31:0]  data;
  logic [31:0]  word;
  logic [31:0]  expected;
  sno_verdict_e verdict;
  string        name;
  name = $sformatf("collar %0d.%0d", track.ctrl, track.local_index);
  regs.read(ctrl_reg(track.ctrl, CTRL_RESULT_BASE + 12'(4 * track.local_index)), data);
  verdict = sno_verdict_e'(data[2:0]);
  if (track.denied) begin
    tb_check(verdict == VERDICT_DENIED && data[8:5] == track.deny_reason,
             $sformatf("%s: ROM RESULT %h after a DENY with %s", name, data, track.deny_reason.name()));
    return;
  end
  if (!track.result_seen) begin
    tb_fail($sformatf("%s: no RESULT of the ROM on the sideband", name));
    return;
  end
  $display("INFO: %s ROM verdict %s error %s, %0d of %0d reads, signature %h, image gives %h, grant to result %0d cycles",
           name, track.result.verdict.name(), track.result.error.name(), track.rom_reads,
           2 * track.geo.depth, track.rom_seen, track.rom_good,
           result_cycle[track.gidx] - grant_cycle[track.gidx]);
  expected        = '0;
  expected[2:0]   = track.result.verdict;
  expected[4:3]   = BIRA_NONE;
  expected[8:5]   = track.result.error;
  expected[13]    = track.session.transparent;
  tb_check(data[14:0] == expected[14:0],
           $sformatf("%s: ROM RESULT register %h, expected %h", name, data, expected));
  if (verdict != VERDICT_ABORTED) begin
    tb_check(verdict == sb.rom_verdict_expected(track) && track.rom_compared,
             $sformatf("%s: ROM verdict %s, the model gives %s", name, verdict.name(),
                       sb.rom_verdict_expected(track).name()));
  end
  for (int w = 0; w < 4; w++) begin
    regs.read(ctrl_reg(track.ctrl, CTRL_ALLOC_BASE + 12'(16 * track.local_index + 4 * w)), word);
    tb_check(word == repair_word(track.granted_entry, 2'(w)),
             $sformatf("%s: ALLOC word %0d is %h, the granted entry gives %h", name, w, word,
                       repair_word(track.granted_entry, 2'(w))));
  end
  check_table_entry(regs, track);
  for (int w = 0; w < 4; w++) begin
    regs.read(hub(HUB_REPAIR_BASE + 12'(16 * track.gidx + 4 * w)), word);
    if (w < 3) tb_check(word == 0, $sformatf("%s: ROM repair entry word %0d is %h, spares not FREE",
                                             name, w, word));
    else tb_check(word[2:1] == BIRA_NONE, $sformatf("%s: ROM repair entry status %0d", name, word[2:1]));
  end
  regs.read(hub(HUB_REPAIR_HELD_BASE + 12'(4 * (track.gidx / 32))), word);
  tb_check(word[track.gidx%32], $sformatf("%s: REPAIR_HELD bit of the ROM clear after its RESULT", name));
  if (track.session.transparent && verdict == VERDICT_FAIL) begin
    regs.read(hub(HUB_INT_STATUS), word);
    tb_check(word[INT_TRANSP_FAIL], $sformatf("%s: transparent ROM FAIL without INT_STATUS TRANSP_FAIL", name));
  end
endtask

// ============================================================================
// CAM collars
// ============================================================================

// RESULT, ALLOC, repair table entry and held bit of a CAM collar. The tests
// start from a clean power-up load, which sets every held bit.
task check_cam_result(reg_layer regs, collar_track track);
  logic [31:0]  data;
  logic [31:0]  word;
  logic [31:0]  expected;
  sno_verdict_e verdict;
  string        name;
  name = $sformatf("collar %0d.%0d", track.ctrl, track.local_index);
  regs.read(ctrl_reg(track.ctrl, CTRL_RESULT_BASE + 12'(4 * track.local_index)), data);
  verdict = sno_verdict_e'(data[2:0]);
  if (track.denied) begin
    tb_check(verdict == VERDICT_DENIED && data[8:5] == track.deny_reason,
             $sformatf("%s: CAM RESULT %h after a DENY with %s", name, data, track.deny_reason.name()));
    return;
  end
  if (!track.result_seen) begin
    tb_fail($sformatf("%s: no RESULT of the CAM on the sideband", name));
    return;
  end
  $display("INFO: %s CAM %0dx%0d SL %0d verdict %s error %s pair_na %0d, %0d of %0d operations, %0d searches, %0d records, %0d responses checked on the test bus, grant to result %0d cycles",
           name, track.geo.depth, track.geo.width, track.geo.latency, track.result.verdict.name(),
           track.result.error.name(), track.result.pair_na, track.ops_seen, track.ops_expected,
           track.cam_searches, track.fails.size(), track.cam_raw_checked,
           result_cycle[track.gidx] - grant_cycle[track.gidx]);
  expected      = '0;
  expected[2:0] = track.result.verdict;
  expected[4:3] = BIRA_NONE;
  expected[8:5] = track.result.error;
  expected[9]   = track.cam_na;
  expected[13]  = track.session.transparent;
  tb_check(data[14:0] == expected[14:0],
           $sformatf("%s: CAM RESULT register %h, expected %h", name, data, expected));
  if (verdict != VERDICT_ABORTED) begin
    tb_check(verdict == (track.cam_na ? VERDICT_PASS : sb.cam_verdict_expected(track)),
             $sformatf("%s: CAM verdict %s with %0d predicted records", name, verdict.name(),
                       track.fails.size()));
  end
  for (int w = 0; w < 4; w++) begin
    regs.read(ctrl_reg(track.ctrl, CTRL_ALLOC_BASE + 12'(16 * track.local_index + 4 * w)), word);
    tb_check(word == repair_word(track.granted_entry, 2'(w)),
             $sformatf("%s: ALLOC word %0d is %h, the granted entry gives %h", name, w, word,
                       repair_word(track.granted_entry, 2'(w))));
  end
  check_table_entry(regs, track);
  for (int w = 0; w < 4; w++) begin
    regs.read(hub(HUB_REPAIR_BASE + 12'(16 * track.gidx + 4 * w)), word);
    if (w < 3) tb_check(word == 0, $sformatf("%s: CAM repair entry word %0d is %h, spares not FREE",
                                             name, w, word));
    else tb_check(word[2:1] == BIRA_NONE, $sformatf("%s: CAM repair entry status %0d", name, word[2:1]));
  end
  regs.read(hub(HUB_REPAIR_HELD_BASE + 12'(4 * (track.gidx / 32))), word);
  tb_check(word[track.gidx%32], $sformatf("%s: REPAIR_HELD bit of the CAM clear after its RESULT", name));
endtask

// Global index of the CAM collar of the given rank
function int unsigned cam_collar(int unsigned rank);
  for (int g = 0; g < N; g++) begin
    if (CFG.collar[g].port_type != PORT_CAM) continue;
    if (rank == 0) return g;
    rank--;
  end
  tb_fail("the build has too few CAM collars for the test");
  return 0;
endfunction

// SIG_LAST_INFO and SIG_LAST describe the last compared signature pass
task check_sig_last(reg_layer regs, int unsigned ctrl);
  logic [31:0]             expected;
  logic [32*SIG_WORDS-1:0] seen;
  sig_last_t               last;
  last     = sb.sig_last[ctrl];
  expected = '0;
  seen     = '0;
  if (last.valid) begin
    expected[0]    = 1'b1;
    expected[1]    = last.mismatch;
    expected[7:4]  = 4'(last.collar);
    expected[11:8] = 4'(last.pair);
    seen           = last.seen;
  end
  regs.read_check(ctrl_reg(ctrl, CTRL_SIG_LAST_INFO), expected,
                  $sformatf("controller %0d SIG_LAST_INFO", ctrl));
  for (int w = 0; w < int'(SIG_WORDS); w++) begin
    regs.read_check(ctrl_reg(ctrl, CTRL_SIG_LAST_BASE + 12'(4 * w)), seen[32*w+:32],
                    $sformatf("controller %0d SIG_LAST[%0d]", ctrl, w));
  end
endtask

// Global index of the ROM collar of the given rank, or the first collar
function int unsigned rom_collar(int unsigned rank);
  for (int g = 0; g < N; g++) begin
    if (CFG.collar[g].port_type != PORT_ROM) continue;
    if (rank == 0) return g;
    rank--;
  end
  tb_fail("the build has too few ROM collars for the test");
  return 0;
endfunction

function int unsigned rom_ctrl_mask();
  int unsigned mask;
  mask = 0;
  for (int g = 0; g < N; g++) if (CFG.collar[g].port_type == PORT_ROM) mask |= 1 << (g / PER_CTRL);
  return mask;
endfunction

task rom_read_sig(int unsigned ctrl, logic [11:0] base, output sig_t value);
  logic [31:0]             word;
  logic [32*SIG_WORDS-1:0] words;
  for (int w = 0; w < int'(SIG_WORDS); w++) begin
    apb_regs.read(ctrl_reg(ctrl, base + 12'(4 * w)), word);
    words[32*w+:32] = word;
  end
  value = sig_t'(words);
endtask

// SIG_LAST of a ROM pass, and SIG_INFO, SIG_PRED and SIG_SEEN after a mismatch
task rom_check_sig(int unsigned ctrl, int unsigned local_index, bit mismatch, sig_t predicted,
                   sig_t seen, string what);
  logic [31:0] data;
  sig_t        value;
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_SIG_LAST_INFO),
                      32'h1 | (32'(mismatch) << 1) | (32'(local_index) << 4),
                      {what, ": SIG_LAST_INFO"});
  rom_read_sig(ctrl, CTRL_SIG_LAST_BASE, value);
  tb_check(value == seen, $sformatf("%s: SIG_LAST %h, the model gives %h", what, value, seen));
  apb_regs.read(ctrl_reg(ctrl, CTRL_SIG_INFO), data);
  if (!mismatch) begin
    tb_check(data[15:0] == 0, $sformatf("%s: SIG_INFO %h without a mismatch", what, data));
    return;
  end
  tb_check(data[15:0] == (16'h1 | 16'(local_index << 4)),
           $sformatf("%s: SIG_INFO %h, expected valid, collar %0d, pair 0, background 0", what, data,
                     local_index));
  rom_read_sig(ctrl, CTRL_SIG_PRED_BASE, value);
  tb_check(value == predicted, $sformatf("%s: SIG_PRED %h, the model's signature of the image is %h",
                                         what, value, predicted));
  rom_read_sig(ctrl, CTRL_SIG_SEEN_BASE, value);
  tb_check(value == seen, $sformatf("%s: SIG_SEEN %h, the model gives %h", what, value, seen));
endtask

task rom_check_last_clear(int unsigned ctrl, string what);
  sig_t value;
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_SIG_LAST_INFO), 32'h0, {what, ": SIG_LAST_INFO"});
  rom_read_sig(ctrl, CTRL_SIG_LAST_BASE, value);
  tb_check(value == '0, $sformatf("%s: SIG_LAST %h with no pass compared", what, value));
endtask

task rom_wait_reads(int unsigned gidx, int unsigned count, string what);
  longint limit;
  limit = vif.cycle + 100000;
  while (!(sb.collars[gidx].granted && sb.collars[gidx].rom_reads >= count) && vif.cycle < limit) begin
    @(posedge vif.clk);
  end
  tb_check(sb.collars[gidx].granted && sb.collars[gidx].rom_reads >= count,
           $sformatf("%s: collar %0d made %0d of %0d reads", what, gidx, sb.collars[gidx].rom_reads,
                     count));
endtask

task rom_wait_granted(int unsigned gidx, string what);
  longint limit;
  limit = vif.cycle + 100000;
  while (!sb.collars[gidx].granted && vif.cycle < limit) @(posedge vif.clk);
  tb_check(sb.collars[gidx].granted, $sformatf("%s: collar %0d not granted", what, gidx));
endtask

task rom_wait_result(int unsigned gidx, string what);
  longint limit;
  limit = vif.cycle + 100000;
  while (!sb.collars[gidx].result_seen && vif.cycle < limit) @(posedge vif.clk);
  tb_check(sb.collars[gidx].result_seen, $sformatf("%s: no RESULT of collar %0d", what, gidx));
endtask

function fault_desc_t fault_at(fault_kind_e kind, int unsigned row, int unsigned column);
  fault_desc_t desc;
  desc.kind             = kind;
  desc.row              = row;
  desc.column           = column;
  desc.aggressor_row    = 0;
  desc.aggressor_column = 0;
  desc.rising           = 1'b0;
  desc.value            = 1'b0;
  return desc;
endfunction

// ============================================================================
// Tests
// ============================================================================

task test_mats(reg_layer regs);
  session_cfg  session;
  logic [31:0] data;
  regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID register");
  regs.lock(8'h01);
  regs.read_check(hub(HUB_LOCK_STATUS), regs.port.source == SRC_JTAG ? 32'h1 : 32'h2, "LOCK_STATUS",
                  32'h3);
  session = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)});
  client_traffic[1] = 1'b1;
  client_traffic[2] = 1'b1;
  run_and_check(regs, session, 200000);
  tb_check(sb.collars[0].ops_seen == 5 * 1536, $sformatf("MATS+ issued %0d operations, expected %0d",
                                                         sb.collars[0].ops_seen, 5 * 1536));
  regs.read(ctrl_reg(0, CTRL_STATUS), data);
  tb_check(data[1:0] == 2'd3 || data[1:0] == 2'd0, $sformatf("controller 0 state %0d after the run",
                                                             data[1:0]));
  tb_check(client_grants[1] > 0, "no functional grant on collar 0.1 during the run");
endtask

task start_session(reg_layer regs, session_cfg session);
  configure(regs, session);
  sb.expect_session(session);
  regs.write(hub(HUB_RUN_START), 32'(1 << session.ctrl));
endtask

// Launches one ACCESS and waits for its result with the expected tag
task jtag_result(output sno_access_out_t captured);
  int unsigned polls;
  polls = 0;
  do begin
    repeat (2) jtag_port.clock_tms(1'b0);
    jtag_port.access_scan(1'b1, 1'b0, '0, '0, captured);
    polls++;
  end while (captured.status == ST_PENDING && polls < jtag_port.max_polls);
endtask

task check_after_abort(int unsigned gidx, int offset, logic [31:0] entry_before,
                                 ref int unsigned outcomes[5]);
  logic [31:0]  data;
  sno_verdict_e verdict;
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * 8)), data);
  verdict = sno_verdict_e'(data[2:0]);
  if (verdict <= VERDICT_DENIED) outcomes[verdict]++;
  case (verdict)
    VERDICT_PASS:    tb_check(sb.collars[gidx].result_seen, "PASS without a RESULT");
    VERDICT_ABORTED: tb_check(data[8:5] == ERR_ABORTED && data[12] == sb.collars[gidx].result.held,
                              $sformatf("offset %0d: ABORTED with error %0d held %0d", offset, data[8:5], data[12]));
    VERDICT_DENIED:  tb_check(data[8:5] == ERR_ABORTED && !data[12], $sformatf("offset %0d: DENIED with error %0d held %0d", offset, data[8:5], data[12]));
    default:         tb_fail($sformatf("offset %0d: RESULT %h after an abort", offset, data));
  endcase
  apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, "WEIGHT_SUM after an abort");
  apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 12)), data);
  if (verdict == VERDICT_PASS) begin
    tb_check(data[2:1] == BIRA_REPAIRABLE,
             $sformatf("offset %0d: repair entry word 3 %h after a PASS result, status not REPAIRABLE",
                       offset, data));
  end else if (verdict == VERDICT_ABORTED) begin
    tb_check(data == (entry_before | 32'(sb.collars[gidx].result.held)),
             $sformatf("offset %0d: repair entry word 3 %h changed to %h by an ABORTED result with held %0d",
                       offset, entry_before, data, sb.collars[gidx].result.held));
  end else begin
    tb_check(data == entry_before, $sformatf("offset %0d: repair entry word 3 %h changed to %h by an %s result",
                                             offset, entry_before, data, verdict.name()));
  end
  tb_check(vif.quiesce_req[gidx] == 1'b0, "quiesce request left high after an abort");
  tb_check(!admit_open[0] && !grant_open[0], "sideband exchange left open after an abort");
endtask


// ============================================================================
// Port monitor
// ============================================================================

// The hub raises a quiesce request only for an admitted collar and sends
// its GRANT after the acknowledge, with the table entry read before
// RUN_START. The request falls in the cycle after the RESULT, whose fields
// are read back over the registers once the run is done.
sno_repair_t  port_entry      [N];
bit           port_granted    [N];
bit           port_result_due [N];
logic [N-1:0] quiesce_req_q;
logic [N-1:0] quiesce_ack_q;

task watch_ports();
  forever begin
    @(posedge vif.clk or negedge vif.rst_n);
    if (!vif.rst_n) begin
      if (sb != null) sb.reset();
      foreach (port_granted[g]) begin
        port_granted[g]    = 1'b0;
        port_result_due[g] = 1'b0;
      end
      quiesce_req_q = '0;
      quiesce_ack_q = '0;
    end else if (sb != null) begin
      sb.cycle = vif.cycle;
      for (int g = 0; g < N; g++) begin
        if (vif.quiesce_req[g] && !quiesce_req_q[g] && !sb.collars[g].expected) begin
          tb_fail($sformatf("collar %0d.%0d: quiesce request outside its session", g / PER_CTRL,
                            g % PER_CTRL));
        end
        if (vif.quiesce_req[g] && vif.quiesce_ack[g] && !quiesce_ack_q[g] && !port_granted[g] &&
            sb.collars[g].expected) begin
          tb_check(vif.busy === 1'b1, $sformatf("collar %0d.%0d: busy_o low at the grant", g / PER_CTRL,
                                            g % PER_CTRL));
          port_granted[g] = 1'b1;
          grant_cycle[g]  = vif.cycle;
          grants++;
          sb.on_grant(g / PER_CTRL, g % PER_CTRL, port_entry[g]);
        end
        if (!vif.quiesce_req[g] && port_granted[g]) begin
          port_granted[g]    = 1'b0;
          port_result_due[g] = 1'b1;
          result_cycle[g]    = vif.cycle;
          results++;
        end
      end
      quiesce_req_q = vif.quiesce_req;
      quiesce_ack_q = vif.quiesce_ack;
    end
  end
endtask

function sno_repair_t port_words_entry(logic [31:0] words[4]);
  sno_repair_t entry;
  entry = '0;
  for (int s = 0; s < MAX_SPARE_ROWS; s++) begin
    entry.rows[s].row   = words[s/2][16*(s%2)+:12];
    entry.rows[s].state = sno_spare_e'(words[s/2][16*(s%2)+12+:2]);
  end
  for (int s = 0; s < MAX_SPARE_COLS; s++) begin
    entry.cols[s].io    = words[2][16*s+:8];
    entry.cols[s].state = sno_spare_e'(words[2][16*s+8+:2]);
  end
  entry.applied = words[3][0];
  entry.status  = sno_bira_e'(words[3][2:1]);
  return entry;
endfunction

// Table entries of the collars about to run, which their GRANTs will carry
task port_grant_entries(reg_layer regs, logic [7:0] mask);
  logic [31:0] words[4];
  for (int c = 0; c < NUM_CTRL; c++) begin
    if (!mask[c]) continue;
    for (int k = 0; k < PER_CTRL; k++) begin
      for (int w = 0; w < 4; w++) regs.read(hub(HUB_REPAIR_BASE + 12'(16 * (c * PER_CTRL + k) + 4 * w)), words[w]);
      port_entry[c*PER_CTRL+k] = port_words_entry(words);
    end
  end
endtask

// RESULT register and ALLOC entry of every collar released since the start
task port_results(reg_layer regs, logic [7:0] mask);
  logic [31:0] data;
  logic [31:0] words[4];
  sno_result_t result;
  int unsigned gidx;
  for (int c = 0; c < NUM_CTRL; c++) begin
    if (!mask[c]) continue;
    for (int k = 0; k < PER_CTRL; k++) begin
      gidx = c * PER_CTRL + k;
      if (!port_result_due[gidx]) continue;
      port_result_due[gidx] = 1'b0;
      regs.read(ctrl_reg(c, CTRL_RESULT_BASE + 12'(4 * k)), data);
      for (int w = 0; w < 4; w++) regs.read(ctrl_reg(c, CTRL_ALLOC_BASE + 12'(16 * k + 4 * w)), words[w]);
      result             = '0;
      result.verdict     = sno_verdict_e'(data[2:0]);
      result.bira        = sno_bira_e'(data[4:3]);
      result.error       = sno_err_e'(data[8:5]);
      result.pair_na     = data[9];
      result.interact_na = data[10];
      result.diagnostic  = data[11];
      result.held        = data[12];
      result.transparent = data[13];
      result.readback    = data[14];
      result.repair      = port_words_entry(words);
      sb.on_result(c, k, result);
    end
  end
endtask


// ============================================================================
// Outputs from X
// ============================================================================

task port_check_outputs(string when);
  tb_check(!$isunknown(jtag.tdo), {"tdo_o unknown ", when});
  tb_check(!$isunknown(jtag.tdo_en), {"tdo_en_o unknown ", when});
  tb_check(!$isunknown(apb.rsp), {"apb_rsp_o unknown ", when});
  tb_check(!$isunknown(vif.otp_req), {"otp_req_o unknown ", when});
  tb_check(!$isunknown(vif.irq), {"irq_o unknown ", when});
  tb_check(!$isunknown(vif.busy), {"busy_o unknown ", when});
  tb_check(!$isunknown(vif.error), {"error_o unknown ", when});
  tb_check(!$isunknown(vif.repair_ready), {"repair_ready_o unknown ", when});
  for (int g = 0; g < N; g++) begin
    tb_check(!$isunknown(vif.fn_rsp[g]), $sformatf("fn_rsp_o[%0d] unknown %s", g, when));
    tb_check(!$isunknown(vif.quiesce_req[g]), $sformatf("quiesce_req_o[%0d] unknown %s", g, when));
    tb_check(!$isunknown(vif.mem_req[g]), $sformatf("mem_req_o[%0d] unknown %s", g, when));
  end
endtask

function logic [31:0] port_config_word();
  return {16'h0, CFG.ring_stages, CFG.spare_cols, CFG.spare_rows, CFG.collars_per_ctrl, CFG.num_ctrl};
endfunction

// One controller's collars in order, each released before the next is granted
task port_check_order(session_cfg session);
  int unsigned previous;
  bit          seen;
  seen = 1'b0;
  for (int k = 0; k < PER_CTRL; k++) begin
    int unsigned gidx;
    if (!session.mask[k]) continue;
    gidx = session.ctrl * PER_CTRL + k;
    if (seen) begin
      tb_check(grant_cycle[gidx] > result_cycle[previous],
               $sformatf("collar %0d granted at cycle %0d, before collar %0d was released at %0d",
                         gidx, grant_cycle[gidx], previous, result_cycle[previous]));
    end
    previous = gidx;
    seen     = 1'b1;
  end
endtask
