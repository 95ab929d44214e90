// ============================================================================
// tb_tests.svh : top-level tests, selected by +test=NAME
// ============================================================================

// ============================================================================
// Environment
// ============================================================================

jtag_driver  jtag_port;
apb_driver   apb_port;
reg_layer    jtag_regs;
reg_layer    apb_regs;
string       test_name;
bit          expect_bira;
longint      watchdog_cycles;

task automatic wait_cycles(int unsigned count);
  repeat (count) @(posedge clk);
endtask

function automatic logic [15:0] hub(logic [11:0] offset);
  return {4'h0, offset};
endfunction

function automatic logic [15:0] ctrl_reg(int unsigned ctrl, logic [11:0] offset);
  return reg_layer::ctrl_addr(ctrl, offset);
endfunction

task automatic reset_all();
  rst_n       = 1'b0;
  por_run     = 1'b0;
  jtag.trst_n = 1'b0;
  jtag.tms    = 1'b1;
  jtag.tdi    = 1'b0;
  apb.req     = '0;
  wait_cycles(20);
  @(negedge clk);
  rst_n = 1'b1;
  jtag_port.reset();
  wait_repair_ready();
endtask

task automatic wait_repair_ready();
  int unsigned waited;
  waited = 0;
  while (repair_ready !== 1'b1 && waited < 200000) begin
    @(posedge clk);
    waited++;
  end
  if (repair_ready !== 1'b1) tb_fail("repair_ready_o not raised after reset");
endtask

// ============================================================================
// Sessions
// ============================================================================

task automatic configure(reg_layer regs, session_cfg session);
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

task automatic wait_done(reg_layer regs, logic [7:0] mask, longint max_cycles,
                         int unsigned poll_gap = 2000);
  logic [31:0] data;
  longint      start;
  start = cycle;
  forever begin
    regs.read(hub(HUB_RUN_STATUS), data);
    if ((data[15:8] & mask) == mask && (data[7:0] & mask) == 8'h0) break;
    if (cycle - start > max_cycles) begin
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

task automatic run_sessions(reg_layer regs, session_cfg sessions[$], longint max_cycles);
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

function automatic bit pair_na_expected(session_cfg session, int unsigned gidx);
  foreach (session.pairs[p]) begin
    if (session.pairs[p].main_b && CFG.collar[gidx].port_type == PORT_SP) return 1'b1;
  end
  return 1'b0;
endfunction

// Result register and sideband result of every collar of the mask
task automatic check_results(reg_layer regs, session_cfg session);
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
task automatic check_repair_held(reg_layer regs, int unsigned gidx);
  logic [31:0] data;
  regs.read(hub(HUB_REPAIR_HELD_BASE + 12'(4 * (gidx / 32))), data);
  tb_check(data[gidx%32], $sformatf("collar %0d: REPAIR_HELD bit clear after a result with held",
                                    gidx));
endtask

// An interaction element on a single-port collar runs without its paired writes
function automatic bit interact_na_expected(session_cfg session, int unsigned gidx);
  if (CFG.collar[gidx].port_type != PORT_SP) return 1'b0;
  foreach (session.pairs[p]) begin
    if (session.pairs[p].main_b) continue;
    if (session.pairs[p].alg == ALG_USER && program_interacts(session.user_program)) return 1'b1;
  end
  return 1'b0;
endfunction

// A PASS or FAIL result replaces the repair table entry of its collar, and
// any other result with held sets only the applied flag
task automatic check_table_entry(reg_layer regs, collar_track track);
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

task automatic check_verdict(collar_track track, sno_verdict_e verdict, sno_bira_e bira,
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
task automatic check_alloc(reg_layer regs, collar_track track);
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
task automatic check_fifo(reg_layer regs, int unsigned ctrl);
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
  if (sb.sessions[ctrl] != null && sb.sessions[ctrl].transparent) check_signatures(regs, ctrl);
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

function automatic session_cfg one_collar(int unsigned ctrl, int unsigned local_index,
                                          pair_cfg_t pairs[$], bit scramble = 1'b1);
  session_cfg session;
  session          = new(ctrl);
  session.mask     = 16'(1) << local_index;
  session.pairs    = pairs;
  session.scramble = scramble;
  return session;
endfunction

task automatic run_and_check(reg_layer regs, session_cfg session, longint max_cycles);
  session_cfg list[$];
  list.push_back(session);
  run_sessions(regs, list, max_cycles);
  check_results(regs, session);
  check_fifo(regs, session.ctrl);
endtask

// ============================================================================
// Transparent sessions
// ============================================================================

function automatic session_cfg one_transparent(int unsigned ctrl, int unsigned local_index,
                                               pair_cfg_t pairs[$], bit scramble = 1'b1);
  session_cfg session;
  session             = one_collar(ctrl, local_index, pairs, scramble);
  session.transparent = 1'b1;
  return session;
endfunction

function automatic pair_cfg_t intra_pair(sno_alg_e alg, int unsigned k, bit col_fast = 1'b0,
                                         bit main_b = 1'b0);
  return make_pair(alg, BG_INTRA, col_fast, main_b, k);
endfunction

// RESULT of every collar of a transparent session against the scoreboard.
// A granted collar compares its update stage with the table entry at grant,
// leaves the entry as it was and gets its verdict from the signatures.
task automatic check_transparent_results(reg_layer regs, session_cfg session);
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
task automatic check_signatures(reg_layer regs, int unsigned ctrl);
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

function automatic fault_desc_t fault_at(fault_kind_e kind, int unsigned row, int unsigned column);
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

task automatic test_mats(reg_layer regs);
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

task automatic test_jtag_mats();
  logic [31:0] idcode;
  jtag_port.read_idcode(idcode);
  tb_check(idcode == IDCODE_VALUE, $sformatf("IDCODE %h", idcode));
  test_mats(jtag_regs);
endtask

task automatic test_apb_mats();
  test_mats(apb_regs);
endtask

task automatic test_faults_mats();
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

task automatic test_march_geometries();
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

task automatic test_cycles_16k();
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

task automatic test_last_addr_1536();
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

task automatic test_overflow();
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

task automatic test_quiesce_timeout_rerun();
  session_cfg  session;
  session_cfg  list[$];
  logic [31:0] data;
  int unsigned ops_at_drop;
  int unsigned ops_after;
  apb_regs.lock(8'h01);
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'd300);
  session = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)});
  list.push_back(session);
  configure(apb_regs, session);
  sb.expect_session(session);
  apb_regs.write(hub(HUB_RUN_START), 32'h1);

  // Drop the acknowledge in the middle of element 1 and never return it
  while (sb.collars[0].ops_seen < 1536 + 700) @(posedge clk);
  client_drop_back[0] = 0;
  client_drop_ack[0]  = 1'b1;
  @(posedge clk);
  ops_at_drop = sb.collars[0].ops_seen;
  wait_done(apb_regs, 8'h01, 20000, 200);
  ops_after = sb.collars[0].ops_seen - ops_at_drop;
  $display("MEASURE: %0d operations reached the macro after the acknowledge fell", ops_after);
  tb_check(ops_after <= 16, $sformatf("%0d operations after the acknowledge fell", ops_after));
  tb_check(sb.collars[0].result_seen && sb.collars[0].result.verdict == VERDICT_ABORTED &&
           sb.collars[0].result.error == ERR_QUIESCE_TIMEOUT,
           $sformatf("result verdict %0d error %0d, expected ABORTED with QUIESCE_TIMEOUT",
                     sb.collars[0].result.verdict, sb.collars[0].result.error));
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE), data);
  tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == ERR_QUIESCE_TIMEOUT,
           $sformatf("RESULT[0] %h", data));
  apb_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(data[16], $sformatf("RUN_STATUS %h has no error bit for controller 0", data));
  apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
  tb_check(data[11:8] == ERR_QUIESCE_TIMEOUT, $sformatf("STATUS session error %0d", data[11:8]));
  apb_regs.read_check(hub(HUB_REPAIR_BASE + 12'hC), 32'h1,
                      "repair entry after an aborted collar that held it, applied alone set");
  apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, "WEIGHT_SUM after the abort");
  wait_cycles(4);
  tb_check(quiesce_req[0] == 1'b0, "quiesce request still high after the result");

  // Clean rerun
  wait_cycles(20);
  session = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)});
  run_and_check(apb_regs, session, 200000);
endtask

task automatic test_budget();
  session_cfg  list[$];
  session_cfg  session;
  logic [31:0] data;
  int unsigned big;
  int unsigned first;
  int unsigned second;
  big    = sb.gidx_of(1, 0);
  first  = sb.gidx_of(2, 3);
  second = sb.gidx_of(3, 0);
  apb_regs.lock(8'h0E);

  // Weight above the budget
  apb_regs.write(hub(HUB_BUDGET), 32'(CFG.collar[big].weight - 1));
  budget_model = int'(CFG.collar[big].weight) - 1;
  session = one_collar(1, 0, '{make_pair(ALG_MATS_PLUS)});
  list.push_back(session);
  configure(apb_regs, session);
  sb.expect_session(session);
  apb_regs.write(hub(HUB_RUN_START), 32'h2);
  wait_done(apb_regs, 8'h02, 50000, 200);
  apb_regs.read(ctrl_reg(1, CTRL_RESULT_BASE), data);
  tb_check(data[2:0] == VERDICT_DENIED && data[8:5] == ERR_BUDGET && !data[12],
           $sformatf("RESULT %h, expected DENIED with BUDGET and held clear", data));
  tb_check(sb.collars[big].denied && sb.collars[big].deny_reason == ERR_BUDGET, "no DENY with BUDGET on the sideband");
  tb_check(sb.collars[big].ops_seen == 0, "denied collar was tested");

  // The denial is the session error
  apb_regs.read_check(ctrl_reg(1, CTRL_STATUS), {20'h0, 4'(ERR_BUDGET), 8'h03},
                      "STATUS after a denied session", 32'h0000_0F03);
  apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0002_0200, "RUN_STATUS after a denied session");
  apb_regs.read_check(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_ERROR),
                      "INT_STATUS after a denied session", 32'(1 << INT_RUN_ERROR));

  // Two controllers under a budget that admits one collar at a time
  apb_regs.write(hub(HUB_BUDGET), 32'(CFG.collar[first].weight));
  budget_model = int'(CFG.collar[first].weight);
  tb_check(CFG.collar[second].weight <= CFG.collar[first].weight &&
           CFG.collar[second].weight + CFG.collar[first].weight > CFG.collar[first].weight,
           "budget test collars do not fit the plan");
  list.delete();
  list.push_back(one_collar(2, 3, '{make_pair(ALG_MATS_PLUS)}));
  list.push_back(one_collar(3, 0, '{make_pair(ALG_MATS_PLUS)}));
  foreach (list[i]) begin
    configure(apb_regs, list[i]);
    sb.expect_session(list[i]);
  end
  apb_regs.write(hub(HUB_RUN_START), 32'h0C);
  wait_cycles(50);
  apb_regs.write(hub(HUB_BUDGET), 32'hFFFF, ST_BUSY);

  // Configuration of a running controller
  apb_regs.read_check(ctrl_reg(3, CTRL_STATUS), 32'h1, "STATUS of a running controller", 32'h3);
  apb_regs.write(ctrl_reg(3, CTRL_PAIR_COUNT), 32'h2, ST_BUSY);
  apb_regs.write(ctrl_reg(3, CTRL_PROG_LEN), 32'h3, ST_BUSY);
  apb_regs.read_check(ctrl_reg(3, CTRL_PAIR_COUNT), 32'h1, "PAIR_COUNT after a write while running");
  apb_regs.read_check(ctrl_reg(3, CTRL_PROG_LEN), 32'h0, "PROG_LEN after a write while running");
  wait_done(apb_regs, 8'h0C, 400000);
  foreach (list[i]) begin
    check_results(apb_regs, list[i]);
    check_fifo(apb_regs, list[i].ctrl);
  end
  tb_check(grant_cycle[second] > result_cycle[first] || grant_cycle[first] > result_cycle[second],
           "the two collars were granted at once");
  apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, "WEIGHT_SUM after the run");
endtask

task automatic test_locks();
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
  tb_check(irq == 1'b0, "irq_o high before the force");
  jtag_regs.lock(8'h01, 8'h00, 1'b1);
  jtag_regs.read_check(hub(HUB_LOCK_STATUS), 32'h1, "LOCK_STATUS after the force");
  jtag_regs.read_check(hub(HUB_LOCK_EVENT), 32'h1, "LOCK_EVENT after the force");
  jtag_regs.read_check(hub(HUB_INT_STATUS), 32'(1 << INT_LOCK_FORCED), "INT_STATUS after the force",
                       32'(1 << INT_LOCK_FORCED));
  wait_cycles(4);
  tb_check(irq == 1'b1, "irq_o low after a forced lock with the enable set");
  tb_check(error == 1'b0, "error_o high for LOCK_FORCED alone");
  apb_regs.write(ctrl_reg(0, CTRL_MASK), 32'h1, ST_LOCK);
  jtag_regs.write(ctrl_reg(0, CTRL_MASK), 32'h3);
  apb_regs.read_check(ctrl_reg(0, CTRL_MASK), 32'h3, "MASK written by the new owner");
  apb_regs.write(hub(HUB_LOCK_EVENT), 32'h1);
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_LOCK_FORCED));
  apb_regs.read_check(hub(HUB_LOCK_EVENT), 32'h0, "LOCK_EVENT after clear");
  wait_cycles(4);
  tb_check(irq == 1'b0, "irq_o high after the clear");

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

task automatic start_session(reg_layer regs, session_cfg session);
  configure(regs, session);
  sb.expect_session(session);
  regs.write(hub(HUB_RUN_START), 32'(1 << session.ctrl));
endtask

// Launches one ACCESS and waits for its result with the expected tag
task automatic jtag_result(output sno_access_out_t captured);
  int unsigned polls;
  polls = 0;
  do begin
    repeat (2) jtag_port.clock_tms(1'b0);
    jtag_port.access_scan(1'b1, 1'b0, '0, '0, captured);
    polls++;
  end while (captured.status == ST_PENDING && polls < jtag_port.max_polls);
endtask

task automatic test_resets();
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
  while (sb.collars[0].ops_seen < 3000) @(posedge clk);
  @(negedge clk);
  rst_n = 1'b0;
  wait_cycles(5);
  fork
    apb_regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID in the first cycle after the core reset");
  join_none
  @(negedge clk);
  rst_n = 1'b1;
  wait fork;
  tb_check(apb_port.last_wait_states >= 1, "APB access after reset without a wait state");
  tb_check(quiesce_req == '0, "quiesce requests high after the core reset");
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
        repeat (54) @(posedge tck);
        @(negedge tck);
        #(0.5 + 3.0 * step);
        rst_n = 1'b0;
        #6 rst_n = 1'b1;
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
  while (sb.collars[0].ops_seen < 2000) @(posedge clk);
  jtag_port.access_scan(1'b0, 1'b1, ctrl_reg(1, CTRL_DIAG_STOP), 32'h5, captured);
  @(negedge tck);
  jtag.trst_n = 1'b0;
  @(negedge tck);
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

// Abort swept across the grant and across the result of a small collar
task automatic test_abort_cross();
  session_cfg  session;
  logic [31:0] data;
  int unsigned gidx;
  int unsigned outcomes[5];
  logic [31:0] entry;
  gidx = sb.gidx_of(0, 8);
  apb_regs.lock(8'h01);
  session = one_collar(0, 8, '{make_pair(ALG_MATS_PLUS)});
  client_ack_delay[gidx] = 40;

  for (int offset = 20; offset < 80; offset += 3) begin
    apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 12)), entry);
    start_session(apb_regs, session);
    wait (quiesce_req[gidx] === 1'b1);
    wait_cycles(offset);
    apb_regs.write(hub(HUB_RUN_ABORT), 32'h1);
    wait_done(apb_regs, 8'h01, 20000, 50);
    check_after_abort(gidx, offset, entry, outcomes);
  end

  client_ack_delay[gidx] = 4;
  for (int offset = 300; offset < 400; offset += 5) begin
    apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 12)), entry);
    start_session(apb_regs, session);
    wait (grant_open[0] === 1'b1);
    wait_cycles(offset);
    apb_regs.write(hub(HUB_RUN_ABORT), 32'h1);
    wait_done(apb_regs, 8'h01, 20000, 50);
    check_after_abort(gidx, offset, entry, outcomes);
  end
  $display("MEASURE: abort outcomes denied %0d aborted %0d pass %0d", outcomes[VERDICT_DENIED],
           outcomes[VERDICT_ABORTED], outcomes[VERDICT_PASS]);
  tb_check(outcomes[VERDICT_ABORTED] > 0 && outcomes[VERDICT_PASS] > 0,
           "the abort sweep never crossed a result");
endtask

task automatic check_after_abort(int unsigned gidx, int offset, logic [31:0] entry_before,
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
  tb_check(quiesce_req[gidx] == 1'b0, "quiesce request left high after an abort");
  tb_check(!admit_open[0] && !grant_open[0], "sideband exchange left open after an abort");
endtask

// Repairable and unrepairable maps against the exhaustive allocator
task automatic test_bira_mats();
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

// Register traffic and FIFO pops with flits corrupted on the ring
task automatic test_ring_corrupt();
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
  tb_check(error === 1'b1 && irq === 1'b1, "error_o or irq_o low after a LINK error");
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

// Each test runs in its own process, so that the simulator compiles it as a
// function of its own rather than one function holding every test.
event tests_start;
bit   test_found;

`define TB_TEST(name) \
  initial begin \
    @(tests_start); \
    if (test_name == `"name`") begin \
      test_found = 1'b1; \
      test_``name(); \
      finish_test(); \
    end \
  end

`include "tb_program_tests.svh"
`include "tb_repair_tests.svh"
`include "tb_robust_tests.svh"
`include "tb_diag_tests.svh"
`ifndef SNO_TB_PORTS_ONLY
`include "tb_sideband_tests.svh"
`endif
`include "tb_sweep_tests.svh"
`ifndef SNO_TB_PORTS_ONLY
`include "tb_readback_tests.svh"
`include "tb_review2_tests.svh"
`endif
`include "tb_mask_tests.svh"
`include "tb_transparent_tests.svh"
`include "tb_transparent_abort_tests.svh"
`include "tb_transparent_client_tests.svh"
`include "tb_infield_tests.svh"
`include "tb_transparent_boundary_tests.svh"
`include "tb_transparent_cutoff_tests.svh"
`include "tb_transparent_fault_tests.svh"
`include "tb_pause_start_tests.svh"
`include "tb_mutant_tests.svh"
`include "tb_ring_retry_tests.svh"

// ============================================================================
// Main
// ============================================================================

initial begin
  // Reset falls after time zero, so that a random start state sees an edge
  rst_n       = 1'b1;
  por_run     = 1'b0;
  cycle       = 0;
  junk_word   = {DATA_W{1'b1}};
  jtag.trst_n = 1'b0;
  jtag.tms    = 1'b1;
  jtag.tdi    = 1'b0;
  apb.req     = '0;
  foreach (client_ack_delay[i]) begin
    client_ack_delay[i] = 4;
    client_traffic[i]   = 1'b0;
  end
  test_found  = 1'b0;
  if (!$value$plusargs("test=%s", test_name)) test_name = "jtag_mats";
  if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 4000000;
  if ($test$plusargs("no_junk")) junk_enable = 1'b0;

  sb = new(CFG);
  foreach (sb.collars[i]) begin
    sb.collars[i].mem = new(sb.collars[i].geo);
    sb.collars[i].mem.randomize_contents();
  end
  jtag_port = new(jtag);
  apb_port  = new(apb);
  jtag_regs = new(jtag_port);
  apb_regs  = new(apb_port);

  #0.5;
  reset_all();
  $display("INFO: test %s starts at cycle %0d", test_name, cycle);
  -> tests_start;
  wait_cycles(1);
  if (!test_found) begin
    tb_fail($sformatf("unknown test %s", test_name));
    finish_test();
  end
end

`TB_TEST(jtag_mats)
`TB_TEST(apb_mats)
`TB_TEST(faults_mats)
`TB_TEST(march_geometries)
`TB_TEST(cycles_16k)
`TB_TEST(last_addr_1536)
`TB_TEST(overflow)
`TB_TEST(quiesce_timeout_rerun)
`TB_TEST(budget)
`TB_TEST(locks)
`TB_TEST(resets)
`TB_TEST(bira_mats)
`TB_TEST(ring_corrupt)
`TB_TEST(abort_cross)
`TB_TEST(user_programs)
`TB_TEST(port_interaction)
`TB_TEST(fuse_load)
`TB_TEST(power_on_run)
`TB_TEST(robustness)
`TB_TEST(fail_one_in_three)
`TB_TEST(diag_stop)
`TB_TEST(diag_restart)
`TB_TEST(diag_repeat)
`TB_TEST(diag_restart_bira)
`TB_TEST(mask_faults)
`TB_TEST(abort_after_repair)
`TB_TEST(scramble_both_ways)
`TB_TEST(sweep)
`ifndef SNO_TB_PORTS_ONLY
`TB_TEST(readback_clean)
`TB_TEST(readback_chain_faults)
`TB_TEST(readback_reload)
`TB_TEST(readback_test_run)
`TB_TEST(readback_fuse_ctrl)
`TB_TEST(readback_power_on_run)
`TB_TEST(sideband_cross)
`TB_TEST(watchdog_quiesce)
`TB_TEST(watchdog_ring)
`TB_TEST(run_lock_race)
`TB_TEST(held_readback)
`TB_TEST(abort_before_own)
`TB_TEST(abort_final)
`TB_TEST(reload_keeps_held)
`endif

task automatic finish_test();
  wait_cycles(10);
  if (tb_errors == 0) $display("PASS: %s", test_name);
  else begin
    $display("FAIL: %s with %0d errors", test_name, tb_errors);
    $error("test %s failed", test_name);
  end
  $finish;
endtask

// Cycle watchdog
initial begin
  wait (watchdog_cycles != 0);
  wait (cycle >= watchdog_cycles);
  tb_fail($sformatf("watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles));
  $display("FAIL: %s", test_name);
  $error("watchdog");
  $finish;
end
