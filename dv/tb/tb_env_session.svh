// ============================================================================
// tb_env_session.svh : programs, diagnosis, masks, sweeps and robustness helpers
// ============================================================================

// ============================================================================
// Program helpers
// ============================================================================

task write_program(reg_layer regs, int unsigned ctrl, word_list_t prog,
                             int unsigned length);
  foreach (prog[e]) regs.write(ctrl_reg(ctrl, CTRL_PROG_BASE + 12'(4 * e)), prog[e]);
  regs.write(ctrl_reg(ctrl, CTRL_PROG_LEN), length);
endtask

task expect_program_state(reg_layer regs, int unsigned ctrl, sno_prog_state_e state,
                                    sno_reject_e reason, string what);
  logic [31:0] data;
  regs.read(ctrl_reg(ctrl, CTRL_STATUS), data);
  tb_check(data[13:12] == state && (state != PROG_REJECTED || data[16:14] == reason),
           $sformatf("%s: STATUS %h gives prog state %0d reason %0d, expected %s %s", what, data,
                     data[13:12], data[16:14], state.name(), reason.name()));
endtask

// Commit against the loader model, which must agree with the reason the
// case was written for
task commit_case(reg_layer regs, int unsigned ctrl, word_list_t prog,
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
task expect_illegal_program(reg_layer regs, int unsigned ctrl, string what);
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

// Operation count of every collar, passes included
task check_ops(session_cfg session, string what);
  collar_track track;
  for (int k = 0; k < PER_CTRL; k++) begin
    if (!session.mask[k]) continue;
    track = sb.collars[sb.gidx_of(session.ctrl, k)];
    tb_check(track.ops_expected != 0 && track.ops_seen == track.ops_expected * (track.passes + 1),
             $sformatf("%s: collar %0d.%0d issued %0d operations, expected %0d x %0d passes", what,
                       session.ctrl, k, track.ops_seen, track.ops_expected, track.passes + 1));
  end
endtask

int unsigned robust_sessions;
int unsigned robust_correct;
int unsigned robust_reported;
longint      robust_worst;
bit          session_reported;
int unsigned fuse_damaged;

// One access. A corruption during it must be answered, by data or by a
// reported error, within the bound.
task robust_access(reg_layer regs, bit write, logic [15:0] addr, logic [31:0] wdata,
                             output sno_status_e status, output logic [31:0] rdata);
  int unsigned logged;
  longint      latency;
  logged = corrupt_log.size();
  regs.port.access(write, addr, wdata, status, rdata);
  if (corrupt_log.size() > logged) begin
    latency = vif.cycle - corrupt_log[logged];
    if (latency > robust_worst) robust_worst = latency;
    tb_check(latency <= ERROR_BOUND, $sformatf("access to %h ended %0d cycles after a corrupted flit",
                                               addr, latency));
  end
  if (status != ST_OK) begin
    session_reported = 1'b1;
    tb_check(!regs.port.exact_status || status == ST_LINK || status == ST_NOT_READY,
             $sformatf("%s access to %h under corruption ended with %s", regs.source_name(), addr,
                       status.name()));
    tb_check(rdata == 0, $sformatf("access to %h refused with data %h", addr, rdata));
  end
endtask

// Writes and plain reads are safe to repeat
task robust_write(reg_layer regs, logic [15:0] addr, logic [31:0] data, output bit ok);
  sno_status_e status;
  logic [31:0] rdata;
  ok = 1'b0;
  for (int attempt = 0; attempt < 4 && !ok; attempt++) begin
    robust_access(regs, 1'b1, addr, data, status, rdata);
    ok = status == ST_OK;
  end
endtask

task robust_read(reg_layer regs, logic [15:0] addr, output logic [31:0] data,
                           output bit ok);
  sno_status_e status;
  ok = 1'b0;
  for (int attempt = 0; attempt < 4 && !ok; attempt++) begin
    robust_access(regs, 1'b0, addr, '0, status, data);
    ok = status == ST_OK;
  end
endtask

// Unused pair entries written and read back, so the ring carries more packets
task register_traffic(reg_layer regs, int unsigned ctrl, int unsigned count);
  logic [31:0] shadow[3];
  bit          known[3];
  logic [31:0] value;
  logic [31:0] data;
  sno_status_e status;
  int unsigned index;
  known = '{default: 1'b0};
  for (int i = 0; i < int'(count); i++) begin
    index = $urandom_range(2);
    value = pair_word(make_pair(sno_alg_e'($urandom_range(3)), sno_bg_e'($urandom_range(5)),
                                1'($urandom_range(1)), 1'($urandom_range(1)), $urandom_range(8)));
    if ($urandom_range(1)) begin
      robust_access(regs, 1'b1, ctrl_reg(ctrl, CTRL_PAIR_BASE + 12'(4 * (index + 1))), value, status,
                    data);
      shadow[index] = value;
      known[index]  = status == ST_OK;
    end else begin
      robust_access(regs, 1'b0, ctrl_reg(ctrl, CTRL_PAIR_BASE + 12'(4 * (index + 1))), '0, status,
                    data);
      if (status == ST_OK) begin
        tb_check(!known[index] || data == shadow[index],
                 $sformatf("controller %0d PAIR[%0d] read %h, wrote %h", ctrl, index + 1, data,
                           shadow[index]));
        shadow[index] = data;
        known[index]  = 1'b1;
      end
    end
  end
endtask

// ============================================================================
// Power-up with damaged fuse copies
// ============================================================================

task robust_power_up(fuse_model model);
  logic [31:0]   image[];
  otp_copy_t     copy;
  otp_copy_t     other;
  sno_repair_t   entry;
  int unsigned   records;
  int unsigned   gidx;
  int unsigned   damage;
  macro_geometry geo;
  otp_clear();
  records = $urandom_range(6, 2);
  for (int slot = 0; slot < int'(records); slot++) begin
    gidx  = $urandom_range(N - 1);
    geo   = sb.collars[gidx].geo;
    entry = '0;
    if ($urandom_range(2) != 0) begin
      entry.rows[0].row   = ROW_W'($urandom_range(geo.rows - 1));
      entry.rows[0].state = SPARE_USED;
    end else begin
      entry.cols[0].io    = BIT_W'($urandom_range(geo.width - 1));
      entry.cols[0].state = SPARE_USED;
    end
    copy   = record_copy(entry, gidx);
    damage = $urandom_range(19);
    if (damage < 10) otp_put(slot, copy, copy);
    else if (damage < 14) begin
      if (damage[0]) otp_put(slot, flip_bit(copy, $urandom_range(127)), copy);
      else otp_put(slot, copy, flip_bit(copy, $urandom_range(127)));
    end else if (damage < 16) begin
      otp_put(slot, flip_bit(copy, $urandom_range(127)), flip_bit(copy, $urandom_range(127)));
    end else if (damage < 18) begin
      otp_put(slot, copy, '{default: '0});
    end else begin
      entry.rows[0].row = entry.rows[0].row ^ 12'h1;
      other             = record_copy(entry, gidx);
      otp_put(slot, copy, other);
    end
    if (damage >= 10) fuse_damaged++;
  end
  otp_image(image);
  model.load(image);

  power_up(1'b0);
  robust_sessions++;
  if (ready_cycle - release_cycle > robust_worst) robust_worst = ready_cycle - release_cycle;
  check_fuse_load(apb_regs, model, $sformatf("power-up %0d", robust_sessions));
  if (model.fuse_error) robust_reported++;
  else robust_correct++;
  apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);
  apb_regs.lock(8'h03);
  jtag_regs.lock(8'h0C);
endtask

// ============================================================================
// One March session
// ============================================================================

task robust_session(int unsigned ctrl, int unsigned picks[$]);
  reg_layer    regs;
  session_cfg  session;
  pair_cfg_t   pair;
  collar_track track;
  fail_rec_t   expected_fails[$];
  logic [31:0] data;
  logic [31:0] high;
  logic [31:0] pops_before;
  bit          ok;
  bit          configured;
  int unsigned errors_before;
  int unsigned gidx;
  int unsigned stored;
  int unsigned next_record;
  regs             = ctrl < 2 ? apb_regs : jtag_regs;
  session_reported = 1'b0;
  errors_before    = tb_errors;

  // Collars, pair and planted faults
  session      = new(ctrl);
  session.mask = '0;
  for (int i = 0; i < 2; i++) session.mask[picks[$urandom_range(picks.size() - 1)]] = 1'b1;
  pair = make_pair($urandom_range(1) ? ALG_MATS_PLUS : ALG_MARCH_CM, sno_bg_e'($urandom_range(4)),
                   1'($urandom_range(1)));
  session.pairs    = '{pair};
  session.scramble = 1'($urandom_range(1));
  for (int k = 0; k < PER_CTRL; k++) begin
    if (!session.mask[k]) continue;
    gidx = sb.gidx_of(ctrl, k);
    sb.collars[gidx].mem.clear_faults();
    if ($urandom_range(1)) begin
      sb.collars[gidx].mem.add_fault(fault_at($urandom_range(1) ? FAULT_SA1 : FAULT_SA0,
                                              $urandom_range(sb.collars[gidx].geo.rows - 1),
                                              $urandom_range(sb.collars[gidx].geo.width *
                                                             sb.collars[gidx].geo.mux - 1)));
    end
  end

  // Configuration over the ring
  configured = 1'b1;
  robust_write(regs, ctrl_reg(ctrl, CTRL_MASK), 32'(session.mask), ok);
  configured &= ok;
  robust_write(regs, ctrl_reg(ctrl, CTRL_SESSION), 32'(session.scramble), ok);
  configured &= ok;
  robust_write(regs, ctrl_reg(ctrl, CTRL_PAIR_COUNT), 32'h1, ok);
  configured &= ok;
  robust_write(regs, ctrl_reg(ctrl, CTRL_PAIR_BASE), pair_word(pair), ok);
  configured &= ok;
  register_traffic(regs, ctrl, 40);
  robust_sessions++;
  if (!configured) begin
    robust_reported++;
    return;
  end

  // Run, then results and records against the model
  sb.expect_session(session);
  regs.write(hub(HUB_RUN_START), 32'(1 << ctrl));
  wait_done(regs, 8'(1 << ctrl), 400000, 500);
  for (int k = 0; k < PER_CTRL; k++) begin
    if (!session.mask[k]) continue;
    track = sb.collars[sb.gidx_of(ctrl, k)];
    robust_read(regs, ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * k)), data, ok);
    if (!ok) continue;
    if (!track.result_seen) begin
      tb_fail($sformatf("collar %0d.%0d: no RESULT on the sideband", ctrl, k));
      continue;
    end
    tb_check(data[11:0] == {track.result.diagnostic, track.result.interact_na,
                            track.result.pair_na, track.result.error, track.result.bira,
                            track.result.verdict},
             $sformatf("collar %0d.%0d: RESULT %h differs from the sideband result", ctrl, k, data));
    check_verdict(track, sno_verdict_e'(data[2:0]), sno_bira_e'(data[4:3]), sno_err_e'(data[8:5]));
  end

  expected_fails = sb.ctrl_fails[ctrl];
  stored         = expected_fails.size() < FIFO_DEPTH ? expected_fails.size() : FIFO_DEPTH;
  robust_read(regs, ctrl_reg(ctrl, CTRL_FAIL_COUNT), data, ok);
  if (ok) tb_check(data == expected_fails.size(), $sformatf("controller %0d FAIL_COUNT %0d, model %0d",
                                                            ctrl, data, expected_fails.size()));
  robust_read(regs, ctrl_reg(ctrl, CTRL_FIFO_COUNT), data, ok);
  if (ok) tb_check(data == stored, $sformatf("controller %0d FIFO_COUNT %0d, model %0d", ctrl, data,
                                             stored));

  // A pop that ends in an error may have executed; POP_COUNT tells
  next_record = 0;
  while (next_record < stored) begin
    sno_status_e status;
    robust_read(regs, ctrl_reg(ctrl, CTRL_POP_COUNT), pops_before, ok);
    if (!ok) break;
    robust_access(regs, 1'b0, ctrl_reg(ctrl, CTRL_FIFO_POP), '0, status, data);
    if (status == ST_OK) begin
      robust_read(regs, ctrl_reg(ctrl, CTRL_FIFO_HIGH), high, ok);
      if (ok && {high, data} !== fail_words(expected_fails[next_record])) begin
        tb_fail($sformatf("controller %0d record %0d:\n      seen     %s\n      expected %s", ctrl,
                          next_record, fail_string({high, data}),
                          fail_string(fail_words(expected_fails[next_record]))));
      end
      next_record++;
    end else begin
      robust_read(regs, ctrl_reg(ctrl, CTRL_POP_COUNT), data, ok);
      if (!ok) break;
      if (data != pops_before) next_record++;
    end
  end

  if (session_reported) robust_reported++;
  else if (tb_errors == errors_before) robust_correct++;
endtask

task diag_wait_state(reg_layer regs, int unsigned ctrl, logic [1:0] state,
                               int unsigned max_reads);
  bit          ok;
  logic [31:0] data;
  regs.poll(ctrl_reg(ctrl, CTRL_STATUS), 32'h3, 32'(state), max_reads, ok, data);
  tb_check(ok, $sformatf("controller %0d never reached state %0d, STATUS %h", ctrl, state, data));
endtask

// Plants a fault and returns the word and bit that it hits
function diag_cell_t diag_plant(macro_model mem, fault_kind_e kind, int unsigned row,
                                          int unsigned column);
  diag_cell_t victim;
  mem.add_fault(fault_at(kind, row, column));
  mem.geo.cell_of(row, column, victim.addr, victim.bit_index);
  victim.kind = kind == FAULT_SA0 ? DIAG_CELL_SA0 : (kind == FAULT_SA1 ? DIAG_CELL_SA1 : DIAG_CELL_FLIP);
  return victim;
endfunction

// Records of one uninterrupted pass over the cells, in issue order. A flip
// cell fails every read and is intermittent, a stuck cell fails the reads
// that expect the other value.
function void diag_predict(session_cfg session, int unsigned local_index,
                                     diag_cell_t cells[$], ref diag_record_t records[$]);
  march_gen     gen;
  exp_op_t      op;
  fail_rec_t    rec;
  diag_record_t entry;
  bit           expected_bit;
  bit           fails;
  gen = new(sb.collars[sb.gidx_of(session.ctrl, local_index)].geo, session, local_index);
  records.delete();
  while (!gen.done) begin
    void'(gen.next(op));
    if (op.we) continue;
    foreach (cells[c]) begin
      if (cells[c].addr != op.addr) continue;
      expected_bit = op.data[cells[c].bit_index];
      unique case (cells[c].kind)
        DIAG_CELL_SA0: fails = expected_bit != 1'b0;
        DIAG_CELL_SA1: fails = expected_bit != 1'b1;
        default:       fails = 1'b1;
      endcase
      if (!fails) continue;
      rec.row          = op.row;
      rec.position     = op.position;
      rec.first_bit    = cells[c].bit_index;
      rec.last_bit     = cells[c].bit_index;
      rec.bit_count    = 1;
      rec.collar       = local_index;
      rec.element      = op.element;
      rec.op_index     = op.op_index;
      rec.pair         = op.pair;
      rec.bg           = op.bg;
      rec.port_b       = op.port_b;
      rec.intermittent = cells[c].kind == DIAG_CELL_FLIP;
      entry.words      = fail_words(rec);
      entry.element    = op.element;
      entry.sweep      = op.sweep;
      records.push_back(entry);
    end
  end
endfunction

// Pops count records and compares them with expected[first..]
task diag_pop_compare(reg_layer regs, int unsigned ctrl, diag_record_t expected[$],
                                int unsigned first, int unsigned count, string what);
  logic [31:0] low;
  logic [31:0] high;
  for (int unsigned i = 0; i < count; i++) begin
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
    if (first + i >= expected.size()) begin
      tb_fail($sformatf("%s record %0d: %s, none expected", what, i, fail_string({high, low})));
    end else if ({high, low} !== expected[first+i].words) begin
      tb_fail($sformatf("%s record %0d:\n      seen     %s\n      expected %s", what, i,
                        fail_string({high, low}), fail_string(expected[first+i].words)));
    end
  end
endtask

// Operations of March C- before a position, from its element table
function int unsigned diag_march_cm_ops_before(int unsigned element, int unsigned sweep,
                                                         int unsigned op_index, int unsigned depth);
  int unsigned ops_of[6] = '{1, 2, 2, 2, 2, 1};
  bit          down_of[6] = '{0, 0, 0, 1, 1, 0};
  int unsigned total;
  total = 0;
  for (int unsigned e = 0; e < element; e++) total += ops_of[e] * depth;
  total += ops_of[element] * (down_of[element] ? depth - 1 - sweep : sweep) + op_index;
  return total;
endfunction

// The scoreboard stops following a collar whose operations leave its
// model, which a replay or repeated reads do. The predictions of these
// tests take its place.
function void diag_unwatch(int unsigned gidx);
  sb.collars[gidx].mismatches = sb.mismatch_limit;
endfunction

// ============================================================================
// Redundancy analysis across a restart
// ============================================================================

// Allocation of an uninterrupted first pass over the cells, from the model
function void diag_bira_predict(session_cfg session, int unsigned local_index,
                                          diag_cell_t cells[$], sno_repair_t granted,
                                          bira_model model);
  march_gen      gen;
  exp_op_t       op;
  word_t         diff;
  macro_geometry geo;
  geo = sb.collars[sb.gidx_of(session.ctrl, local_index)].geo;
  gen = new(geo, session, local_index);
  model.start(granted);
  while (!gen.done) begin
    void'(gen.next(op));
    if (op.we) continue;
    diff = '0;
    foreach (cells[c]) begin
      if (cells[c].addr != op.addr) continue;
      unique case (cells[c].kind)
        DIAG_CELL_SA0: diff[cells[c].bit_index] = op.data[cells[c].bit_index] != 1'b0;
        DIAG_CELL_SA1: diff[cells[c].bit_index] = op.data[cells[c].bit_index] != 1'b1;
        default:       diff[cells[c].bit_index] = 1'b1;
      endcase
    end
    if (diff != '0) model.fail(op.addr >> geo.mux_bits, diff);
  end
  model.finish();
endfunction

function sno_repair_t diag_words_entry(diag_entry_t words);
  sno_repair_t entry;
  entry         = copy_entry('{words[0], words[1], words[2], 32'h0});
  entry.applied = words[3][0];
  entry.status  = sno_bira_e'(words[3][2:1]);
  return entry;
endfunction

function diag_entry_t diag_entry_words(sno_repair_t entry);
  diag_entry_t words;
  for (int w = 0; w < 4; w++) words[w] = repair_word(entry, 2'(w));
  return words;
endfunction

function string diag_entry_string(diag_entry_t words);
  return $sformatf("%h %h %h %h", words[3], words[2], words[1], words[0]);
endfunction

task diag_read_entry(reg_layer regs, logic [15:0] base, output diag_entry_t words);
  for (int w = 0; w < 4; w++) regs.read(base + 16'(4 * w), words[w]);
endtask

bit     sweep_tested  [N];
bit     sweep_shared  [NUM_CTRL];
bit     sweep_fits    [N];
longint sweep_cost    [N];

// ============================================================================
// Choices
// ============================================================================

function longint sweep_ops(int unsigned gidx, pair_cfg_t pairs[$]);
  longint total;
  total = 0;
  foreach (pairs[p]) begin
    if (pairs[p].main_b && CFG.collar[gidx].port_type == PORT_SP) continue;
    total += longint'(ops_per_word(builtin_elements(pairs[p].alg))) *
             longint'(CFG.collar[gidx].depth);
  end
  return total;
endfunction

function pair_cfg_t sweep_pair(sno_alg_e alg, bit allow_b);
  return make_pair(alg, sno_bg_e'($urandom_range(int'(BG_INTRA))), 1'($urandom_range(1)),
                   allow_b && $urandom_range(3) == 0, $urandom_range(INTRA_MAX));
endfunction

// A March algorithm drawn from those that let the deepest collar of the
// build run with the bit-write-enable test within the limit, or from all
function sno_alg_e sweep_alg();
  sno_alg_e  algs[3];
  sno_alg_e  fitting[$];
  pair_cfg_t pairs[$];
  int        deepest;
  algs    = '{ALG_MATS_PLUS, ALG_MARCH_CM, ALG_MARCH_SS};
  deepest = 0;
  for (int g = 0; g < N; g++) if (CFG.collar[g].depth > CFG.collar[deepest].depth) deepest = g;
  foreach (algs[a]) begin
    pairs = '{make_pair(algs[a]), make_pair(ALG_BWE)};
    if (sweep_ops(deepest, pairs) <= SWEEP_OPS_LIMIT) fitting.push_back(algs[a]);
  end
  if (fitting.size() == 0) foreach (algs[a]) fitting.push_back(algs[a]);
  return fitting[$urandom_range(fitting.size() - 1)];
endfunction

function session_cfg sweep_session(int unsigned ctrl, bit [15:0] mask, pair_cfg_t pairs[$],
                                             bit scramble);
  session_cfg session;
  session          = new(ctrl);
  session.mask     = mask;
  session.pairs    = pairs;
  session.scramble = scramble;
  return session;
endfunction

// Collars that hold the extremes of those the session can afford: least
// and greatest depth and width, and the first collar of every read latency
function void sweep_extremes(ref bit chosen[N]);
  int deepest;
  int shallowest;
  int widest;
  int narrowest;
  bit latency_seen[4];
  deepest    = -1;
  shallowest = -1;
  widest     = -1;
  narrowest  = -1;
  foreach (latency_seen[l]) latency_seen[l] = 1'b0;
  for (int g = 0; g < N; g++) begin
    chosen[g] = 1'b0;
    if (!sweep_fits[g]) continue;
    if (deepest < 0 || CFG.collar[g].depth > CFG.collar[deepest].depth) deepest = g;
    if (shallowest < 0 || CFG.collar[g].depth < CFG.collar[shallowest].depth) shallowest = g;
    if (widest < 0 || CFG.collar[g].width > CFG.collar[widest].width) widest = g;
    if (narrowest < 0 || CFG.collar[g].width < CFG.collar[narrowest].width) narrowest = g;
    if (!latency_seen[CFG.collar[g].latency]) begin
      latency_seen[CFG.collar[g].latency] = 1'b1;
      chosen[g] = 1'b1;
    end
  end
  if (deepest < 0) return;
  chosen[deepest]    = 1'b1;
  chosen[shallowest] = 1'b1;
  chosen[widest]     = 1'b1;
  chosen[narrowest]  = 1'b1;
endfunction

function string collar_name(int unsigned gidx);
  sno_collar_cfg_t entry;
  entry = CFG.collar[gidx];
  return $sformatf("%0d.%0d (%s %0dx%0d RL %0d mux %0d)", gidx / PER_CTRL, gidx % PER_CTRL,
                   entry.port_type.name(), entry.depth, entry.width, entry.latency, entry.mux);
endfunction

// ============================================================================
// Faults
// ============================================================================

function void sweep_clear_faults();
  foreach (sb.collars[g]) sb.collars[g].mem.clear_faults();
endfunction

// A fault at a random physical cell. A coupling fault takes a second random
// cell as its aggressor.
function fault_desc_t sweep_random_fault(int unsigned gidx);
  macro_geometry geo;
  fault_desc_t   desc;
  fault_kind_e   kinds[5];
  int unsigned   columns;
  kinds   = '{FAULT_SA0, FAULT_SA1, FAULT_TF_UP, FAULT_TF_DOWN, FAULT_CFID};
  geo     = sb.collars[gidx].geo;
  columns = geo.width * geo.mux;
  desc    = fault_at(kinds[$urandom_range(4)], $urandom_range(geo.rows - 1),
                     $urandom_range(columns - 1));
  desc.rising           = 1'($urandom_range(1));
  desc.value            = 1'($urandom_range(1));
  desc.aggressor_row    = $urandom_range(geo.rows - 1);
  desc.aggressor_column = (desc.column + 1 + $urandom_range(columns - 2)) % columns;
  return desc;
endfunction

function void sweep_inject(int unsigned gidx);
  repeat ($urandom_range(1, 3)) sb.collars[gidx].mem.add_fault(sweep_random_fault(gidx));
endfunction

// Stuck cells that need every spare of the build: spare_rows rows with
// spare_cols + 1 failing IOs each, and spare_cols IOs failing in
// spare_rows + 1 other rows
function void sweep_repair_map(int unsigned gidx);
  macro_geometry geo;
  int unsigned   rows   [$];
  int unsigned   ios    [$];
  int unsigned   pick;
  int unsigned   spare_rows;
  int unsigned   spare_cols;
  geo        = sb.collars[gidx].geo;
  spare_rows = int'(CFG.spare_rows);
  spare_cols = int'(CFG.spare_cols);

  // Distinct physical rows and IOs
  while (rows.size() < 2 * spare_rows + 1) begin
    pick = $urandom_range(geo.rows - 1);
    if (!sweep_holds(rows, pick)) rows.push_back(pick);
  end
  while (ios.size() < 2 * spare_cols + 1) begin
    pick = $urandom_range(geo.width - 1);
    if (!sweep_holds(ios, pick)) ios.push_back(pick);
  end

  // A single stuck cell when the build has no spare
  if (spare_rows + spare_cols == 0) begin
    sb.collars[gidx].mem.add_fault(sweep_cell(rows[0], ios[0], geo));
    return;
  end

  // Row faults on the first rows, IOs from spare_cols upward
  for (int r = 0; r < int'(spare_rows); r++) begin
    for (int i = 0; i <= int'(spare_cols); i++) begin
      sb.collars[gidx].mem.add_fault(sweep_cell(rows[r], ios[spare_cols+i], geo));
    end
  end

  // Column faults on the first IOs, rows from spare_rows upward
  for (int i = 0; i < int'(spare_cols); i++) begin
    for (int r = 0; r <= int'(spare_rows); r++) begin
      sb.collars[gidx].mem.add_fault(sweep_cell(rows[spare_rows+r], ios[i], geo));
    end
  end
endfunction

function bit sweep_holds(int unsigned values[$], int unsigned value);
  foreach (values[i]) if (values[i] == value) return 1'b1;
  return 1'b0;
endfunction

function fault_desc_t sweep_cell(int unsigned row, int unsigned io, macro_geometry geo);
  return fault_at($urandom_range(1) ? FAULT_SA1 : FAULT_SA0, row,
                  io * geo.mux + $urandom_range(geo.mux - 1));
endfunction

// ============================================================================
// Runs
// ============================================================================

// Every controller of the build is locked again after a core reset
task sweep_reset();
  reset_all();
  apb_regs.lock(8'((1 << NUM_CTRL) - 1));
endtask

// A collar with faults may need a verify pass for every spare
task sweep_run(string what, session_cfg sessions[$]);
  longint      start;
  longint      ops;
  longint      most;
  int unsigned collars;
  int unsigned gidx;
  start   = vif.cycle;
  collars = 0;
  most    = 0;
  foreach (sessions[i]) begin
    ops = 0;
    for (int k = 0; k < PER_CTRL; k++) begin
      if (!sessions[i].mask[k]) continue;
      collars++;
      gidx = sb.gidx_of(sessions[i].ctrl, k);
      ops += sweep_ops(gidx, sessions[i].pairs) *
             (sb.collars[gidx].mem.fault_list.size() == 0 ? 1 :
              1 + int'(CFG.spare_rows) + int'(CFG.spare_cols)) + 2000;
      $display("INFO: sweep %s: collar %s, %0d faults", what, collar_name(gidx),
               sb.collars[gidx].mem.fault_list.size());
    end
    if (ops > most) most = ops;
  end
  run_sessions(apb_regs, sessions, most + 20000);
  foreach (sessions[i]) begin
    check_results(apb_regs, sessions[i]);
    check_fifo(apb_regs, sessions[i].ctrl);
    for (int k = 0; k < PER_CTRL; k++) begin
      if (!sessions[i].mask[k]) continue;
      if (sweep_ops(sb.gidx_of(sessions[i].ctrl, k), sessions[i].pairs) == 0) continue;
      sweep_tested[sb.gidx_of(sessions[i].ctrl, k)] = 1'b1;
      if (sessions[i].mask != (16'(1) << k)) sweep_shared[sessions[i].ctrl] = 1'b1;
    end
  end
  $display("MEASURE: sweep %s: %0d controllers, %0d collars, %0d cycles", what, sessions.size(),
           collars, vif.cycle - start);
endtask

// ============================================================================
// Sessions
// ============================================================================

// Every controller, the bit-write-enable test and a March pair in random
// order. Each controller takes the extreme collars it holds and then random
// collars up to the operation limit. A collar with faults is counted twice,
// for its verify pass.
task sweep_random_session();
  session_cfg  sessions[$];
  pair_cfg_t   pairs[$];
  int unsigned order[$];
  bit          chosen[N];
  bit   [15:0] mask;
  bit          faulty;
  longint      ops;
  int unsigned gidx;
  int          cheapest;
  sweep_clear_faults();
  pairs.push_back(sweep_pair(sweep_alg(), 1'b1));
  pairs.push_back(sweep_pair(ALG_BWE, 1'b0));
  pairs.shuffle();
  for (int g = 0; g < N; g++) begin
    sweep_cost[g] = sweep_ops(g, pairs);
    sweep_fits[g] = sweep_cost[g] <= SWEEP_OPS_LIMIT;
  end
  sweep_extremes(chosen);

  for (int c = 0; c < NUM_CTRL; c++) begin
    mask     = '0;
    ops      = 0;
    cheapest = c * PER_CTRL;
    order.delete();
    for (int k = 0; k < PER_CTRL; k++) begin
      gidx = c * PER_CTRL + k;
      if (sweep_cost[gidx] < sweep_cost[cheapest]) cheapest = gidx;
      if (chosen[gidx]) begin
        mask[k] = 1'b1;
        ops += sweep_cost[gidx];
      end else begin
        order.push_back(k);
      end
    end
    order.shuffle();
    foreach (order[i]) begin
      gidx   = c * PER_CTRL + order[i];
      faulty = $urandom_range(3) != 0;
      if (ops + sweep_cost[gidx] * (faulty ? 2 : 1) > SWEEP_OPS_LIMIT) continue;
      mask[order[i]] = 1'b1;
      ops += sweep_cost[gidx] * (faulty ? 2 : 1);
      if (faulty) sweep_inject(gidx);
    end
    for (int k = 0; k < PER_CTRL; k++) begin
      if (chosen[c*PER_CTRL+k] && $urandom_range(3) != 0) sweep_inject(c * PER_CTRL + k);
    end
    if (mask == '0) mask[cheapest%PER_CTRL] = 1'b1;

    // Two collars at least, so the controller moves from one to the next
    if ($countones(mask) == 1 && PER_CTRL > 1) begin
      cheapest = -1;
      for (int k = 0; k < PER_CTRL; k++) begin
        gidx = c * PER_CTRL + k;
        if (!mask[k] && (cheapest < 0 || sweep_cost[gidx] < sweep_cost[cheapest])) cheapest = gidx;
      end
      mask[cheapest%PER_CTRL] = 1'b1;
    end
    sessions.push_back(sweep_session(c, mask, pairs, 1'($urandom_range(1))));
  end
  sweep_run("random", sessions);
endtask

// A collar that can hold the repair map, whose two passes fit the limit
function bit sweep_repair_fits(int unsigned gidx, pair_cfg_t pairs[$], bit clean);
  macro_geometry geo;
  geo = sb.collars[gidx].geo;
  if (geo.rows < 2 * CFG.spare_rows + 1 || geo.width < 2 * CFG.spare_cols + 1) return 1'b0;
  if (sweep_ops(gidx, pairs) * 2 > SWEEP_OPS_LIMIT) return 1'b0;
  if (!clean || !sb.collars[gidx].result_seen) return 1'b1;
  foreach (sb.collars[gidx].result.repair.rows[s]) begin
    if (sb.collars[gidx].result.repair.rows[s].state != SPARE_FREE) return 1'b0;
  end
  foreach (sb.collars[gidx].result.repair.cols[s]) begin
    if (sb.collars[gidx].result.repair.cols[s].state != SPARE_FREE) return 1'b0;
  end
  return 1'b1;
endfunction

// Whether every controller that has a collar for the map has a clean one
function bit sweep_repair_candidates(pair_cfg_t pairs[$], bit clean);
  bit any;
  bit any_clean;
  for (int c = 0; c < NUM_CTRL; c++) begin
    any       = 1'b0;
    any_clean = 1'b0;
    for (int k = 0; k < PER_CTRL; k++) begin
      any       |= sweep_repair_fits(c * PER_CTRL + k, pairs, 1'b0);
      any_clean |= sweep_repair_fits(c * PER_CTRL + k, pairs, clean);
    end
    if (any && !any_clean) return 1'b0;
  end
  return 1'b1;
endfunction

// One collar per controller with a map that needs every spare, then the same
// collars again from the repair table
task sweep_repair_session();
  session_cfg    sessions[$];
  session_cfg    again[$];
  pair_cfg_t     pairs[$];
  int unsigned   candidates[$];
  int unsigned   chosen[$];
  int unsigned   spare_rows;
  int unsigned   spare_cols;
  int unsigned   gidx;
  bit            clean;
  int unsigned   used_rows;
  int unsigned   used_cols;
  macro_geometry geo;
  collar_track   track;
  sno_repair_t   entries[N];
  logic   [31:0] data;
  spare_rows = int'(CFG.spare_rows);
  spare_cols = int'(CFG.spare_cols);
  sweep_clear_faults();
  pairs.push_back(sweep_pair(ALG_MARCH_CM, 1'b0));

  // A collar repaired earlier has fewer free spares, so the controllers take
  // collars whose entry is still empty, after a reset when one lacks them
  clean = sweep_repair_candidates(pairs, 1'b1);
  if (!clean) sweep_reset();
  for (int c = 0; c < NUM_CTRL; c++) begin
    candidates.delete();
    for (int k = 0; k < PER_CTRL; k++) begin
      if (sweep_repair_fits(c * PER_CTRL + k, pairs, clean)) candidates.push_back(k);
    end
    if (candidates.size() == 0) continue;
    candidates.shuffle();
    gidx = c * PER_CTRL + candidates[0];
    sweep_repair_map(gidx);
    chosen.push_back(gidx);
    sessions.push_back(sweep_session(c, 16'(1) << candidates[0], pairs, 1'($urandom_range(1))));
  end
  tb_check(chosen.size() != 0, "no collar of the build can hold a map that needs every spare");
  if (chosen.size() == 0) return;
  sweep_run("repair", sessions);

  // Allocation, verify pass, table entry and redundancy pins
  foreach (chosen[i]) begin
    gidx  = chosen[i];
    track = sb.collars[gidx];
    entries[gidx] = track.result.repair;
    if (spare_rows + spare_cols == 0) begin
      tb_check(track.result.bira == BIRA_UNREPAIRABLE && track.passes == 0,
               $sformatf("collar %s: BIRA %s after %0d verify passes with no spare", collar_name(gidx),
                         track.result.bira.name(), track.passes));
      continue;
    end
    used_rows = 0;
    used_cols = 0;
    for (int s = 0; s < MAX_SPARE_ROWS; s++) used_rows += track.result.repair.rows[s].state == SPARE_USED;
    for (int s = 0; s < MAX_SPARE_COLS; s++) used_cols += track.result.repair.cols[s].state == SPARE_USED;
    tb_check(track.result.verdict == VERDICT_FAIL && track.result.bira == BIRA_REPAIRABLE,
             $sformatf("collar %s: verdict %s BIRA %s on a map that every spare repairs",
                       collar_name(gidx), track.result.verdict.name(), track.result.bira.name()));
    tb_check(used_rows == spare_rows && used_cols == spare_cols,
             $sformatf("collar %s: %0d spare rows and %0d spare columns used, the map needs %0d and %0d",
                       collar_name(gidx), used_rows, used_cols, spare_rows, spare_cols));
    tb_check(track.passes >= 1, $sformatf("collar %s: no verify pass after the allocation",
                                          collar_name(gidx)));
    tb_check(track.result.repair.applied, $sformatf("collar %s: result entry without applied",
                                                    collar_name(gidx)));
    tb_check(pins_match(vif.mem_req[gidx].red, entry_pins(track.result.repair, CFG)),
             $sformatf("collar %s: redundancy pins %h after the repair, the entry gives %h",
                       collar_name(gidx), vif.mem_req[gidx].red, entry_pins(track.result.repair, CFG)));
    $display("MEASURE: sweep repair: collar %s, %0d rows and %0d columns, %0d verify passes",
             collar_name(gidx), used_rows, used_cols, track.passes);
  end
  if (spare_rows + spare_cols == 0) return;

  // The same faults again, covered by the spares of the table entry
  foreach (sessions[i]) begin
    again.push_back(sweep_session(sessions[i].ctrl, sessions[i].mask, sessions[i].pairs,
                                  sessions[i].scramble));
  end
  sweep_run("repaired", again);
  foreach (chosen[i]) begin
    gidx  = chosen[i];
    track = sb.collars[gidx];
    tb_check(track.result.verdict == VERDICT_PASS && track.fails.size() == 0 && track.passes == 0,
             $sformatf("collar %s: verdict %s with %0d fails and %0d verify passes on repaired cells",
                       collar_name(gidx), track.result.verdict.name(), track.fails.size(),
                       track.passes));
    for (int w = 0; w < 4; w++) begin
      apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 4 * w)), data);
      tb_check(data == repair_word(entries[gidx], 2'(w)),
               $sformatf("collar %s: REPAIR word %0d is %h after the rerun, the repair gave %h",
                         collar_name(gidx), w, data, repair_word(entries[gidx], 2'(w))));
    end
  end
endtask

function void sweep_widen(ref int unsigned range[2], input int unsigned value);
  if (value < range[0]) range[0] = value;
  if (value > range[1]) range[1] = value;
endfunction

// Runs a session with a stop every MASK_STOP_STEP fails and pops the FIFO
// at each stop, so that every record is compared, not only the first 32
task mask_run_every_record(reg_layer regs, session_cfg session, longint max_cycles);
  logic [31:0] data;
  logic [31:0] state;
  logic [31:0] fails;
  logic [31:0] count;
  logic [31:0] low;
  logic [31:0] high;
  logic [63:0] expected;
  int unsigned ctrl;
  int unsigned popped;
  int unsigned stops;
  int unsigned gidx;
  longint      start;
  bit          running;
  ctrl = session.ctrl;
  configure(regs, session);
  sb.expect_session(session);
  regs.write(ctrl_reg(ctrl, CTRL_DIAG_STOP), MASK_STOP_STEP);
  regs.write(hub(HUB_RUN_START), 32'(1 << ctrl));
  popped  = 0;
  stops   = 0;
  start   = vif.cycle;
  running = 1'b1;

  while (running) begin
    regs.read(hub(HUB_RUN_STATUS), data);
    running = data[ctrl];
    if (running) begin
      regs.read(ctrl_reg(ctrl, CTRL_STATUS), state);
      if (state[1:0] != 2'd2) begin
        if (vif.cycle - start > max_cycles) begin
          tb_fail($sformatf("controller %0d not done after %0d cycles", ctrl, max_cycles));
          break;
        end
        wait_cycles(200);
        continue;
      end
      stops++;
      gidx = sb.gidx_of(ctrl, state[7:4]);
      sb.stop_gap(gidx);
    end

    // Every record stored since the last stop
    regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), fails);
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), count);
    tb_check(count + popped == fails, $sformatf("controller %0d: %0d records in the FIFO, %0d popped, FAIL_COUNT %0d",
                                                ctrl, count, popped, fails));
    for (int i = 0; i < int'(count); i++) begin
      regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
      regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
      if (popped >= sb.fail_total(ctrl)) begin
        tb_fail($sformatf("controller %0d record %0d: %s, the model has %0d", ctrl, popped,
                          fail_string({high, low}), sb.fail_total(ctrl)));
      end else begin
        expected = fail_words(sb.ctrl_fails[ctrl][popped]);
        if ({high, low} !== expected) begin
          tb_fail($sformatf("controller %0d record %0d:\n      seen     %s\n      expected %s", ctrl,
                            popped, fail_string({high, low}), fail_string(expected)));
        end
      end
      popped++;
    end
    if (!running) break;

    regs.write(ctrl_reg(ctrl, CTRL_DIAG_STOP), fails + MASK_STOP_STEP);
    regs.write(ctrl_reg(ctrl, CTRL_DIAG_CTRL), DIAG_RESUME);
  end

  regs.write(ctrl_reg(ctrl, CTRL_DIAG_STOP), 32'h0);
  regs.read_check(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), 32'h0, "OVERFLOW_COUNT with stops");
  tb_check(popped == sb.fail_total(ctrl), $sformatf("controller %0d: %0d records popped, the model has %0d",
                                                    ctrl, popped, sb.fail_total(ctrl)));
  $display("INFO: controller %0d: %0d records checked over %0d stops", ctrl, popped, stops);
  check_results(regs, session);
endtask

// Fails the model expects from the macro of one collar under one pair,
// with the collar's current contents and faults
function int unsigned mask_model_fails(int unsigned gidx, pair_cfg_t pair);
  session_cfg  session;
  macro_model  mem;
  march_gen    gen;
  exp_op_t     op;
  int unsigned fails;
  session       = new(sb.collars[gidx].ctrl);
  session.pairs = '{pair};
  mem           = new(sb.collars[gidx].geo);
  mem.copy_from(sb.collars[gidx].mem);
  gen           = new(sb.collars[gidx].geo, session, sb.collars[gidx].local_index);
  fails         = 0;
  while (gen.next(op)) begin
    if (op.we) mem.write(op.addr, op.data, op.enables, op.port_b);
    else if (((mem.read(op.addr, op.port_b) ^ op.data) & sb.collars[gidx].geo.width_mask) != '0)
      fails++;
  end
  return fails;
endfunction

// Fails of a collar in the model, by pair
function int unsigned mask_pair_fails(int unsigned gidx, int unsigned pair);
  int unsigned total;
  total = 0;
  foreach (sb.collars[gidx].fails[i]) total += sb.collars[gidx].fails[i].pair == pair;
  return total;
endfunction
