// ============================================================================
// tb_transparent_cutoff_tests.svh : transparent cut-off passes and crossed aborts
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

// ============================================================================
// Helpers
// ============================================================================

// Stuck-at cell at one bit of a macro word. The fault model stores the stuck
// value in the cell, so the word the grant finds already holds it.
function automatic fault_desc_t stuck_cell(macro_geometry geo, int unsigned addr,
                                           int unsigned bit_index, bit value);
  fault_desc_t desc;
  int unsigned row;
  int unsigned column;
  int unsigned back_addr;
  int unsigned back_bit;
  geo.locate(addr, bit_index, row, column);
  geo.cell_of(row, column, back_addr, back_bit);
  tb_check(back_addr == addr && back_bit == bit_index,
           $sformatf("cell of word %0d bit %0d maps back to word %0d bit %0d", addr, bit_index,
                     back_addr, back_bit));
  desc       = fault_at(value ? FAULT_SA1 : FAULT_SA0, row, column);
  desc.value = value;
  return desc;
endfunction

// FAIL_COUNT, FIFO_COUNT, OVERFLOW_COUNT and POP_COUNT against fixed values
task automatic check_counts(int unsigned ctrl, int unsigned fails, int unsigned fifo,
                            int unsigned overflow, int unsigned pops, string name);
  logic [31:0] seen[4];
  apb_regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), seen[0]);
  apb_regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), seen[1]);
  apb_regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), seen[2]);
  apb_regs.read(ctrl_reg(ctrl, CTRL_POP_COUNT), seen[3]);
  tb_check(seen[0] == fails && seen[1] == fifo && seen[2] == overflow && seen[3] == pops,
           $sformatf("%s: FAIL_COUNT %0d FIFO_COUNT %0d OVERFLOW_COUNT %0d POP_COUNT %0d, expected %0d %0d %0d %0d",
                     name, seen[0], seen[1], seen[2], seen[3], fails, fifo, overflow, pops));
  tb_check(seen[1] + seen[2] + seen[3] == seen[0],
           $sformatf("%s: FIFO %0d + overflow %0d + pops %0d != fails %0d", name, seen[1], seen[2],
                     seen[3], seen[0]));
endtask

// SIG_INFO and both signatures of a controller without a mismatching pair
task automatic check_no_signature(int unsigned ctrl, string name);
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_SIG_INFO), 32'(sb.misr_w) << 16,
                      $sformatf("%s: SIG_INFO", name));
  for (int w = 0; w < int'(SIG_WORDS); w++) begin
    apb_regs.read_check(ctrl_reg(ctrl, CTRL_SIG_PRED_BASE + 12'(4 * w)), 32'h0,
                        $sformatf("%s: SIG_PRED[%0d]", name, w));
    apb_regs.read_check(ctrl_reg(ctrl, CTRL_SIG_SEEN_BASE + 12'(4 * w)), 32'h0,
                        $sformatf("%s: SIG_SEEN[%0d]", name, w));
  end
endtask

// RESULT register of a transparent collar aborted after its read-back
task automatic check_aborted_word(int unsigned ctrl, int unsigned local_index, sno_err_e reason,
                                  bit held, string name);
  logic [31:0] data;
  logic [14:0] expected;
  expected        = '0;
  expected[2:0]   = VERDICT_ABORTED;
  expected[8:5]   = reason;
  expected[12]    = held;
  expected[13]    = 1'b1;
  expected[14]    = 1'b1;
  apb_regs.read(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * local_index)), data);
  tb_check(data[14:0] == expected,
           $sformatf("%s: RESULT %h, expected %h (ABORTED, BIRA NONE, error %s, held %0d, transparent, readback)",
                     name, data[14:0], expected, reason.name(), held));
endtask

// An ABORTED result never sets TRANSP_FAIL
task automatic check_no_transp_fail(string name);
  logic [31:0] data;
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(!data[INT_TRANSP_FAIL], $sformatf("%s: INT_STATUS %h has TRANSP_FAIL", name, data));
endtask

// First test pass operation of the address at a sweep step
function automatic int test_op_at(int unsigned pair, int element, int unsigned step);
  int index;
  index = plan_find(1'b1, pair, element, step);
  tb_check(index >= 0, $sformatf("no test pass operation at pair %0d element %0d step %0d", pair,
                                 element, step));
  return index;
endfunction

// Uncut run of a faulty collar: the fault must fail the pairs listed
task automatic fault_control(session_cfg session, int unsigned local_index, int unsigned failing,
                             string name);
  session_cfg  sessions [$];
  collar_track track;
  int unsigned count;
  sessions = '{session};
  run_sessions(apb_regs, sessions, 400000);
  track = sb.collars[sb.gidx_of(session.ctrl, local_index)];
  check_results(apb_regs, session);
  check_mismatch_verdicts(session);
  count = 0;
  if (track.tp != null) foreach (session.pairs[p]) count += track.tp.mismatched[p];
  tb_check(track.result_seen && track.result.verdict == VERDICT_FAIL && count == failing,
           $sformatf("%s: uncut run %s with %0d mismatching pairs, expected FAIL with %0d", name,
                     track.result.verdict.name(), count, failing));
  check_signature_records(apb_regs, session);
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_TRANSP_FAIL));
endtask

