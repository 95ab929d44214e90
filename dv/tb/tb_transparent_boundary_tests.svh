// ============================================================================
// tb_transparent_boundary_tests.svh : transparent March exact cycles at abort and pause
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

// ============================================================================
// Abort in the cycle before own_gnt
// ============================================================================

// Cycles of one run, from the reference of its stimulus: the START message
// for the watchdog and the quiesce request rise otherwise
typedef struct {
  bit     valid;
  longint grant;
  longint own_gnt;
  longint message;
  longint latency;
} gnt_trial_t;

// ABORT_COLLAR comes T + 2 cycles after GRANT at the earliest and own_gnt 4
// cycles after it, and the testbench client acknowledges RL + 5 cycles after
// the request. Its acknowledge is therefore forced high for the one cycle
// after the request, which admits the collar at a timeout of 2.
localparam int unsigned GNT_QUIESCE_TIMEOUT = 2;

bit   ack_force       [N];
logic ack_force_value [N];
event ack_force_change;

for (genvar g = 0; g < N; g++) begin : g_ack_force
  always @(ack_force_change) begin
    if (ack_force[g]) force g_collar[g].u_client.quiesce_ack = ack_force_value[g];
    else release g_collar[g].u_client.quiesce_ack;
  end
end

initial foreach (ack_force[g]) ack_force[g] = 1'b0;

task automatic pulse_ack(int unsigned gidx);
  @(negedge clk);
  ack_force[gidx]       = 1'b1;
  ack_force_value[gidx] = 1'b1;
  ->ack_force_change;
  @(negedge clk);
  ack_force_value[gidx] = 1'b0;
  ->ack_force_change;
endtask