// ============================================================================
// Signature mismatch in a cut-off test pass
// ============================================================================

// Stops aimed at plan operation aim, repeated until one cuts the test pass
// after operation wrong (the wrong read), and exactly at aim when exact is set.
// Every landing is checked: no record, counters, SIG registers, RESULT.
task automatic cutoff_case(string name, session_cfg session, int unsigned local_index,
                           stop_kind_e kind, int wrong, int aim, bit exact);
  stop_outcome_t outcome;
  collar_track   track;
  string         label;
  int unsigned   gidx;
  int unsigned   cut_pair;
  bit            held;
  bit            hit;
  gidx = sb.gidx_of(session.ctrl, local_index);
  hit  = 1'b0;
  for (int attempt = 0; attempt < 6 && !hit; attempt++) begin
    label = $sformatf("%s, %s run %0d", name, stop_name(kind), attempt);
    expected_held(apb_regs, gidx, held);
    stop_run(label, session, local_index, kind, plan_ops[aim].offset, 1'b0, 0, outcome);
    if (!outcome.valid) return;
    hit = outcome.sweep && outcome.cut > wrong && outcome.cut < plan_ops.size() &&
          plan_ops[outcome.cut].pair == plan_ops[wrong].pair &&
          (!exact || outcome.cut == aim);
    $display("INFO: %s: stop %s, wrong read at operation %0d, aimed at %0d, cut %0d", label,
             plan_where(outcome.cut), wrong, aim, outcome.cut);
    if (!outcome.sweep) continue;

    // The cut pass made nothing, the model agrees
    track    = sb.collars[gidx];
    cut_pair = plan_ops[outcome.cut].pair;
    tb_check(track.tp != null && !track.tp.pair_done[cut_pair] && track.tp.records.size() == 0,
             $sformatf("%s: the model closed pair %0d or made a record", label, cut_pair));
    check_counts(session.ctrl, 0, 0, 0, 0, label);
    check_no_signature(session.ctrl, label);
    check_aborted_word(session.ctrl, local_index, stop_reason(kind), held, label);
    check_no_transp_fail(label);
  end
  tb_check(hit, $sformatf("%s: no %s cut the test pass after operation %0d%s", name,
                          stop_name(kind), wrong, exact ? $sformatf(" exactly at %0d", aim) : ""));
endtask

task automatic test_transp_cutoff_fault();
  session_cfg    session;
  macro_geometry geo;
  int unsigned   gidx;
  int            wrong;
  int            aim;
  apb_regs.lock(8'h01);
  gidx = sb.gidx_of(0, 6);
  geo  = sb.collars[gidx].geo;

  // MATS+ form: the up element writes the flipped word, which the stuck cell
  // keeps at its found value, so the down element reads it wrongly
  session = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
  plan_collar(geo, session);
  wrong = test_op_at(0, 2, 20);
  sb.collars[gidx].mem.randomize_contents();
  sb.collars[gidx].mem.clear_faults();
  sb.collars[gidx].mem.add_fault(stuck_cell(geo, plan_ops[wrong].addr, 3, 1'b1));
  fault_control(session, 6, 1, "MATS+ with a stuck cell");
  plan_collar(geo, session);
  aim = test_op_at(0, 2, 64);
  cutoff_case("MATS+ down element", session, 6, STOP_RUN_ABORT, wrong, aim, 1'b0);
  aim = test_op_at(0, 2, 90);
  cutoff_case("MATS+ down element", session, 6, STOP_WATCHDOG, wrong, aim, 1'b0);
  aim = test_op_at(0, 3, 40);
  cutoff_case("MATS+ last element", session, 6, STOP_RUN_ABORT, wrong, aim, 1'b0);
  sb.collars[gidx].mem.clear_faults();
endtask
`TB_TEST(transp_cutoff_fault)

task automatic test_transp_cutoff_completing();
  session_cfg    session;
  macro_geometry geo;
  int unsigned   gidx;
  int unsigned   last;
  int            wrong;
  apb_regs.lock(8'h01);
  gidx = sb.gidx_of(0, 6);
  geo  = sb.collars[gidx].geo;
  sb.collars[gidx].mem.randomize_contents();

  // Last element with two reads: an abort after the first read of the last
  // address lets the second complete the pass, which still makes no record
  session              = one_transparent(0, 6, '{make_pair(ALG_USER)});
  session.user_program = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                           march_word(DIR_DOWN, '{OP_R1, OP_W0}),
                           march_word(DIR_EITHER, '{OP_R0, OP_R0})};
  plan_collar(geo, session);
  wrong = test_op_at(0, 2, 33);
  sb.collars[gidx].mem.clear_faults();
  sb.collars[gidx].mem.add_fault(stuck_cell(geo, plan_ops[wrong].addr, 6, 1'b0));
  fault_control(session, 6, 1, "two-read last element with a stuck cell");
  plan_collar(geo, session);
  last = plan_ops.size() - 1;
  tb_check(plan_ops[last].pass_last && !plan_ops[last].address_first,
           "the last operation of the pass is not the second read of its address");
  cutoff_case("two-read last element, last address", session, 6, STOP_RUN_ABORT, wrong, last, 1'b1);
  cutoff_case("two-read last element, last address", session, 6, STOP_WATCHDOG, wrong, last, 1'b1);
  sb.collars[gidx].mem.clear_faults();
endtask
`TB_TEST(transp_cutoff_completing)

// ============================================================================
// Mismatch in the pair before the abort
// ============================================================================

task automatic test_transp_cutoff_pairs();
  session_cfg    session;
  stop_outcome_t outcome;
  macro_geometry geo;
  collar_track   track;
  logic [31:0]   data;
  logic [31:0]   info;
  string         name;
  int unsigned   gidx;
  int            wrong;
  int            aim;
  bit            held;
  bit            hit;
  apb_regs.lock(8'h01);
  gidx    = sb.gidx_of(0, 6);
  geo     = sb.collars[gidx].geo;
  session = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS),
                                    make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b1)});

  // The stuck cell fails both pairs of an uncut run
  plan_collar(geo, session);
  wrong = test_op_at(1, 2, 30);
  sb.collars[gidx].mem.randomize_contents();
  sb.collars[gidx].mem.clear_faults();
  sb.collars[gidx].mem.add_fault(stuck_cell(geo, plan_ops[wrong].addr, 5, 1'b1));
  fault_control(session, 6, 2, "two pairs with a stuck cell");

  // Abort in the down element of pair 1, after its wrong read
  plan_collar(geo, session);
  aim = test_op_at(1, 2, 80);
  hit = 1'b0;
  for (int attempt = 0; attempt < 6 && !hit; attempt++) begin
    name = $sformatf("pair 1 down element, RUN_ABORT run %0d", attempt);
    expected_held(apb_regs, gidx, held);
    stop_run(name, session, 6, STOP_RUN_ABORT, plan_ops[aim].offset, 1'b0, 0, outcome);
    if (!outcome.valid) return;
    hit = outcome.sweep && outcome.cut > wrong && plan_ops[outcome.cut].pair == 1;
    $display("INFO: %s: stop %s, cut %0d", name, plan_where(outcome.cut), outcome.cut);
  end
  tb_check(hit, "no RUN_ABORT cut the test pass of pair 1 after its wrong read");
  if (!hit) return;

  // One record, for pair 0, which check_fifo popped against the model
  track = sb.collars[gidx];
  tb_check(track.tp.mismatched[0] && track.tp.pair_done[0] && !track.tp.pair_done[1] &&
           track.tp.records.size() == 1 && track.tp.records[0].pair == 0,
           $sformatf("%s: the model has %0d records, pair 0 mismatch %0d, pair 1 done %0d", name,
                     track.tp.records.size(), track.tp.mismatched[0], track.tp.pair_done[1]));
  check_counts(0, 1, 0, 0, 1, name);
  info        = 32'(sb.misr_w) << 16;
  info[0]     = 1'b1;
  info[7:4]   = 4'd6;
  info[11:8]  = 4'd0;
  info[14:12] = 3'(BG_SOLID);
  apb_regs.read_check(ctrl_reg(0, CTRL_SIG_INFO), info, $sformatf("%s: SIG_INFO", name));
  for (int w = 0; w < int'(SIG_WORDS); w++) begin
    apb_regs.read_check(ctrl_reg(0, CTRL_SIG_PRED_BASE + 12'(4 * w)),
                        32'((32 * SIG_WORDS)'(track.tp.pred_sig[0]) >> (32 * w)),
                        $sformatf("%s: SIG_PRED[%0d]", name, w));
    apb_regs.read_check(ctrl_reg(0, CTRL_SIG_SEEN_BASE + 12'(4 * w)),
                        32'((32 * SIG_WORDS)'(track.tp.seen_sig[0]) >> (32 * w)),
                        $sformatf("%s: SIG_SEEN[%0d]", name, w));
  end
  tb_check(track.tp.pred_sig[0] != track.tp.seen_sig[0], "pair 0 signatures of the model are equal");
  check_aborted_word(0, 6, ERR_ABORTED, held, name);
  check_no_transp_fail(name);
  apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
  tb_check(data[11:8] == ERR_ABORTED, $sformatf("%s: session error %0d", name, data[11:8]));
  sb.collars[gidx].mem.clear_faults();
endtask
`TB_TEST(transp_cutoff_pairs)

// ============================================================================
// PAUSE inside a pause element
// ============================================================================

// One run of the pause session with the probe on. With delay set, the
// acknowledge falls delay cycles after the last operation ahead of the pause
// element and returns back cycles later.
task automatic pause_element_run(session_cfg session, int ahead, int unsigned delay,
                                 int unsigned back, output longint span, output longint total);
  int unsigned gidx;
  longint      limit;
  gidx = sb.gidx_of(session.ctrl, 6);
  probe_collar(session.ctrl, 6);
  client_drop_back[gidx] = back;
  start_session(apb_regs, session);
  if (delay != 0) begin
    limit = cycle + 100000;
    while (probe_ops.size() <= ahead && cycle < limit) @(posedge clk);
    if (probe_ops.size() <= ahead) begin
      tb_fail($sformatf("operation %0d never issued", ahead));
      return;
    end
    while (cycle < probe_ops[ahead].cycle + delay) @(posedge clk);
    @(negedge clk);
    client_drop_ack[gidx] = 1'b1;
  end
  wait_done(apb_regs, 8'(1 << session.ctrl), 200000, 50);
  probe_enable           = 1'b0;
  client_drop_ack[gidx]  = 1'b0;
  client_drop_back[gidx] = 0;
  span  = probe_ops.size() != 0 ? probe_ops[probe_ops.size()-1].cycle - probe_ops[0].cycle : -1;
  total = probe_result_shown - probe_grant;
endtask

// Trace against the schedule, with every operation from index moved by shift
function automatic string trace_error(int from, longint shift);
  string why;
  if (probe_ops.size() != plan_ops.size()) begin
    return $sformatf("%0d operations, the schedule has %0d", probe_ops.size(), plan_ops.size());
  end
  foreach (plan_ops[i]) begin
    why = op_difference(probe_ops[i], plan_ops[i]);
    if (why == "" && probe_ops[i].cycle != probe_ops[0].cycle + plan_ops[i].offset +
                                            (i >= from ? shift : 0)) begin
      why = $sformatf("at +%0d, expected +%0d", probe_ops[i].cycle - probe_ops[0].cycle,
                      plan_ops[i].offset + (i >= from ? shift : 0));
    end
    if (why != "") return $sformatf("operation %0d: %s", i, why);
  end
  return "";
endfunction

task automatic test_transp_cutoff_pause_element();
  session_cfg    session;
  macro_geometry geo;
  string         name;
  string         why;
  string         changed;
  int unsigned   gidx;
  int unsigned   length;
  int unsigned   delays [3];
  int unsigned   backs  [3];
  int            after;
  int            from;
  longint        span;
  longint        total;
  longint        span_ref;
  longint        total_ref;
  longint        due;
  longint        last;
  longint        latency;
  longint        shift;
  longint        pause_at;
  longint        resume_at;
  bit            counting;
  bit            held;
  apb_regs.lock(8'h01);
  gidx   = sb.gidx_of(0, 6);
  geo    = sb.collars[gidx].geo;
  length = 300;
  sb.collars[gidx].mem.clear_faults();
  sb.collars[gidx].mem.randomize_contents();
  session              = one_transparent(0, 6, '{make_pair(ALG_USER)});
  session.user_program = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                           pause_word(length), march_word(DIR_DOWN, '{OP_R1, OP_W0}),
                           march_word(DIR_EITHER, '{OP_R0})};
  plan_collar(geo, session);
  after = test_op_at(0, 3, 0);
  tb_check(plan_ops[after].offset == plan_ops[after-1].offset + length + 1,
           "the schedule has no pause ahead of element 3");

  // Uncut run: the schedule to the cycle, and grant to RESULT
  expected_held(apb_regs, gidx, held);
  pause_element_run(session, after - 1, 0, 0, span_ref, total_ref);
  why = trace_error(after, 0);
  tb_check(why == "", $sformatf("uncut run: %s", why));
  tb_check(span_ref == plan_ops[plan_ops.size()-1].offset,
           $sformatf("uncut run: first to last operation %0d cycles, the schedule gives %0d", span_ref,
                     plan_ops[plan_ops.size()-1].offset));
  tb_check(total_ref <= span_ref + 1 + 32,
           $sformatf("uncut run: grant to RESULT %0d cycles, cost %0d + 32", total_ref, span_ref + 1));
  check_results(apb_regs, session);
  check_fifo(apb_regs, 0);
  check_transparent_pass(apb_regs, gidx, 1'b0, held, "uncut run");
  $display("MEASURE: pause element of %0d: grant to RESULT %0d cycles, first to last operation %0d",
           length, total_ref, span_ref);

  // PAUSE early in the pause element with RESUME inside it, then PAUSE late
  // with RESUME after its natural end. Both find the pause counting in cycle
  // m + 4, so element 3 moves by the m' - m cycles the hold takes out.
  // The last run sends the PAUSE with two cycles of the pause left, so the
  // pause ends unheld and issue stops from cycle m + 4 to m' + 4 instead.
  delays  = '{40, 250, 0};
  backs   = '{80, 200, 100};
  latency = -1;
  foreach (delays[t]) begin
    if (t == 2) begin
      if (latency < 0 || latency > length - 1) begin
        tb_fail($sformatf("acknowledge to PAUSE latency %0d, no late PAUSE can be aimed", latency));
        break;
      end
      delays[t] = length - 1 - latency;
    end
    name = $sformatf("PAUSE %0d cycles into the pause element", delays[t]);
    expected_held(apb_regs, gidx, held);
    pause_element_run(session, after - 1, delays[t], backs[t], span, total);
    if (probe_events.size() != 2 || probe_events[0].kind != SB_PAUSE ||
        probe_events[1].kind != SB_RESUME || probe_ops.size() <= after) begin
      tb_fail($sformatf("%s: %0d messages and %0d operations, expected PAUSE then RESUME", name,
                        probe_events.size(), probe_ops.size()));
      continue;
    end
    pause_at  = probe_events[0].cycle;
    resume_at = probe_events[1].cycle;
    last      = probe_ops[after-1].cycle;
    due       = probe_ops[0].cycle + plan_ops[after].offset;
    if (t == 0) latency = pause_at - last - delays[t];
    counting  = last < pause_at + PAUSE_HOLD_AFTER && pause_at + PAUSE_HOLD_AFTER < due;

    // Expected shift, and the first operation it applies to
    if (t < 2) begin
      tb_check(counting, $sformatf("%s: cycle m + 4 of the PAUSE at +%0d is not a pause cycle, +%0d to +%0d",
                                   name, pause_at - probe_ops[0].cycle, last + 1 - probe_ops[0].cycle,
                                   due - 1 - probe_ops[0].cycle));
      from  = after;
      shift = resume_at - pause_at;
    end else begin
      tb_check(!counting && last < pause_at && pause_at < due,
               $sformatf("%s: PAUSE at +%0d, expected inside the pause element at +%0d to +%0d with cycle m + 4 past it",
                         name, pause_at - probe_ops[0].cycle, last + 1 - probe_ops[0].cycle,
                         due - 1 - probe_ops[0].cycle));
      from = after;
      while (from < plan_ops.size() &&
             probe_ops[0].cycle + plan_ops[from].offset < pause_at + PAUSE_HOLD_AFTER) begin
        from++;
      end
      tb_check(from > after && from < plan_ops.size(),
               $sformatf("%s: no operation of element 3 ahead of the hold, or none after it", name));
      shift = resume_at + RESUME_OP_AFTER - (probe_ops[0].cycle + plan_ops[from].offset);
    end
    why = trace_error(from, shift);
    tb_check(why == "", $sformatf("%s, PAUSE at +%0d, RESUME at +%0d: %s", name,
                                  pause_at - probe_ops[0].cycle, resume_at - probe_ops[0].cycle, why));
    tb_check(total == total_ref + shift,
             $sformatf("%s: grant to RESULT %0d cycles, expected %0d + %0d", name, total, total_ref,
                       shift));
    $display("MEASURE: %s: PAUSE at +%0d, RESUME at +%0d, element 3 at +%0d, grant to RESULT %0d cycles (uncut %0d, %0d more)",
             name, pause_at - probe_ops[0].cycle, resume_at - probe_ops[0].cycle,
             probe_ops[after].cycle - probe_ops[0].cycle, total, total_ref, total - total_ref);
    tb_check(probe_changed(changed) == 0, $sformatf("%s: content changed, first %s", name, changed));
    check_results(apb_regs, session);
    check_fifo(apb_regs, 0);
    check_transparent_pass(apb_regs, gidx, 1'b0, held, name);
  end
endtask
`TB_TEST(transp_cutoff_pause_element)

// ============================================================================
// Watchdog ABORT crossing ABORT_COLLAR
// ============================================================================

// Sideband of one controller, quiesce request of the collar under test and
// of the collar after it
bit          cross_watch;
int unsigned cross_ctrl;
int unsigned cross_local;
int unsigned cross_next;
longint      cross_aborts   [$];
sno_err_e    cross_reasons  [$];
longint      cross_collars  [$];
longint      cross_falls    [$];
longint      cross_result;
int unsigned cross_results;
int unsigned cross_dones;
int unsigned cross_next_grants;
int unsigned cross_next_quiesce;
bit          cross_req_q;

initial cross_watch = 1'b0;

always @(posedge clk) begin
  sno_sb_down_t down;
  sno_sb_up_t   up;
  int unsigned  gidx;
  if (rst_n === 1'b1 && cross_watch) begin
    down = dut.sb_down[cross_ctrl];
    up   = dut.sb_up[cross_ctrl];
    gidx = sb.gidx_of(cross_ctrl, cross_local);
    if (down.valid && dut.sb_down_ready[cross_ctrl]) begin
      if (down.kind == SB_ABORT) begin
        cross_aborts.push_back(cycle);
        cross_reasons.push_back(down.reason);
      end
      if (down.kind == SB_ABORT_COLLAR && int'(down.collar) == cross_local) cross_collars.push_back(cycle);
      if (down.kind == SB_GRANT && int'(down.collar) == cross_next) cross_next_grants++;
    end
    if (up.valid && dut.sb_up_ready[cross_ctrl]) begin
      if (up.kind == SB_RESULT && int'(up.collar) == cross_local) begin
        cross_results++;
        cross_result = cycle;
      end
      if (up.kind == SB_DONE) cross_dones++;
    end
    if (cross_req_q && !quiesce_req[gidx]) cross_falls.push_back(cycle);
    if (quiesce_req[sb.gidx_of(cross_ctrl, cross_next)]) cross_next_quiesce++;
    cross_req_q = quiesce_req[gidx];
  end
end

typedef struct {
  longint abort_at;
  longint collar_at;
  bit     crossed;
  bit     abort_first;
} cross_outcome_t;

// One run of collar 0.6 then 0.12 with the watchdog at watchdog cycles (0
// off) and the acknowledge of 0.6 dropped for good drop cycles after START
// (0 never). Checked: one RESULT with the reason of the first abort taken,
// weight and quiesce released once on the RESULT, the sweep and the content.
task automatic cross_run(string name, session_cfg session, int unsigned watchdog, int unsigned drop,
                         output cross_outcome_t outcome);
  macro_geometry geo;
  logic [31:0]   data;
  logic [31:0]   weight;
  logic [31:0]   previous[4];
  string         why;
  string         changed;
  sno_err_e      reason;
  int unsigned   gidx;
  int unsigned   next_gidx;
  int unsigned   starts_before;
  int unsigned   cut;
  int            first_stop;
  int            first_abort;
  longint        first;
  longint        take;
  longint        limit;
  longint        weight_at;
  longint        sweep_read;
  bit            sweep;
  bit            held;
  bit            aborted;
  outcome.abort_at    = -1;
  outcome.collar_at   = -1;
  outcome.crossed     = 1'b0;
  outcome.abort_first = 1'b0;
  gidx      = sb.gidx_of(0, 6);
  next_gidx = sb.gidx_of(0, 12);
  geo       = sb.collars[gidx].geo;
  plan_collar(geo, only_collar(session, 6));
  read_repair_words(gidx, previous);
  expected_held(apb_regs, gidx, held);
  apb_regs.write(hub(HUB_WATCHDOG), 32'(watchdog));

  // Start, drop the acknowledge, read WEIGHT_SUM once an abort is out
  cross_ctrl   = 0;
  cross_local  = 6;
  cross_next   = 12;
  cross_aborts.delete();
  cross_reasons.delete();
  cross_collars.delete();
  cross_falls.delete();
  cross_result       = -1;
  cross_results      = 0;
  cross_dones        = 0;
  cross_next_grants  = 0;
  cross_next_quiesce = 0;
  cross_req_q        = 1'b0;
  cross_watch        = 1'b1;
  starts_before      = starts[0];
  probe_collar(0, 6);
  start_session(apb_regs, session);
  limit = cycle + 20000;
  while (starts[0] == starts_before && cycle < limit) @(posedge clk);
  if (drop != 0) begin
    while (cycle < start_cycle[0] + drop) @(posedge clk);
    @(negedge clk);
    client_drop_back[gidx] = 0;
    client_drop_ack[gidx]  = 1'b1;
  end
  limit = cycle + 20000;
  while (cross_aborts.size() == 0 && cross_collars.size() == 0 && cross_result < 0 && cycle < limit)
    @(posedge clk);
  apb_regs.read(hub(HUB_WEIGHT_SUM), weight);
  weight_at = cycle;
  wait_done(apb_regs, 8'h01, 400000, 50);
  probe_enable          = 1'b0;
  cross_watch           = 1'b0;
  client_drop_ack[gidx] = 1'b0;
  apb_regs.write(hub(HUB_WATCHDOG), 32'h0);

  // Messages
  first_stop  = probe_first_event(1'b0);
  first_abort = probe_first_event(1'b1);
  if (cross_aborts.size() != 0) outcome.abort_at = cross_aborts[0];
  if (cross_collars.size() != 0) outcome.collar_at = cross_collars[0];
  outcome.crossed = outcome.abort_at >= 0 && outcome.collar_at >= 0 &&
                    outcome.abort_at - outcome.collar_at <= 2 &&
                    outcome.collar_at - outcome.abort_at <= 2;
  if (probe_ops.size() == 0 || first_abort < 0) begin
    tb_fail($sformatf("%s: %0d operations, no abort message before the RESULT", name,
                      probe_ops.size()));
    return;
  end
  first = probe_ops[0].cycle;
  outcome.abort_first = probe_events[first_abort].kind == SB_ABORT;
  reason              = probe_events[first_abort].reason;
  aborted             = cross_aborts.size() != 0;
  $display("INFO: %s: ABORT at %s, ABORT_COLLAR at %s, first taken %s with %s, RESULT at +%0d",
           name, outcome.abort_at < 0 ? "none" : $sformatf("+%0d", outcome.abort_at - first),
           outcome.collar_at < 0 ? "none" : $sformatf("+%0d", outcome.collar_at - first),
           kind_name(probe_events[first_abort].kind), reason.name(), cross_result - first);
  tb_check(reason == (outcome.abort_first ? ERR_WATCHDOG : ERR_QUIESCE_TIMEOUT),
           $sformatf("%s: %s carries %s", name, kind_name(probe_events[first_abort].kind),
                     reason.name()));
  foreach (cross_reasons[i]) begin
    tb_check(cross_reasons[i] == ERR_WATCHDOG, $sformatf("%s: ABORT %0d carries %s", name, i,
                                                         cross_reasons[i].name()));
  end

  // Test bus: the interrupted address, then the sweep
  take = probe_events[first_abort].cycle;
  cut  = plan_issued(first, probe_events[first_stop].kind == SB_PAUSE ?
                            probe_events[first_stop].cycle + PAUSE_HOLD_AFTER - 1 :
                            take + ABORT_LAST_AFTER);
  if (!fit_cut(cut, geo, session.scramble, first, take, sweep, sweep_read, why)) begin
    tb_fail($sformatf("%s: abort at +%0d, stop %s: %s", name, take - first, plan_where(cut), why));
  end
  tb_check(sweep, $sformatf("%s: the abort at +%0d stopped %s, outside the test pass", name,
                            take - first, plan_where(cut)));
  tb_check(probe_changed(changed) == 0, $sformatf("%s: content changed, first %s", name, changed));

  // One RESULT, released once on it
  tb_check(cross_results == 1 && probe_result.verdict == VERDICT_ABORTED &&
           probe_result.error == reason,
           $sformatf("%s: %0d RESULTs, verdict %s error %s, expected one ABORTED with %s", name,
                     cross_results, probe_result.verdict.name(), probe_result.error.name(),
                     reason.name()));
  check_aborted_word(0, 6, reason, held, name);
  tb_check(cross_falls.size() == 1 && cross_result >= 0 && cross_falls[0] > cross_result &&
           cross_falls[0] <= cross_result + 2,
           $sformatf("%s: quiesce request of 0.6 fell %0d times, first at +%0d, RESULT at +%0d", name,
                     cross_falls.size(), cross_falls.size() != 0 ? cross_falls[0] - first : -1,
                     cross_result - first));
  tb_check(weight_at < cross_result && weight == CFG.collar[gidx].weight,
           $sformatf("%s: WEIGHT_SUM %0d read at +%0d, RESULT at +%0d, weight %0d", name, weight,
                     weight_at - first, cross_result - first, CFG.collar[gidx].weight));
  apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, $sformatf("%s: WEIGHT_SUM after DONE", name));
  check_entry_kept(gidx, previous, name);

  // The session ends after an ABORT, and goes on to 0.12 after ABORT_COLLAR alone
  tb_check(cross_dones == 1, $sformatf("%s: %0d DONE", name, cross_dones));
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * 12)), data);
  if (aborted) begin
    tb_check(cross_next_grants == 0 && cross_next_quiesce == 0 &&
             (data[2:0] == VERDICT_NONE ||
              (data[2:0] == VERDICT_DENIED && data[8:5] == ERR_ABORTED && data[13])),
             $sformatf("%s: collar 0.12 granted %0d times, quiesce request high %0d cycles, RESULT %h",
                       name, cross_next_grants, cross_next_quiesce, data));
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_WATCHDOG], $sformatf("%s: INT_STATUS %h without WATCHDOG", name, data));
    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[8] && data[16] && !data[0], $sformatf("%s: RUN_STATUS %h", name, data));
    check_results(apb_regs, one_transparent(0, 6, session.pairs));
  end else begin
    tb_check(cross_next_grants == 1, $sformatf("%s: collar 0.12 granted %0d times after ABORT_COLLAR",
                                               name, cross_next_grants));
    check_results(apb_regs, session);
  end
  apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
  tb_check(data[11:8] == reason, $sformatf("%s: session error %0d, expected %s", name, data[11:8],
                                           reason.name()));
  check_fifo(apb_regs, 0);
  check_no_transp_fail(name);
  apb_regs.write(hub(HUB_INT_STATUS), 32'h1FF);
endtask

task automatic test_transp_cutoff_crossed();
  session_cfg     session;
  cross_outcome_t outcome;
  int unsigned    drop;
  int unsigned    probe_watchdog;
  longint         abort_after;
  longint         collar_after;
  int unsigned    crossed;
  int unsigned    abort_first;
  int unsigned    collar_first;
  string          name;
  apb_regs.lock(8'h01);
  tb_check(CFG.collar[sb.gidx_of(0, 6)].depth == 128 && CFG.collar[sb.gidx_of(0, 12)].port_type == PORT_SP,
           "collars 0.6 and 0.12 are not the 128-word and single-port memories");
  session      = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
  session.mask = 16'h1040;
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'd64);

  // The drop lands in the up element of the test pass, the watchdog alone
  // shows its message delay
  drop           = 700;
  probe_watchdog = 760;
  cross_run("watchdog alone", session, probe_watchdog, 0, outcome);
  abort_after = outcome.abort_at - start_cycle[0] - probe_watchdog;
  cross_run("quiesce timeout alone", session, 0, drop, outcome);
  collar_after = outcome.collar_at - start_cycle[0];
  $display("MEASURE: ABORT %0d cycles after the watchdog count, ABORT_COLLAR %0d cycles after START",
           abort_after, collar_after);

  // Both expire in the same cycle, and one cycle apart either way
  crossed      = 0;
  abort_first  = 0;
  collar_first = 0;
  for (int delta = -1; delta <= 1; delta++) begin
    name = $sformatf("watchdog %0d cycles from the timeout", delta);
    cross_run(name, session, int'(collar_after - abort_after) + delta, drop, outcome);
    if (outcome.crossed) begin
      crossed++;
      if (outcome.abort_at < outcome.collar_at) abort_first++;
      else collar_first++;
    end
  end
  $display("MEASURE: %0d of 3 runs crossed, ABORT first in %0d, ABORT_COLLAR first in %0d", crossed,
           abort_first, collar_first);
  tb_check(crossed == 3, $sformatf("only %0d of the 3 aimed runs had ABORT and ABORT_COLLAR within 2 cycles",
                                   crossed));
  tb_check(abort_first != 0 && collar_first != 0,
           "the aimed runs did not give both orders of ABORT and ABORT_COLLAR");
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
endtask
`TB_TEST(transp_cutoff_crossed)

// ============================================================================
// Acknowledge back after ABORT_COLLAR
// ============================================================================

// The acknowledge returns during the restore sweep, after ABORT_COLLAR. RESUME
// answers only a return within QUIESCE_TIMEOUT, so the hub sends nothing more
// for the collar and the sweep runs on as stop_run expects.
task automatic test_transp_cutoff_late_ack();
  session_cfg    session;
  stop_outcome_t outcome;
  macro_geometry geo;
  string         name;
  int unsigned   gidx;
  int            aim;
  int            index;
  longint        returned;
  longint        previous_grant;
  bit            hit;
  apb_regs.lock(8'h01);
  gidx    = sb.gidx_of(0, 6);
  geo     = sb.collars[gidx].geo;
  session = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
  plan_collar(geo, session);
  aim = test_op_at(0, 1, 60);
  hit = 1'b0;
  for (int attempt = 0; attempt < 4 && !hit; attempt++) begin
    name           = $sformatf("acknowledge back after ABORT_COLLAR, run %0d", attempt);
    previous_grant = grant_cycle[gidx];
    returned       = -1;
    fork
      begin
        longint deadline;
        int     slot;
        deadline = cycle + 100000;
        while (grant_cycle[gidx] == previous_grant && cycle < deadline) @(posedge clk);
        while (probe_first_event(1'b1) < 0 && probe_result_taken < 0 && cycle < deadline) @(posedge clk);
        slot = probe_first_event(1'b1);
        if (slot >= 0 && probe_events[slot].kind == SB_ABORT_COLLAR) begin
          while (cycle < probe_events[slot].cycle + 30) @(posedge clk);
          @(negedge clk);
          client_drop_back[gidx] = 1;
          @(posedge clk);
          @(posedge clk);
          if (quiesce_ack[gidx] && quiesce_req[gidx]) returned = cycle;
        end
      end
    join_none
    stop_run(name, session, 6, STOP_QUIESCE, plan_ops[aim].offset, 1'b0, 0, outcome);
    if (!outcome.valid) return;
    hit = outcome.sweep && returned >= 0;
    if (!hit) continue;
    index = probe_first_event(1'b1);
    $display("INFO: %s: ABORT_COLLAR at +%0d, acknowledge back at +%0d, first sweep read at +%0d, RESULT at +%0d",
             name, probe_events[index].cycle - probe_ops[0].cycle, returned - probe_ops[0].cycle,
             outcome.sweep_read, probe_result_shown - probe_ops[0].cycle);
    tb_check(returned > probe_ops[0].cycle + outcome.sweep_read && returned + 8 < probe_result_shown,
             $sformatf("%s: acknowledge back at +%0d, outside the sweep", name,
                       returned - probe_ops[0].cycle));
    for (int i = index + 1; i < probe_events.size(); i++) begin
      tb_fail($sformatf("%s: %s at +%0d after ABORT_COLLAR", name, kind_name(probe_events[i].kind),
                        probe_events[i].cycle - probe_ops[0].cycle));
    end
  end
  tb_check(hit, "no quiesce timeout cut the test pass with the acknowledge back during the sweep");
endtask
`TB_TEST(transp_cutoff_late_ack)

`endif