// A functional read in flight when own rises holds own_gnt back
task automatic late_read(int unsigned gidx, longint delay);
  word_t data;
  wait_cycles(int'(delay));
  client_access(gidx, 1'b0, 0, '0, data);
endtask

function automatic longint gnt_message(stop_kind_e kind);
  return kind == STOP_QUIESCE ? trace_abort_collar : trace_abort;
endfunction

// Update stage of a collar upset in its applied bit, or released
task automatic upset_stage(int unsigned gidx, bit upset);
  logic [31:0] words[4];
  sno_repair_t entry;
  if (upset) begin
    read_repair_words(gidx, words);
    entry                   = entry_from_words(words);
    update_flip_value[gidx] = entry[CHAIN_W-1:0] ^ (CHAIN_W'(1) << (CHAIN_W - 1));
  end
  update_flip[gidx] = upset;
  ->update_flip_change;
  wait_cycles(2);
endtask

// One transparent run with its abort stimulus delay cycles after the
// reference, checked against the read-back rule whatever cycle it hit
task automatic gnt_trial(string name, session_cfg session, int unsigned local_index,
                         stop_kind_e kind, longint delay, bit upset, output gnt_trial_t trial);
  logic [31:0]  previous[4];
  logic [31:0]  data;
  logic [N-1:0] held_before;
  logic [N-1:0] held_after;
  sno_result_t  result;
  sno_err_e     reason;
  int unsigned  gidx;
  int unsigned  starts_before;
  longint       reference;
  longint       stimulus;
  longint       limit;
  longint       message;
  bit           readback;
  bit           held;
  trial.valid = 1'b0;
  gidx        = sb.gidx_of(session.ctrl, local_index);
  reason      = stop_reason(kind);
  read_repair_words(gidx, previous);
  read_held(apb_regs, held_before);
  if (kind == STOP_WATCHDOG) apb_regs.write(hub(HUB_WATCHDOG), 32'(delay));
  if (kind == STOP_QUIESCE) apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), GNT_QUIESCE_TIMEOUT);

  // Start, reference and stimulus
  starts_before = starts[session.ctrl];
  trace_collar(session.ctrl, local_index);
  start_session(apb_regs, session);
  limit = cycle + 20000;
  if (kind == STOP_WATCHDOG) begin
    while (starts[session.ctrl] == starts_before && cycle < limit) @(posedge clk);
  end else begin
    while (quiesce_req[gidx] !== 1'b1 && cycle < limit) @(posedge clk);
  end
  reference = kind == STOP_WATCHDOG ? start_cycle[session.ctrl] : cycle;
  stimulus  = reference + delay;
  if (kind == STOP_QUIESCE) begin
    fork
      pulse_ack(gidx);
      late_read(gidx, delay);
    join_none
  end else if (kind == STOP_RUN_ABORT) begin
    if (stimulus < cycle) $display("INFO: %s: stimulus due at +%0d, sent at +%0d", name, delay,
                                   cycle - reference);
    while (cycle < stimulus) @(posedge clk);
    stimulus = cycle;
    apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
  end
  wait_done(apb_regs, 8'(1 << session.ctrl), 100000, 50);
  wait_cycles(8);
  if (ack_force[gidx]) begin
    ack_force[gidx] = 1'b0;
    ->ack_force_change;
  end
  trace_enable = 1'b0;
  apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
  apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);
  $display("INFO: %s: %s", name, trace_string());

  message = gnt_message(kind);
  if (trace_grant < 0 || message < 0 || !sb.collars[gidx].result_seen) begin
    tb_fail($sformatf("%s: GRANT at %0d, %s at %0d, RESULT %0sseen", name, trace_grant,
                      stop_name(kind), message, sb.collars[gidx].result_seen ? "" : "not "));
    return;
  end
  trial.valid   = 1'b1;
  trial.grant   = trace_grant - reference;
  trial.own_gnt = trace_own_gnt < 0 ? -1 : trace_own_gnt - reference;
  trial.message = message - reference;
  trial.latency = message - stimulus;

  // readback set unless own_gnt first rose after m + 1, held from the stage
  result   = sb.collars[gidx].result;
  readback = trace_own_gnt >= 0 && trace_own_gnt <= message + 1;
  held     = readback && !upset;
  tb_check(result.verdict == VERDICT_ABORTED && result.error == reason && result.transparent &&
           result.readback == readback && result.held == held,
           $sformatf("%s: own_gnt at m %s %0d: RESULT verdict %s error %s transparent %0d readback %0d held %0d, expected ABORTED, %s, transparent, readback %0d, held %0d",
                     name, trace_own_gnt - message < 0 ? "-" : "+",
                     trace_own_gnt - message < 0 ? message - trace_own_gnt : trace_own_gnt - message,
                     result.verdict.name(), result.error.name(), result.transparent,
                     result.readback, result.held, reason.name(), readback, held));
  read_result(apb_regs, gidx, data);
  tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == reason && data[12] == held && data[13] &&
           data[14] == readback,
           $sformatf("%s: RESULT register %h, expected readback %0d and held %0d", name, data,
                     readback, held));
  check_entry_kept(gidx, previous, name);
  tb_check(trace_writes == 0, $sformatf("%s: %0d repair writes", name, trace_writes));

  // REPAIR_HELD and repair_ready_o follow only a result with readback
  read_held(apb_regs, held_after);
  tb_check(held_after[gidx] == (readback ? held : held_before[gidx]),
           $sformatf("%s: REPAIR_HELD bit %0d is %0d, was %0d, RESULT readback %0d held %0d", name,
                     gidx, held_after[gidx], held_before[gidx], readback, held));
  tb_check(repair_ready === (&held_after),
           $sformatf("%s: repair_ready_o %b with REPAIR_HELD %h", name, repair_ready, held_after));
  check_fifo(apb_regs, session.ctrl);
endtask

function automatic string gnt_relation(gnt_trial_t trial);
  if (trial.own_gnt < 0) return "no own_gnt";
  return $sformatf("own_gnt first at m %s %0d", trial.own_gnt < trial.message ? "-" : "+",
                   trial.own_gnt < trial.message ? trial.message - trial.own_gnt :
                                                   trial.own_gnt - trial.message);
endfunction

// Run with the stimulus one cycle off the boundary, where own_gnt must come
// at the given distance from the message
task automatic gnt_neighbour(string what, session_cfg session, int unsigned local_index,
                             stop_kind_e kind, longint delay, bit upset, longint distance);
  gnt_trial_t trial;
  gnt_trial($sformatf("%s, delay %0d", what, delay), session, local_index, kind, delay, upset,
            trial);
  if (!trial.valid) return;
  tb_check(trial.own_gnt == trial.message + distance,
           $sformatf("%s, delay %0d: %s, expected m + %0d", what, delay, gnt_relation(trial),
                     distance));
endtask

// Aims the abort message at the cycle before own_gnt and asserts that a run
// hit it exactly. RUN_ABORT and the watchdog move the message, from a
// measuring run with the stimulus long after the grant, and then check one
// cycle either side. The quiesce timeout cannot move, so a functional read
// in flight holds own_gnt back instead, swept over its issue cycle.
task automatic gnt_boundary(string what, session_cfg session, int unsigned local_index,
                            stop_kind_e kind, bit upset, longint measure_delay);
  gnt_trial_t  trial;
  longint      delay;
  longint      own_gnt;
  longint      latency;
  bit          hit;
  int unsigned gidx;
  gidx = sb.gidx_of(session.ctrl, local_index);
  if (upset) upset_stage(gidx, 1'b1);
  hit = 1'b0;

  if (kind == STOP_QUIESCE) begin
    delay = 0;
    while (delay < 12 && !hit) begin
      gnt_trial($sformatf("%s, read %0d cycles after the request", what, delay), session,
                local_index, kind, delay, upset, trial);
      if (!trial.valid) break;
      hit = trial.own_gnt == trial.message + 1;
      $display("MEASURE: %s, read at +%0d: ABORT_COLLAR at +%0d, %s", what, delay,
               trial.message, gnt_relation(trial));
      if (!hit) delay++;
    end
    if (hit) gnt_neighbour(what, session, local_index, kind, delay + 1, upset, 2);
  end else begin
    gnt_trial({what, ", measuring run"}, session, local_index, kind, measure_delay, upset, trial);
    own_gnt = trial.own_gnt;
    latency = kind == STOP_WATCHDOG ? trial.message - measure_delay : trial.latency;
    if (!trial.valid || own_gnt < 0) begin
      tb_fail($sformatf("%s: the measuring run saw no own_gnt", what));
    end else begin
      $display("INFO: %s: GRANT +%0d own_gnt +%0d, %s message %0d cycles after its stimulus",
               what, trial.grant, own_gnt, stop_name(kind), latency);
    end
    for (int attempt = 0; attempt < 4 && trial.valid && own_gnt >= 0 && !hit; attempt++) begin
      delay = own_gnt - 1 - latency;
      if (delay < 0) begin
        tb_fail($sformatf("%s: the %s needs its stimulus %0d cycles before the reference", what,
                          stop_name(kind), -delay));
        break;
      end
      gnt_trial($sformatf("%s, run %0d", what, attempt), session, local_index, kind, delay, upset,
                trial);
      if (!trial.valid) break;
      hit = trial.own_gnt == trial.message + 1;
      $display("MEASURE: %s, run %0d: %s message at +%0d, GRANT at +%0d, %s", what, attempt,
               stop_name(kind), trial.message, trial.grant, gnt_relation(trial));
      if (trial.own_gnt >= 0) own_gnt = trial.own_gnt;
      latency = kind == STOP_WATCHDOG ? trial.message - delay : trial.latency;
    end
    if (hit) begin
      gnt_neighbour(what, session, local_index, kind, delay - 1, upset, 2);
      gnt_neighbour(what, session, local_index, kind, delay + 1, upset, 0);
    end
  end
  tb_check(hit, $sformatf("%s: no %s message landed in the cycle before own_gnt", what,
                          stop_name(kind)));
  if (upset) upset_stage(gidx, 1'b0);
endtask

// A run that is not transparent writes the released stage again, so
// REPAIR_HELD and repair_ready_o come back
task automatic restore_held(session_cfg session, int unsigned local_index);
  run_and_check(apb_regs, one_collar(session.ctrl, local_index, '{make_pair(ALG_MATS_PLUS)}),
                400000);
  expect_all_held("after the stage was written again");
endtask

task automatic gnt_test(string where, session_cfg session, int unsigned local_index,
                        stop_kind_e kind, longint measure_delay);
  apb_regs.lock(8'(1 << session.ctrl));
  expect_all_held({where, ", before the runs"});
  gnt_boundary({where, ", stage holding its entry"}, session, local_index, kind, 1'b0,
               measure_delay);
  expect_all_held({where, ", after the runs with the stage holding its entry"});
  gnt_boundary({where, ", stage upset"}, session, local_index, kind, 1'b1, measure_delay);
  tb_check(repair_ready === 1'b0,
           $sformatf("%s: repair_ready_o high after read-backs of an upset stage", where));
  restore_held(session, local_index);
endtask

task automatic test_transp_boundary_gnt_run();
  gnt_test("RUN_ABORT on collar 0.6", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
           STOP_RUN_ABORT, 300);
endtask
`TB_TEST(transp_boundary_gnt_run)

task automatic test_transp_boundary_gnt_watchdog();
  gnt_test("watchdog on collar 2.6", one_transparent(2, 6, '{make_pair(ALG_MARCH_CM)}), 6,
           STOP_WATCHDOG, 300);
endtask
`TB_TEST(transp_boundary_gnt_watchdog)

task automatic test_transp_boundary_gnt_quiesce();
  gnt_test("quiesce timeout on collar 1.9", one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)}), 9,
           STOP_QUIESCE, 0);
endtask
`TB_TEST(transp_boundary_gnt_quiesce)

// ============================================================================
// Abort at the edges of a pause element
// ============================================================================

// Transparent form r, w1 up, a pause of PAUSE_CUT_LENGTH cycles, then r1, w0
// in the given direction and a final read. Element 1 leaves 1, so the pause
// and element 3 find flip 1.
localparam int unsigned PAUSE_CUT_LENGTH = 12;

function automatic session_cfg pause_cut_session(int unsigned ctrl, int unsigned local_index,
                                                 sno_dir_e dir);
  session_cfg session;
  session              = one_transparent(ctrl, local_index, '{make_pair(ALG_USER)});
  session.user_program = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                           pause_word(PAUSE_CUT_LENGTH), march_word(dir, '{OP_R1, OP_W0}),
                           march_word(DIR_EITHER, '{OP_R0})};
  return session;
endfunction

// Test bus from the cut on: idle in m + 5, then one origin read with flip fs
// and one origin-relative write with flip 0 per address, RL + 2 cycles each
// from m + 6, in the order of the given direction
function automatic string pause_sweep_error(macro_geometry geo, bit scramble, int unsigned cut,
                                            longint message, bit down, bit fs);
  probe_op_t   read;
  probe_op_t   write;
  longint      due;
  int unsigned addr;
  int unsigned seen;
  if (probe_ops.size() != cut + 2 * geo.depth) begin
    return $sformatf("%0d operations after the cut, a sweep of %0d words has %0d",
                     probe_ops.size() - cut, geo.depth, 2 * geo.depth);
  end
  seen = cut;
  for (int j = 0; j < int'(geo.depth); j++) begin
    addr  = plan_address(geo, 1'b0, scramble, down ? geo.depth - 1 - j : j);
    due   = message + ABORT_LAST_AFTER + 2 + longint'(j) * (geo.latency + 2);
    read  = probe_ops[seen];
    write = probe_ops[seen+1];
    if (read.we || read.addr != addr || !read.transp || !read.origin || read.invert != fs ||
        read.cycle != due) begin
      return $sformatf("sweep step %0d: %s of %0d at m + %0d, transp %0d origin %0d flip %0d, expected the origin read of %0d at m + %0d with flip %0d",
                       j, read.we ? "write" : "read", read.addr, read.cycle - message, read.transp,
                       read.origin, read.invert, addr, due - message, fs);
    end
    if (!write.we || write.addr != addr || !write.transp || !write.origin || write.invert ||
        write.cycle != due + geo.latency + 1) begin
      return $sformatf("sweep step %0d: %s of %0d at m + %0d, transp %0d origin %0d flip %0d, expected the origin write of %0d at m + %0d with flip 0",
                       j, write.we ? "write" : "read", write.addr, write.cycle - message,
                       write.transp, write.origin, write.invert, addr,
                       due + geo.latency + 1 - message);
    end
    seen += 2;
  end
  return "";
endfunction

// One RUN_ABORT aimed so that cycle m + 5 is target cycles after the first
// operation of the grant. The stop falls in the pause while one of its
// cycles is still due in m + 5, and the sweep then runs up. Returns whether
// the message landed as aimed.
task automatic pause_cut_trial(string name, session_cfg session, int unsigned local_index,
                               int unsigned after, longint target, output bit landed);
  macro_geometry geo;
  logic [31:0]   previous[4];
  string         why;
  string         changed;
  int unsigned   gidx;
  int unsigned   cut;
  int unsigned   changes;
  int            index;
  bit            in_pause;
  bit            down;
  bit            fs;
  longint        first;
  longint        fire;
  longint        limit;
  longint        message;
  landed = 1'b0;
  gidx   = sb.gidx_of(session.ctrl, local_index);
  geo    = sb.collars[gidx].geo;
  read_repair_words(gidx, previous);

  probe_collar(session.ctrl, local_index);
  start_session(apb_regs, session);
  limit = cycle + 200000;
  while (probe_ops.size() == 0 && cycle < limit) @(posedge clk);
  if (probe_ops.size() == 0) begin
    tb_fail($sformatf("%s: no operation", name));
    wait_done(apb_regs, 8'(1 << session.ctrl), 400000, 100);
    probe_enable = 1'b0;
    return;
  end
  first = probe_ops[0].cycle;
  fire  = first + target - stop_effect(STOP_RUN_ABORT) - aim_latency[0];
  while (cycle < fire) @(posedge clk);
  fire = cycle;
  apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
  wait_done(apb_regs, 8'(1 << session.ctrl), 400000, 50);
  probe_enable = 1'b0;

  index = probe_first_event(1'b1);
  if (index < 0 || probe_result_taken < 0) begin
    tb_fail($sformatf("%s: ABORT %0sseen, RESULT %0sseen", name, index < 0 ? "not " : "",
                      probe_result_taken < 0 ? "not " : ""));
    return;
  end
  message          = probe_events[index].cycle;
  aim_latency[0]   = message - fire;
  landed           = message + ABORT_LAST_AFTER + 1 == first + target;
  cut              = plan_issued(first, message + ABORT_LAST_AFTER);
  $display("INFO: %s: ABORT at +%0d, m + 5 at +%0d, aimed +%0d, stop %s", name, message - first,
           message + ABORT_LAST_AFTER + 1 - first, target, plan_where(cut));
  if (!landed) return;

  // Only a stop ahead of element 3 is the case under test
  tb_check(cut == after, $sformatf("%s: cut %s, expected ahead of the first operation after the pause",
                                   name, plan_where(cut)));
  if (cut != after) return;
  in_pause = first + plan_ops[after].offset > message + ABORT_LAST_AFTER + 1;
  down     = !in_pause && plan_ops[after].down;
  fs       = plan_ops[after].finds;
  for (int i = 0; i < int'(cut); i++) begin
    why = op_difference(probe_ops[i], plan_ops[i]);
    if (why == "" && probe_ops[i].cycle != first + plan_ops[i].offset) begin
      why = $sformatf("at +%0d, scheduled at +%0d", probe_ops[i].cycle - first, plan_ops[i].offset);
    end
    if (why != "") begin
      tb_fail($sformatf("%s: operation %0d: %s", name, i, why));
      return;
    end
  end
  why = pause_sweep_error(geo, session.scramble, cut, message, down, fs);
  tb_check(why == "", $sformatf("%s: stop in the %s, sweep %s with flip %0d: %s", name,
                                in_pause ? "pause" : "element after it", down ? "down" : "up", fs,
                                why));
  $display("MEASURE: %s: stop in the %s, sweep %s with flip %0d, first sweep read at m + 6", name,
           in_pause ? "pause" : "element after it", down ? "down" : "up", fs);

  // RESULT, content and table entry
  tb_check(probe_result.verdict == VERDICT_ABORTED && probe_result.error == ERR_ABORTED &&
           probe_result.transparent && probe_result.readback,
           $sformatf("%s: RESULT verdict %s error %s transparent %0d readback %0d", name,
                     probe_result.verdict.name(), probe_result.error.name(),
                     probe_result.transparent, probe_result.readback));
  changes = probe_changed(changed);
  tb_check(changes == 0, $sformatf("%s: %0d words changed by the aborted run, first %s", name,
                                   changes, changed));
  check_entry_kept(gidx, previous, name);
  check_results(apb_regs, session);
  check_fifo(apb_regs, session.ctrl);
endtask

// Aborts with m + 5 on the first and last cycle of the pause and on the
// first operation after it, each retried until it lands exactly
task automatic pause_cut_test(string what, session_cfg session, int unsigned local_index);
  macro_geometry geo;
  longint        targets[3];
  string         labels[3];
  string         name;
  int            after;
  bit            landed;
  apb_regs.lock(8'(1 << session.ctrl));
  geo = sb.collars[sb.gidx_of(session.ctrl, local_index)].geo;
  plan_collar(geo, only_collar(session, local_index));
  after = plan_find(1'b1, 0, 3, 0);
  if (after <= 0 || plan_ops[after].offset - plan_ops[after-1].offset != PAUSE_CUT_LENGTH + 1) begin
    tb_fail($sformatf("%s: the plan has no pause of %0d cycles ahead of element 3", what,
                      PAUSE_CUT_LENGTH));
    return;
  end
  targets = '{plan_ops[after-1].offset + 1, plan_ops[after].offset - 1, plan_ops[after].offset};
  labels  = '{"first pause cycle", "last pause cycle", "first operation after the pause"};
  foreach (targets[k]) begin
    landed = 1'b0;
    for (int attempt = 0; attempt < 4 && !landed; attempt++) begin
      name = $sformatf("%s, m + 5 on the %s, run %0d", what, labels[k], attempt);
      pause_cut_trial(name, session, local_index, after, targets[k], landed);
    end
    tb_check(landed, $sformatf("%s: no RUN_ABORT put m + 5 on the %s", what, labels[k]));
  end
endtask

task automatic test_transp_boundary_pause_up();
  pause_cut_test("collar 2.6 pause ahead of an up element", pause_cut_session(2, 6, DIR_UP), 6);
endtask
`TB_TEST(transp_boundary_pause_up)

task automatic test_transp_boundary_pause_down();
  pause_cut_test("collar 1.9 pause ahead of a down element", pause_cut_session(1, 9, DIR_DOWN), 9);
endtask
`TB_TEST(transp_boundary_pause_down)

`endif
