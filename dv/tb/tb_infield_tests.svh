// ============================================================================
// tb_infield_tests.svh : in-field runs, period timer and held bits
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

localparam logic [31:0] INT_ERROR_MASK = 32'(1 << INT_LINK | 1 << INT_WATCHDOG | 1 << INT_FUSE |
                                             1 << INT_RUN_ERROR | 1 << INT_CHAIN |
                                             1 << INT_TRANSP_FAIL);
localparam logic [31:0] INT_STATUS_ALL = 32'((1 << INT_W) - 1);

// Window either side of a predicted START
localparam int unsigned EXPIRY_SLACK = 24;

typedef word_t saved_words_t[];

// ============================================================================
// Monitors
// ============================================================================

typedef struct {
  int unsigned ctrl;
  longint      cycle;
  bit          infield;
} start_note_t;

start_note_t start_notes [$];
bit          port_watch;
int unsigned port_watch_ctrl;
int unsigned port_ops;
bit          ready_watch;
bit          ready_fell;

initial begin
  port_watch  = 1'b0;
  ready_watch = 1'b0;
  ready_fell  = 1'b0;
end

always @(posedge clk) begin
  start_note_t note;
  int unsigned gidx;
  if (rst_n === 1'b1) begin
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (dut.sb_down[c].valid && dut.sb_down_ready[c] && dut.sb_down[c].kind == SB_START) begin
        note.ctrl    = c;
        note.cycle   = cycle;
        note.infield = dut.sb_down[c].infield;
        start_notes.push_back(note);
      end
    end
    if (port_watch) begin
      for (int k = 0; k < PER_CTRL; k++) begin
        gidx = port_watch_ctrl * PER_CTRL + k;
        if (mem_req[gidx].a.en || mem_req[gidx].b.en) port_ops++;
      end
    end
  end
  if (ready_watch && repair_ready !== 1'b1) ready_fell = 1'b1;
end

function automatic int find_start(int unsigned ctrl, longint from, longint to);
  foreach (start_notes[i]) begin
    if (start_notes[i].ctrl == ctrl && start_notes[i].cycle >= from && start_notes[i].cycle <= to) begin
      return i;
    end
  end
  return -1;
endfunction

function automatic int unsigned count_starts(logic [7:0] mask, longint from, longint to);
  int unsigned count;
  count = 0;
  foreach (start_notes[i]) begin
    if (mask[start_notes[i].ctrl] && start_notes[i].cycle >= from && start_notes[i].cycle <= to) begin
      count++;
    end
  end
  return count;
endfunction

// ============================================================================
// Period timer model
// ============================================================================

// Cycles are counted from the return of the APB write. write_lag is the
// START of a RUN_START write after it, and expiry_lag that of an expiry after
// the PERIOD write plus whole periods.
longint      timer_base;
int unsigned timer_units;
longint      write_lag;
longint      expiry_lag;
bit          expiry_known;
int unsigned model_started;
int unsigned model_skipped;
int unsigned done_mark [NUM_CTRL];

initial begin
  timer_base    = 0;
  timer_units   = 0;
  write_lag     = 0;
  expiry_lag    = 0;
  expiry_known  = 1'b0;
  model_started = 0;
  model_skipped = 0;
end

function automatic longint expiry_start(int unsigned k);
  return timer_base + longint'(k) * longint'(timer_units) * longint'(PERIOD_UNIT) + expiry_lag;
endfunction

function automatic logic [7:0] ctrl_mask(session_cfg sessions[$]);
  logic [7:0] mask;
  mask = '0;
  foreach (sessions[s]) mask[sessions[s].ctrl] = 1'b1;
  return mask;
endfunction

task automatic wait_until(longint when);
  while (cycle < when) @(negedge clk);
endtask

task automatic mark_dones();
  foreach (done_mark[c]) done_mark[c] = dones[c];
endtask

task automatic wait_dones(logic [7:0] mask, longint max_cycles, string what);
  longint limit;
  bit     finished;
  limit = cycle + max_cycles;
  forever begin
    finished = 1'b1;
    for (int c = 0; c < NUM_CTRL; c++) if (mask[c] && dones[c] == done_mark[c]) finished = 1'b0;
    if (finished || cycle >= limit) break;
    @(negedge clk);
  end
  tb_check(finished, $sformatf("%s: controllers %h not all DONE after %0d cycles", what, mask,
                               max_cycles));
endtask

task automatic expect_sessions(session_cfg sessions[$]);
  foreach (sessions[s]) sb.expect_session(sessions[s]);
endtask

task automatic configure_all(session_cfg sessions[$]);
  foreach (sessions[s]) configure(apb_regs, sessions[s]);
endtask

task automatic save_words(int unsigned gidx, output saved_words_t words);
  words = new[sb.collars[gidx].geo.depth];
  foreach (words[a]) words[a] = sb.collars[gidx].mem.peek(a);
endtask

task automatic compare_words(int unsigned gidx, saved_words_t words, string what);
  int unsigned changed;
  changed = 0;
  foreach (words[a]) if (sb.collars[gidx].mem.peek(a) != words[a]) changed++;
  tb_check(changed == 0, $sformatf("%s: %0d words of collar %0d changed", what, changed, gidx));
endtask

// irq_o and error_o against an INT_STATUS value just read
task automatic check_pins(logic [31:0] status, string what);
  logic [31:0] enable;
  apb_regs.read(hub(HUB_INT_ENABLE), enable);
  tb_check(error === |(status & INT_ERROR_MASK),
           $sformatf("%s: error_o %b with INT_STATUS %h", what, error, status));
  tb_check(irq === |(status & enable & INT_STATUS_ALL),
           $sformatf("%s: irq_o %b with INT_STATUS %h and INT_ENABLE %h", what, irq, status, enable));
endtask

task automatic check_counters(string what);
  apb_regs.read_check(hub(HUB_PERIOD_STARTED), 32'(model_started), {what, ": PERIOD_STARTED"});
  apb_regs.read_check(hub(HUB_PERIOD_SKIPPED), 32'(model_skipped), {what, ": PERIOD_SKIPPED"});
endtask

task automatic arm_timer(int unsigned units);
  apb_regs.write(hub(HUB_PERIOD), 32'(units));
  timer_base  = cycle;
  timer_units = units;
endtask

task automatic stop_timer();
  apb_regs.write(hub(HUB_PERIOD), 32'h0);
  timer_units = 0;
endtask

task automatic core_reset();
  @(negedge clk);
  rst_n = 1'b0;
  wait_cycles(20);
  @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic expect_all_held(string what);
  logic [N-1:0] held;
  read_held(apb_regs, held);
  tb_check(held === '1, $sformatf("%s: REPAIR_HELD %h, every bit must stay set", what, held));
  tb_check(repair_ready === 1'b1, $sformatf("%s: repair_ready_o %b", what, repair_ready));
endtask

// ============================================================================
// Runs
// ============================================================================

// A run that is not transparent writes each update stage with applied set,
// so the read-back at a later transparent grant matches
task automatic prime_collars(session_cfg sessions[$]);
  session_cfg plain [$];
  session_cfg copy;
  foreach (sessions[s]) begin
    copy       = new(sessions[s].ctrl);
    copy.mask  = sessions[s].mask;
    copy.pairs = '{make_pair(ALG_MATS_PLUS)};
    plain.push_back(copy);
  end
  run_sessions(apb_regs, plain, 200000);
  foreach (plain[s]) begin
    check_results(apb_regs, plain[s]);
    check_fifo(apb_regs, plain[s].ctrl);
  end
endtask

// Waits for DONE of every session, then checks RUN_STATUS, results and FIFO
task automatic finish_run(session_cfg sessions[$], string what);
  logic [31:0] data;
  logic [7:0]  mask;
  mask = ctrl_mask(sessions);
  wait_dones(mask, 40000, what);
  apb_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check((data[7:0] & mask) == 0 && (data[15:8] & mask) == mask && (data[23:16] & mask) == 0,
           $sformatf("%s: RUN_STATUS %h after the run of %h", what, data, mask));
  foreach (sessions[s]) begin
    check_results(apb_regs, sessions[s]);
    check_fifo(apb_regs, sessions[s].ctrl);
  end
endtask

// In-field run from APB, whose START gives write_lag
task automatic calibrate_write(session_cfg sessions[$]);
  longint returned;
  int     index;
  configure_all(sessions);
  expect_sessions(sessions);
  mark_dones();
  apb_regs.write(hub(HUB_RUN_START), {23'h0, 1'b1, ctrl_mask(sessions)});
  returned = cycle;
  wait_until(returned + 64);
  index = find_start(sessions[0].ctrl, returned - 64, cycle);
  if (index < 0) begin
    tb_fail("no START after an in-field RUN_START write");
  end else begin
    write_lag = start_notes[index].cycle - returned;
    tb_check(start_notes[index].infield, "START of an in-field RUN_START write without the in-field flag");
    $display("MEASURE: START %0d cycles after the return of a RUN_START write", write_lag);
  end
  finish_run(sessions, "in-field run started from APB");
  apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
endtask

// START of every session at expiry k, in-field and on the predicted cycle.
// The first expiry seen gives expiry_lag, which must be write_lag within one
// cycle, because an expiry is a full period after the PERIOD write.
task automatic catch_start(int unsigned k, session_cfg sessions[$], string what);
  longint due;
  longint window;
  longint nominal;
  int     index;
  window = expiry_known ? EXPIRY_SLACK : 64;
  due    = expiry_start(k);
  wait_until(due + window);
  foreach (sessions[s]) begin
    index = find_start(sessions[s].ctrl, due - window, cycle);
    if (index < 0) begin
      tb_fail($sformatf("%s: no START of controller %0d within %0d cycles of expiry %0d at %0d", what,
                        sessions[s].ctrl, window, k, due));
      continue;
    end
    if (!expiry_known) begin
      nominal      = due - expiry_lag;
      expiry_lag   = start_notes[index].cycle - nominal;
      expiry_known = 1'b1;
      due          = expiry_start(k);
      $display("MEASURE: first expiry START %0d cycles after the PERIOD write plus %0d x %0d, RUN_START write lag %0d",
               expiry_lag, k * timer_units, PERIOD_UNIT, write_lag);
      tb_check(expiry_lag >= write_lag - 1 && expiry_lag <= write_lag + 1,
               $sformatf("%s: expiry START lag %0d, a RUN_START write gives %0d, so the first expiry is not a full period after the PERIOD write",
                         what, expiry_lag, write_lag));
    end
    tb_check(start_notes[index].cycle == due && start_notes[index].infield,
             $sformatf("%s: START of controller %0d at %0d in-field %0d, expiry %0d due at %0d in-field",
                       what, sessions[s].ctrl, start_notes[index].cycle, start_notes[index].infield,
                       k, due));
  end
  tb_check(busy === 1'b1, $sformatf("%s: busy_o low %0d cycles after expiry %0d", what, cycle - due, k));
  model_started++;
endtask

// Expiry k starts a run of the sessions, which is checked before the next one
task automatic expect_started(int unsigned k, session_cfg sessions[$], string what);
  logic [31:0] data;
  mark_dones();
  catch_start(k, sessions, what);
  finish_run(sessions, what);
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_RUN_DONE] && !data[INT_PERIOD_SKIP],
           $sformatf("%s: INT_STATUS %h after a started period", what, data));
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_DONE));
  check_counters(what);
  if (timer_units != 0) begin
    tb_check(cycle < expiry_start(k + 1) - EXPIRY_SLACK,
             $sformatf("%s: checks of the run of expiry %0d went on into the next expiry", what, k));
  end
endtask

// Expiry k passes without a START in the mask, and is counted
task automatic expect_skip(int unsigned k, logic [7:0] mask, string what);
  logic [31:0] data;
  longint      due;
  due = expiry_start(k);
  wait_until(due + EXPIRY_SLACK);
  tb_check(count_starts(mask, due - EXPIRY_SLACK, cycle) == 0,
           $sformatf("%s: START in %h at expiry %0d, which must be skipped", what, mask, k));
  model_skipped++;
  check_counters(what);
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_PERIOD_SKIP], $sformatf("%s: INT_STATUS %h without PERIOD_SKIP", what, data));
  check_pins(data, what);
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_PERIOD_SKIP));
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(!data[INT_PERIOD_SKIP], $sformatf("%s: INT_STATUS %h after PERIOD_SKIP was cleared", what,
                                             data));
  check_pins(data, {what, ", PERIOD_SKIP cleared"});
endtask

// Setup shared by the period tests. The sessions are primed, write_lag is
// measured, and the first expiry gives expiry_lag.
task automatic period_setup(session_cfg sessions[$], int unsigned units);
  prime_collars(sessions);
  calibrate_write(sessions);
  apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_PERIOD_SKIP));
  apb_regs.write(hub(HUB_PERIOD_MASK), 32'(ctrl_mask(sessions)));
  apb_regs.read_check(hub(HUB_PERIOD_MASK), 32'(ctrl_mask(sessions)), "PERIOD_MASK");
  arm_timer(units);
  apb_regs.read_check(hub(HUB_PERIOD), 32'(units), "PERIOD");
  expect_sessions(sessions);
  expect_started(1, sessions, "first expiry");
endtask

// ============================================================================
// In-field start refused
// ============================================================================

// In-field RUN_START of mask, which controller ctrl must refuse: START with
// the flag, DONE at once with NOT_TRANSPARENT, no admission, no quiesce
// request and no operation at a macro port of its collars
task automatic infield_refusal(int unsigned ctrl, logic [7:0] mask, string what);
  logic [31:0] data;
  longint      returned;
  int          index;
  int unsigned dones_before;
  apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
  dones_before    = dones[ctrl];
  port_watch_ctrl = ctrl;
  port_ops        = 0;
  port_watch      = 1'b1;
  quiet_start(ctrl);
  mark_dones();
  apb_regs.write(hub(HUB_RUN_START), {23'h0, 1'b1, mask});
  returned = cycle;
  wait_dones(mask, 400000, what);
  wait_cycles(40);
  quiet_enable = 1'b0;
  port_watch   = 1'b0;

  // Sideband and ports
  index = find_start(ctrl, returned - 64, cycle);
  tb_check(index >= 0 && start_notes[index].infield,
           $sformatf("%s: START of controller %0d %s", what, ctrl,
                     index < 0 ? "missing" : "without the in-field flag"));
  tb_check(dones[ctrl] == dones_before + 1, $sformatf("%s: %0d DONE from controller %0d", what,
                                                      dones[ctrl] - dones_before, ctrl));
  if (index >= 0) begin
    $display("INFO: %s: DONE %0d cycles after START", what, done_cycle[ctrl] - start_notes[index].cycle);
    tb_check(done_cycle[ctrl] - start_notes[index].cycle <= REFUSE_DONE_MAX,
             $sformatf("%s: DONE %0d cycles after START", what,
                       done_cycle[ctrl] - start_notes[index].cycle));
  end
  tb_check(quiet_admits == 0 && quiet_requests == 0 && quiet_ops == 0 && port_ops == 0,
           $sformatf("%s: %0d ADMIT, %0d quiesce requests, %0d test operations, %0d cycles of macro port operations",
                     what, quiet_admits, quiet_requests, quiet_ops, port_ops));

  // Registers and pins
  apb_regs.read(ctrl_reg(ctrl, CTRL_STATUS), data);
  tb_check(data[1:0] == 2'd3 && data[11:8] == ERR_NOT_TRANSPARENT && data[23:21] == 3'd0,
           $sformatf("%s: STATUS %h, state %0d, session error %0d, refusal %0d, expected DONE and NOT_TRANSPARENT",
                     what, data, data[1:0], data[11:8], data[23:21]));
  apb_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(!data[ctrl] && data[8+ctrl] && data[16+ctrl], $sformatf("%s: RUN_STATUS %h", what, data));
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_RUN_ERROR] && data[INT_RUN_DONE] && !data[INT_WATCHDOG] && !data[INT_TRANSP_FAIL],
           $sformatf("%s: INT_STATUS %h, expected RUN_ERROR and RUN_DONE", what, data));
  tb_check(error === 1'b1, $sformatf("%s: error_o low after the refusal", what));
  check_pins(data, what);
  for (int k = 0; k < PER_CTRL; k++) begin
    apb_regs.read_check(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * k)), 32'h0,
                        $sformatf("%s: RESULT[%0d]", what, k));
  end
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_FAIL_COUNT), 32'h0, {what, ": FAIL_COUNT"});
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_FIFO_COUNT), 32'h0, {what, ": FIFO_COUNT"});
endtask

task automatic test_infield_refused();
  session_cfg   plain;
  session_cfg   other;
  session_cfg   clean;
  logic [31:0]  data;
  saved_words_t saved [$];
  saved_words_t words;
  int unsigned  picks [$];
  longint       returned;
  int           index;
  apb_regs.lock(8'h06);

  // Every collar of controller 1, not transparent
  plain       = new(1);
  plain.mask  = 16'(low_mask(PER_CTRL));
  plain.pairs = '{make_pair(ALG_MATS_PLUS)};
  configure(apb_regs, plain);
  sb.expect_refusal(plain);
  infield_refusal(1, 8'h02, "controller 1 alone");
  apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data == 32'h0, $sformatf("INT_STATUS %h after the clear", data));
  check_pins(data, "after the clear");

  // The lock rule is unchanged
  returned = cycle;
  jtag_regs.write(hub(HUB_RUN_START), 32'h102, ST_LOCK);
  wait_cycles(40);
  tb_check(count_starts(8'h02, returned, cycle) == 0, "in-field RUN_START from JTAG started a controller APB owns");

  // Refused beside a transparent session of controller 2, which runs
  other = transparent_session(2, '{5, 14}, '{make_pair(ALG_MATS_PLUS), intra_pair(ALG_MATS_PLUS, 2, 1'b1)});
  picks = '{sb.gidx_of(2, 5), sb.gidx_of(2, 14)};
  foreach (picks[i]) begin
    save_words(picks[i], words);
    saved.push_back(words);
  end
  configure(apb_regs, other);
  sb.expect_refusal(plain);
  sb.expect_session(other);
  returned = cycle;
  infield_refusal(1, 8'h06, "controller 1 beside transparent controller 2");
  index = find_start(2, returned, cycle);
  tb_check(index >= 0 && start_notes[index].infield, "START of controller 2 missing or without the in-field flag");
  check_results(apb_regs, other);
  check_fifo(apb_regs, 2);
  expect_clean('{other});
  foreach (picks[i]) compare_words(picks[i], saved[i], "transparent in-field run of controller 2");
  apb_regs.read(ctrl_reg(2, CTRL_STATUS), data);
  tb_check(data[11:8] == ERR_NONE, $sformatf("controller 2 STATUS %h after its in-field run", data));
  apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);

  // Controller 1 made transparent, in the field
  clean = transparent_session(1, '{6, 9, 11}, '{make_pair(ALG_MATS_PLUS)});
  saved.delete();
  picks = '{sb.gidx_of(1, 6), sb.gidx_of(1, 9), sb.gidx_of(1, 11)};
  foreach (picks[i]) begin
    save_words(picks[i], words);
    saved.push_back(words);
  end
  configure(apb_regs, clean);
  sb.expect_session(clean);
  mark_dones();
  apb_regs.write(hub(HUB_RUN_START), 32'h102);
  returned = cycle;

  // A second in-field start while it runs is BUSY
  apb_regs.write(hub(HUB_RUN_START), 32'h102, ST_BUSY);
  wait_dones(8'h02, 200000, "transparent in-field run of controller 1");
  tb_check(count_starts(8'h02, returned - 64, cycle) == 1, $sformatf("%0d START for one in-field run",
                                                                     count_starts(8'h02, returned - 64, cycle)));
  check_results(apb_regs, clean);
  check_fifo(apb_regs, 1);
  expect_clean('{clean});
  foreach (picks[i]) compare_words(picks[i], saved[i], "transparent in-field run of controller 1");
  apb_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(!data[17] && data[9], $sformatf("RUN_STATUS %h after the transparent in-field run", data));
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(!data[INT_RUN_ERROR] && data[INT_RUN_DONE] && !data[INT_TRANSP_FAIL],
           $sformatf("INT_STATUS %h after the transparent in-field run", data));
  check_pins(data, "transparent in-field run");

  // The same controller runs a session that is not transparent without the flag
  run_and_check(apb_regs, one_collar(1, 11, '{make_pair(ALG_MATS_PLUS)}), 50000);
endtask
`TB_TEST(infield_refused)

// ============================================================================
// Period timer: runs, PERIOD writes and the stop
// ============================================================================

task automatic test_period_runs();
  session_cfg  sessions [$];
  longint      old_due;
  longint      stopped;
  apb_regs.lock(8'h06);
  sessions.push_back(one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS)}));
  sessions.push_back(one_transparent(2, 5, '{intra_pair(ALG_MATS_PLUS, 3, 1'b1)}));

  // Reset values
  apb_regs.read_check(hub(HUB_PERIOD_MASK), 32'h0, "PERIOD_MASK after reset");
  apb_regs.read_check(hub(HUB_PERIOD), 32'h0, "PERIOD after reset");
  check_counters("after reset");
  apb_regs.write(hub(HUB_PERIOD), 32'hFF_FFFF);
  apb_regs.read_check(hub(HUB_PERIOD), 32'hFF_FFFF, "PERIOD at its largest value");
  apb_regs.write(hub(HUB_PERIOD_STARTED), 32'h5, ST_ILLEGAL);
  apb_regs.write(hub(HUB_PERIOD_SKIPPED), 32'h5, ST_ILLEGAL);
  check_counters("after writes to the counters");
  stop_timer();

  // Three periods, with the clients writing in between
  client_traffic[sb.gidx_of(1, 11)] = 1'b1;
  client_traffic[sb.gidx_of(2, 5)]  = 1'b1;
  period_setup(sessions, 3);
  for (int k = 2; k <= 3; k++) begin
    expect_sessions(sessions);
    expect_started(k, sessions, $sformatf("expiry %0d of 3 units", k));
  end

  // A new PERIOD mid-count restarts the count
  old_due = expiry_start(4);
  tb_check(cycle < old_due - 400, "checks of the third run ended too close to the next expiry");
  arm_timer(4);
  expect_sessions(sessions);
  wait_until(old_due + EXPIRY_SLACK);
  tb_check(count_starts(8'h06, old_due - EXPIRY_SLACK, cycle) == 0,
           "START on the expiry of the old period after PERIOD was written");
  expect_started(1, sessions, "first expiry after PERIOD changed from 3 to 4 units");

  // The same value written again mid-count
  old_due = expiry_start(2);
  tb_check(cycle < old_due - 200, "checks ended too close to the next expiry");
  arm_timer(4);
  expect_sessions(sessions);
  wait_until(old_due + EXPIRY_SLACK);
  tb_check(count_starts(8'h06, old_due - EXPIRY_SLACK, cycle) == 0,
           "START on the expiry due before PERIOD was written again");
  expect_started(1, sessions, "first expiry after PERIOD was written again");
  expect_sessions(sessions);
  expect_started(2, sessions, "second expiry after PERIOD was written again");

  // PERIOD 0 stops the timer
  stop_timer();
  stopped = cycle;
  foreach (client_traffic[g]) client_traffic[g] = 1'b0;
  wait_cycles(3 * 4 * PERIOD_UNIT);
  tb_check(count_starts(8'hFF, stopped, cycle) == 0, "START after PERIOD was written 0");
  check_counters("after the stop");
  tb_check(model_started == 6, $sformatf("%0d periods started, the test plans 6", model_started));
endtask
`TB_TEST(period_runs)

// ============================================================================
// Period timer: skip causes
// ============================================================================

// A readback or reload over an expiry. Its length is measured first with the
// timer stopped, and the command is then placed to cover an expiry.
task automatic fuse_skip(int unsigned command, session_cfg sessions[$], string what);
  logic [31:0] data;
  longint      issued;
  longint      ended;
  longint      length;
  int unsigned certain;
  int unsigned doubtful;
  int unsigned next;
  issued = cycle;
  fuse_command(command, {what, " with the timer stopped"});
  length = cycle - issued;
  arm_timer(3);
  wait_until(expiry_start(1) - length / 2);
  apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << command));
  issued = cycle;
  do begin
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
  end while (data[4] && cycle < issued + 400000);
  ended = cycle;
  expect_sessions(sessions);

  // Expiries well inside the busy time are skipped, those at its edges may go either way
  certain  = 0;
  doubtful = 0;
  next     = 1;
  while (expiry_start(next) <= ended + EXPIRY_SLACK) begin
    if (expiry_start(next) >= issued + EXPIRY_SLACK && expiry_start(next) <= ended - EXPIRY_SLACK) begin
      certain++;
    end else if (expiry_start(next) >= issued - EXPIRY_SLACK) begin
      doubtful++;
    end
    next++;
  end
  $display("INFO: %s: busy for %0d cycles from %0d, %0d expiries inside, %0d at its edges", what,
           ended - issued, issued, certain, doubtful);
  tb_check(certain >= 1, $sformatf("%s: no expiry inside the busy time", what));
  tb_check(count_starts(ctrl_mask(sessions), issued, cycle) == 0,
           $sformatf("%s: START while FUSE_STATUS was busy", what));
  apb_regs.read(hub(HUB_PERIOD_SKIPPED), data);
  tb_check(data >= model_skipped + certain && data <= model_skipped + certain + doubtful,
           $sformatf("%s: PERIOD_SKIPPED %0d, expected %0d skips more than %0d", what, data, certain,
                     model_skipped));
  model_skipped = data;
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_PERIOD_SKIP], $sformatf("%s: INT_STATUS %h without PERIOD_SKIP", what, data));
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_PERIOD_SKIP | 1 << INT_CHAIN));
  expect_started(next, sessions, {what, ", first expiry after it"});
  stop_timer();
endtask

task automatic test_period_skips();
  session_cfg  sessions [$];
  session_cfg  pair [$];
  session_cfg  outside;
  session_cfg  plain;
  session_cfg  long_run;
  logic [31:0] data;
  logic [31:0] previous[4];
  longint      returned;
  int          index;
  int unsigned gidx;
  apb_regs.lock(8'h07);
  sessions.push_back(one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS)}));
  sessions.push_back(one_transparent(2, 5, '{intra_pair(ALG_MATS_PLUS, 3, 1'b1)}));
  period_setup(sessions, 3);
  stop_timer();

  // PERIOD_MASK zero
  apb_regs.write(hub(HUB_PERIOD_MASK), 32'h0);
  arm_timer(3);
  expect_skip(1, 8'hFF, "PERIOD_MASK zero");
  apb_regs.write(hub(HUB_PERIOD_MASK), 32'h6);
  expect_sessions(sessions);
  expect_started(2, sessions, "PERIOD_MASK set again");
  stop_timer();

  // The run of the previous period still going
  long_run = one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS), make_pair(ALG_MARCH_CM)});
  pair     = '{long_run, sessions[1]};
  configure(apb_regs, long_run);
  arm_timer(1);
  expect_sessions(pair);
  mark_dones();
  catch_start(1, pair, "period of the long run");
  wait_until(expiry_start(2) - EXPIRY_SLACK);
  tb_check(dones[1] == done_mark[1], "controller 1 ended its long run before the next expiry");
  expect_skip(2, 8'h06, "previous run still going");
  stop_timer();
  finish_run(pair, "long run");
  check_counters("long run");
  configure(apb_regs, sessions[0]);

  // RUN_START from APB just before the expiry
  arm_timer(3);
  expect_sessions(sessions);
  expect_started(1, sessions, "period before the APB run");
  wait_until(expiry_start(2) - 300);
  sb.expect_session(sessions[0]);
  mark_dones();
  apb_regs.write(hub(HUB_RUN_START), 32'h2);
  returned = cycle;
  wait_until(expiry_start(2) - EXPIRY_SLACK);
  tb_check(dones[1] == done_mark[1], "controller 1 ended its APB run before the expiry");
  expect_skip(2, 8'h06, "APB run going");
  stop_timer();
  index = find_start(1, returned - 64, returned + 64);
  tb_check(index >= 0 && !start_notes[index].infield && start_notes[index].cycle == returned + write_lag,
           "START of the APB run missing, in-field or off its lag");
  finish_run('{sessions[0]}, "APB run");

  // Lock of a mask controller free, then held by JTAG
  apb_regs.lock(8'h00, 8'h04);
  arm_timer(3);
  expect_skip(1, 8'h06, "controller 2 lock free");
  apb_regs.lock(8'h04);
  expect_sessions(sessions);
  expect_started(2, sessions, "controller 2 locked by APB again");
  stop_timer();
  apb_regs.lock(8'h00, 8'h04);
  jtag_regs.lock(8'h04);
  apb_regs.read_check(hub(HUB_LOCK_STATUS), 32'h1A, "LOCK_STATUS with controller 2 held by JTAG",
                      32'h3F);
  arm_timer(3);
  expect_skip(1, 8'h06, "controller 2 locked by JTAG");
  jtag_regs.lock(8'h00, 8'h04);
  apb_regs.lock(8'h04);
  expect_sessions(sessions);
  expect_started(2, sessions, "controller 2 back from JTAG");
  stop_timer();

  // Readback and reload
  fuse_skip(FUSE_CMD_READBACK, sessions, "readback");
  fuse_skip(FUSE_CMD_RELOAD, sessions, "reload");

  // TRANSP_FAIL from a failing transparent run outside the mask
  gidx    = sb.gidx_of(0, 6);
  outside = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
  sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA1, 7, 13));
  run_and_check(apb_regs, outside, 50000);
  sb.collars[gidx].mem.clear_faults();
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_TRANSP_FAIL] && error === 1'b1,
           $sformatf("INT_STATUS %h error_o %b after a failing transparent run", data, error));
  arm_timer(3);
  expect_skip(1, 8'h06, "TRANSP_FAIL set");
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_TRANSP_FAIL | 1 << INT_RUN_DONE));
  expect_sessions(sessions);
  expect_started(2, sessions, "TRANSP_FAIL cleared");
  stop_timer();

  // RUN_ERROR from an in-field start that is refused
  outside       = new(0);
  outside.mask  = 16'h0040;
  outside.pairs = '{make_pair(ALG_MATS_PLUS)};
  configure(apb_regs, outside);
  sb.expect_refusal(outside);
  mark_dones();
  apb_regs.write(hub(HUB_RUN_START), 32'h101);
  wait_dones(8'h01, 2000, "refused in-field start of controller 0");
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_RUN_ERROR] && !data[INT_WATCHDOG] && !data[INT_TRANSP_FAIL],
           $sformatf("INT_STATUS %h after a refused in-field start", data));
  arm_timer(3);
  expect_skip(1, 8'h06, "RUN_ERROR set");
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_ERROR | 1 << INT_RUN_DONE));
  expect_sessions(sessions);
  expect_started(2, sessions, "RUN_ERROR cleared");
  stop_timer();

  // A mask controller whose session is not transparent refuses the period
  plain       = new(2);
  plain.mask  = 16'h0020;
  plain.pairs = '{make_pair(ALG_MATS_PLUS)};
  configure(apb_regs, plain);
  arm_timer(3);
  sb.expect_session(sessions[0]);
  sb.expect_refusal(plain);
  quiet_start(2);
  mark_dones();
  catch_start(1, sessions, "period over a session that is not transparent");
  wait_dones(8'h06, 40000, "period over a session that is not transparent");
  quiet_enable = 1'b0;
  tb_check(quiet_admits == 0 && quiet_requests == 0 && quiet_ops == 0,
           $sformatf("controller 2 refusing the period: %0d ADMIT, %0d quiesce requests, %0d test operations",
                     quiet_admits, quiet_requests, quiet_ops));
  apb_regs.read(ctrl_reg(2, CTRL_STATUS), data);
  tb_check(data[11:8] == ERR_NOT_TRANSPARENT, $sformatf("controller 2 STATUS %h after the period", data));
  apb_regs.read_check(ctrl_reg(2, CTRL_RESULT_BASE + 12'(4 * 5)), 32'h0,
                      "RESULT[5] of controller 2 after the refused period");
  finish_run('{sessions[0]}, "controller 1 beside the refusal");
  apb_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(data[18] && !data[17], $sformatf("RUN_STATUS %h after the refused period", data));
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_RUN_ERROR], $sformatf("INT_STATUS %h after the refused period", data));
  expect_skip(2, 8'h06, "RUN_ERROR from the refused period");
  configure(apb_regs, sessions[1]);
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_ERROR | 1 << INT_RUN_DONE));
  expect_sessions(sessions);
  expect_started(3, sessions, "controller 2 transparent again");
  stop_timer();

  // WATCHDOG left set after RUN_ERROR is cleared
  gidx    = sb.gidx_of(0, 0);
  outside = one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)});
  read_repair_words(gidx, previous);
  apb_regs.write(hub(HUB_WATCHDOG), 32'd2000);
  mark_dones();
  start_session(apb_regs, outside);
  wait_dones(8'h01, 20000, "watchdog run of controller 0");
  apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
  check_aborted(gidx, previous, ERR_WATCHDOG, "watchdog run of controller 0");
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_WATCHDOG] && data[INT_RUN_ERROR],
           $sformatf("INT_STATUS %h after the watchdog", data));
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_ERROR | 1 << INT_RUN_DONE));
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_WATCHDOG] && !data[INT_RUN_ERROR], $sformatf("INT_STATUS %h, WATCHDOG alone expected",
                                                                 data));
  arm_timer(3);
  expect_skip(1, 8'h06, "WATCHDOG set");
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_WATCHDOG));
  expect_sessions(sessions);
  expect_started(2, sessions, "WATCHDOG cleared");
  stop_timer();
  check_counters("end of the skip causes");
endtask
`TB_TEST(period_skips)

// ============================================================================
// Period timer: RUN_START in the cycle of an expiry
// ============================================================================

// The RUN_START write is placed so that its START, at write_lag after its
// return, falls offset cycles from the START the expiry gives. The expiry
// acts as a RUN_START write would, so offset 0 is the write executed in the
// cycle of the expiry, which the write must win.
task automatic expiry_race_trial(session_cfg sessions[$], int unsigned k, longint wanted, bit infield,
                          longint correction, longint duration, output longint offset,
                          output bit write_first);
  logic [31:0] data;
  sno_status_e status;
  longint      due;
  longint      returned;
  int          index;
  string       name;
  due = expiry_start(k);
  expect_sessions(sessions);
  mark_dones();
  wait_until(due + wanted - write_lag - duration + correction);
  apb_port.access(1'b1, hub(HUB_RUN_START), {23'h0, infield, 8'h02}, status, data);
  returned    = cycle;
  offset      = returned + write_lag - due;
  write_first = status == ST_OK;
  name        = $sformatf("expiry %0d, RUN_START with in-field %0d at offset %0d", k, infield, offset);
  $display("INFO: %s: the %s went first", name, write_first ? "write" : "expiry");
  tb_check(write_first == (offset <= 0),
           $sformatf("%s: the %s went first", name, write_first ? "write" : "expiry"));

  wait_until(due + EXPIRY_SLACK);
  tb_check(count_starts(8'h02, returned - 64, cycle) == 1,
           $sformatf("%s: %0d START messages", name, count_starts(8'h02, returned - 64, cycle)));
  index = find_start(1, returned - 64, cycle);
  if (write_first) begin
    tb_check(index >= 0 && start_notes[index].cycle == returned + write_lag &&
             start_notes[index].infield == infield,
             $sformatf("%s: START of the write missing or off its lag", name));
    model_skipped++;
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_PERIOD_SKIP], $sformatf("%s: INT_STATUS %h without PERIOD_SKIP", name, data));
    apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_PERIOD_SKIP));
  end else begin
    tb_check(index >= 0 && start_notes[index].cycle == due && start_notes[index].infield,
             $sformatf("%s: START of the expiry missing or off its cycle", name));
    model_started++;
  end
  finish_run(sessions, name);
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_DONE));
  check_counters(name);
endtask

task automatic test_period_start_race();
  session_cfg  sessions [$];
  longint      wanted   [$];
  bit          flags    [$];
  longint      called;
  longint      duration;
  longint      correction;
  longint      offset;
  int unsigned k;
  int unsigned outcomes[2];
  bit          write_first;
  bit          hit;
  apb_regs.lock(8'h02);
  sessions.push_back(one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS)}));

  // Length of a hub write from the call to its return
  @(negedge clk);
  called = cycle;
  apb_regs.write(hub(HUB_PERIOD_MASK), 32'h2);
  duration = cycle - called;
  period_setup(sessions, 3);

  wanted     = '{0, 1, -1, 2, -3, 3, 0, 1, -1};
  flags      = '{0, 0, 0, 0, 0, 0, 1, 1, 1};
  outcomes   = '{0, 0};
  correction = 0;
  k          = 2;
  foreach (wanted[i]) begin
    hit = 1'b0;
    for (int attempt = 0; attempt < 3 && !hit; attempt++) begin
      // An expiry too close to aim at runs as usual
      while (expiry_start(k) + wanted[i] - write_lag - duration + correction < cycle + 8) begin
        expect_sessions(sessions);
        expect_started(k, sessions, $sformatf("expiry %0d, too close to aim at", k));
        k++;
      end
      expiry_race_trial(sessions, k, wanted[i], flags[i], correction, duration, offset, write_first);
      outcomes[write_first]++;
      hit        = offset == wanted[i];
      correction += wanted[i] - offset;
      k++;
    end
    tb_check(hit, $sformatf("RUN_START write never placed at offset %0d", wanted[i]));
  end
  stop_timer();
  $display("MEASURE: write first %0d times, expiry first %0d times", outcomes[1], outcomes[0]);
  tb_check(outcomes[0] > 0 && outcomes[1] > 0, "only one order of write and expiry was seen");
endtask
`TB_TEST(period_start_race)

// ============================================================================
// Period timer: a failing in-field run is held for the handler
// ============================================================================

task automatic test_period_fail_hold();
  session_cfg  sessions [$];
  session_cfg  outside;
  logic [31:0] kept   [$];
  logic [31:0] data;
  logic [11:0] offsets [$];
  int unsigned gidx;
  int unsigned outside_gidx;
  apb_regs.lock(8'h03);
  gidx         = sb.gidx_of(1, 11);
  outside_gidx = sb.gidx_of(0, 6);
  sessions.push_back(one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS)}));
  prime_collars(sessions);
  calibrate_write(sessions);
  apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_PERIOD_SKIP));

  // A transparent FAIL sets TRANSP_FAIL without the in-field flag too
  outside = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
  sb.collars[outside_gidx].mem.add_fault(fault_at(FAULT_SA1, 7, 13));
  run_and_check(apb_regs, outside, 50000);
  sb.collars[outside_gidx].mem.clear_faults();
  tb_check(sb.collars[outside_gidx].result.verdict == VERDICT_FAIL, "stuck cell of collar 0.6 passed");
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_TRANSP_FAIL] && !data[INT_RUN_ERROR],
           $sformatf("INT_STATUS %h after a transparent FAIL started without the flag", data));
  check_pins(data, "transparent FAIL");
  apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
  apb_regs.read(hub(HUB_INT_STATUS), data);
  check_pins(data, "TRANSP_FAIL cleared");

  // In-field run over two stuck cells
  sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA1, 1, 37));
  sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA0, 3, 100));
  configure_all(sessions);
  apb_regs.write(hub(HUB_PERIOD_MASK), 32'h2);
  arm_timer(3);
  expect_sessions(sessions);
  mark_dones();
  catch_start(1, sessions, "failing in-field run");
  wait_dones(8'h02, 40000, "failing in-field run");
  tb_check(sb.collars[gidx].result_seen && sb.collars[gidx].result.verdict == VERDICT_FAIL,
           $sformatf("in-field run over stuck cells: verdict %s", sb.collars[gidx].result.verdict.name()));
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_TRANSP_FAIL] && !data[INT_RUN_ERROR] && error === 1'b1,
           $sformatf("INT_STATUS %h error_o %b after the failing in-field run", data, error));
  apb_regs.read(ctrl_reg(1, CTRL_STATUS), data);
  tb_check(data[11:8] == ERR_NONE, $sformatf("STATUS %h, a FAIL verdict is no session error", data));

  // Results and records, read without popping
  offsets = '{CTRL_RESULT_BASE + 12'(4 * 11), CTRL_STATUS, CTRL_FIFO_COUNT, CTRL_FAIL_COUNT,
              CTRL_OVERFLOW_COUNT, CTRL_POP_COUNT, CTRL_SIG_INFO};
  for (int w = 0; w < int'(SIG_WORDS); w++) begin
    offsets.push_back(CTRL_SIG_PRED_BASE + 12'(4 * w));
    offsets.push_back(CTRL_SIG_SEEN_BASE + 12'(4 * w));
  end
  foreach (offsets[i]) begin
    apb_regs.read(ctrl_reg(1, offsets[i]), data);
    kept.push_back(data);
  end
  tb_check(kept[0][2:0] == VERDICT_FAIL && kept[0][13] && kept[2] == sb.fail_total(1) &&
           kept[3] == sb.fail_total(1) && sb.fail_total(1) > 0 && kept[6][0],
           $sformatf("after the failing run: RESULT %h FIFO_COUNT %0d FAIL_COUNT %0d SIG_INFO %h, the model gives %0d records",
                     kept[0], kept[2], kept[3], kept[6], sb.fail_total(1)));

  // Following expiries are skipped and change nothing
  for (int k = 2; k <= 3; k++) begin
    expect_skip(k, 8'h02, $sformatf("expiry %0d with TRANSP_FAIL set", k));
    foreach (offsets[i]) begin
      apb_regs.read_check(ctrl_reg(1, offsets[i]), kept[i],
                          $sformatf("controller 1 offset %h after skipped expiry %0d", offsets[i], k));
    end
  end

  // The handler reads the results and records, then clears TRANSP_FAIL
  check_results(apb_regs, sessions[0]);
  check_fifo(apb_regs, 1);
  sb.collars[gidx].mem.clear_faults();
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_TRANSP_FAIL | 1 << INT_RUN_DONE));
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(!data[INT_TRANSP_FAIL], $sformatf("INT_STATUS %h after the handler cleared TRANSP_FAIL", data));
  check_pins(data, "handler done");
  expect_sessions(sessions);
  expect_started(4, sessions, "first expiry after the handler");
  stop_timer();
  check_counters("end of the failing run");
endtask
`TB_TEST(period_fail_hold)

// ============================================================================
// Period timer: core resets
// ============================================================================

task automatic test_period_reset();
  session_cfg  sessions [$];
  logic [31:0] data;
  longint      due;
  longint      reset_at;
  longint      loaded_low;
  longint      loaded_high;
  int unsigned certain;
  int unsigned doubtful;
  int unsigned next;
  apb_regs.lock(8'h06);
  sessions.push_back(one_transparent(1, 11, '{make_pair(ALG_MATS_PLUS)}));
  sessions.push_back(one_transparent(2, 5, '{intra_pair(ALG_MATS_PLUS, 3, 1'b1)}));
  period_setup(sessions, 3);

  // Core reset halfway to the next expiry
  due = expiry_start(2);
  tb_check(cycle < due - 400, "checks of the first run ended too close to the next expiry");
  wait_until((cycle + due) / 2);
  core_reset();
  reset_at      = cycle;
  timer_units   = 0;
  model_started = 0;
  model_skipped = 0;
  apb_regs.read_check(hub(HUB_PERIOD), 32'h0, "PERIOD after the core reset");
  apb_regs.read_check(hub(HUB_PERIOD_MASK), 32'h0, "PERIOD_MASK after the core reset");
  check_counters("after the core reset");
  apb_regs.read_check(hub(HUB_INT_STATUS), 32'h0, "INT_STATUS after the core reset");
  apb_regs.read_check(hub(HUB_INT_ENABLE), 32'h0, "INT_ENABLE after the core reset");
  apb_regs.read_check(hub(HUB_LOCK_STATUS), 32'h0, "LOCK_STATUS after the core reset");
  apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0, "RUN_STATUS after the core reset");
  wait_repair_ready();

  // Nothing starts until the timer is programmed again
  wait_until(reset_at + 5 * 3 * PERIOD_UNIT);
  tb_check(count_starts(8'hFF, reset_at, cycle) == 0, "START after the core reset without a new PERIOD");
  check_counters("five old periods after the core reset");
  apb_regs.read_check(hub(HUB_INT_STATUS), 32'h0, "INT_STATUS five old periods after the core reset");

  // Programmed again during the power-up load of a second reset
  core_reset();
  reset_at = cycle;
  apb_regs.lock(8'h06);
  apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_PERIOD_SKIP));
  apb_regs.write(hub(HUB_PERIOD_MASK), 32'h6);
  configure_all(sessions);
  expect_sessions(sessions);
  arm_timer(1);
  apb_regs.read(hub(HUB_FUSE_STATUS), data);
  tb_check(data[4] && !data[5], $sformatf("FUSE_STATUS %h, the load ended before the timer was armed",
                                          data));
  loaded_low  = cycle;
  loaded_high = cycle;
  forever begin
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    if (data[5]) begin
      loaded_high = cycle;
      break;
    end
    loaded_low = cycle;
    if (cycle > reset_at + 700000) begin
      tb_fail($sformatf("FUSE_STATUS %h, load not ended", data));
      break;
    end
  end

  // Expiries before the end of the load are skipped
  certain  = 0;
  doubtful = 0;
  next     = 1;
  while (expiry_start(next) <= loaded_high + EXPIRY_SLACK) begin
    if (expiry_start(next) < loaded_low - EXPIRY_SLACK) certain++;
    else doubtful++;
    next++;
  end
  $display("INFO: load ended between %0d and %0d, %0d cycles after the reset, %0d expiries before it, %0d at its end",
           loaded_low, loaded_high, loaded_high - reset_at, certain, doubtful);
  tb_check(certain >= 2, $sformatf("only %0d expiries fell in the power-up load", certain));
  tb_check(count_starts(8'hFF, reset_at, cycle) == 0, "START during the power-up load");
  apb_regs.read(hub(HUB_PERIOD_SKIPPED), data);
  tb_check(data >= certain && data <= certain + doubtful,
           $sformatf("PERIOD_SKIPPED %0d after the load, %0d expiries fell in it", data, certain));
  model_skipped = data;
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_PERIOD_SKIP], $sformatf("INT_STATUS %h after skips in the load", data));
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_PERIOD_SKIP));

  // The timer runs at one unit, so it is stopped before the checks
  mark_dones();
  catch_start(next, sessions, "first expiry after the power-up load");
  stop_timer();
  finish_run(sessions, "first run after the power-up load");
  check_counters("after the power-up load");
endtask
`TB_TEST(period_reset)

// ============================================================================
// REPAIR_HELD after an abort around the grant
// ============================================================================

// RUN_ABORT offset cycles after the quiesce request rises, or 200 cycles
// after the GRANT when offset is negative. A RESULT with readback clear must
// leave REPAIR_HELD as it was, and each trial starts with every bit set.
task automatic held_trial(session_cfg session, int unsigned local_index, bit infield, int offset,
                          string name, output longint grant_after, output longint abort_lead,
                          ref int unsigned outcomes[4]);
  logic [31:0] previous[4];
  logic [31:0] after[4];
  logic [31:0] data;
  sno_result_t result;
  int unsigned gidx;
  longint      rise;
  longint      issue;
  longint      limit;
  longint      returned;
  int          index;
  gidx = sb.gidx_of(session.ctrl, local_index);
  read_repair_words(gidx, previous);
  expect_all_held({name, ", before the run"});
  trace_collar(session.ctrl, local_index);
  sb.expect_session(session);
  mark_dones();
  ready_fell  = 1'b0;
  ready_watch = 1'b1;
  apb_regs.write(hub(HUB_RUN_START), {23'h0, infield, 8'(1 << session.ctrl)});
  returned = cycle;
  limit    = cycle + 5000;
  while (quiesce_req[gidx] !== 1'b1 && cycle < limit) @(posedge clk);
  rise = cycle;
  if (offset < 0) begin
    while (trace_grant < 0 && cycle < limit) @(posedge clk);
    wait_cycles(200);
  end else begin
    wait_cycles(offset);
  end
  issue = cycle;
  apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
  wait_dones(8'(1 << session.ctrl), 20000, name);
  wait_cycles(8);
  ready_watch  = 1'b0;
  trace_enable = 1'b0;
  grant_after  = trace_grant - rise;
  abort_lead   = trace_abort - issue;
  $display("INFO: %s: %s", name, trace_string());
  index = find_start(session.ctrl, returned - 64, cycle);
  tb_check(index >= 0 && start_notes[index].infield == infield,
           $sformatf("%s: START %s", name, index < 0 ? "missing" : "with the wrong in-field flag"));

  apb_regs.read(ctrl_reg(session.ctrl, CTRL_RESULT_BASE + 12'(4 * local_index)), data);
  if (trace_grant < 0) begin
    outcomes[0]++;
    tb_check(sb.collars[gidx].denied && data[2:0] == VERDICT_DENIED && data[8:5] == ERR_ABORTED &&
             !data[12] && !data[14] && data[13] == session.transparent,
             $sformatf("%s: RESULT %h after a DENY", name, data));
    read_repair_words(gidx, after);
    for (int w = 0; w < 4; w++) begin
      tb_check(after[w] == previous[w], $sformatf("%s: REPAIR word %0d is %h after a DENY, was %h", name,
                                                  w, after[w], previous[w]));
    end
    check_fifo(apb_regs, session.ctrl);
  end else if (!sb.collars[gidx].result_seen) begin
    tb_fail($sformatf("%s: GRANT without a RESULT", name));
  end else begin
    result = sb.collars[gidx].result;
    tb_check(data[14:0] == {result.readback, result.transparent, result_bits(result)} &&
             result.transparent == session.transparent,
             $sformatf("%s: RESULT register %h, sideband result %h", name, data,
                       {result.readback, result.transparent, result_bits(result)}));
    if (result.verdict == VERDICT_PASS) begin
      outcomes[3]++;
      check_results(apb_regs, session);
      check_fifo(apb_regs, session.ctrl);
    end else begin
      check_aborted(gidx, previous, ERR_ABORTED, name);
      if (!result.readback) begin
        outcomes[1]++;
        $display("INFO: %s: GRANT answered by the RESULT %0d cycles later", name,
                 trace_result - trace_grant);
        tb_check(!result.held && trace_writes == 0 && sb.collars[gidx].ops_seen == 0 &&
                 !trace_pins_moved,
                 $sformatf("%s: readback clear with held %0d, %0d repair writes, %0d operations, pins moved %0d",
                           name, result.held, trace_writes, sb.collars[gidx].ops_seen,
                           trace_pins_moved));
        tb_check(trace_own_gnt < 0 || trace_own_gnt > trace_abort,
                 $sformatf("%s: readback clear, own_gnt at %0d before the ABORT at %0d", name,
                           trace_own_gnt, trace_abort));
      end else begin
        outcomes[2]++;
        tb_check(result.held, $sformatf("%s: readback of a stage holding its entry gave held clear", name));
        tb_check(trace_own_gnt >= 0 && trace_own_gnt <= trace_abort + 1,
                 $sformatf("%s: readback set, own_gnt at %0d, ABORT at %0d", name, trace_own_gnt,
                           trace_abort));
      end
    end
  end
  expect_all_held(name);
  tb_check(!ready_fell, $sformatf("%s: repair_ready_o fell during the run", name));
endtask

// Abort swept across the GRANT after a measuring trial
task automatic held_sweep(session_cfg session, int unsigned local_index, bit infield, string what);
  int unsigned outcomes[4];
  longint      grant_after;
  longint      lead;
  int          first;
  outcomes = '{0, 0, 0, 0};
  held_trial(session, local_index, infield, -1, {what, ", abort 200 cycles after the GRANT"},
             grant_after, lead, outcomes);
  $display("INFO: %s: GRANT %0d cycles after the quiesce request, ABORT %0d cycles after the write",
           what, grant_after, lead);
  first = int'(grant_after - lead) - 3;
  if (first < 0) first = 0;
  for (int offset = first; offset < first + 12; offset++) begin
    held_trial(session, local_index, infield, offset, $sformatf("%s, abort offset %0d", what, offset),
               grant_after, lead, outcomes);
  end
  $display("MEASURE: %s: %0d denied, %0d answered with readback clear, %0d with readback set, %0d passed",
           what, outcomes[0], outcomes[1], outcomes[2], outcomes[3]);
  tb_check(outcomes[1] > 0, $sformatf("%s: no ABORT crossed the GRANT", what));
endtask

task automatic test_held_infield_abort();
  session_cfg session;
  apb_regs.lock(8'h01);
  run_and_check(apb_regs, one_collar(0, 6, '{make_pair(ALG_MATS_PLUS)}), 50000);
  expect_all_held("after the run that is not transparent");
  session = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)});
  configure(apb_regs, session);
  held_sweep(session, 6, 1'b1, "in-field transparent run");
endtask
`TB_TEST(held_infield_abort)

task automatic test_held_abort_before_grant();
  session_cfg session;
  apb_regs.lock(8'h01);
  expect_all_held("after the power-up load");
  session = one_collar(0, 6, '{make_pair(ALG_MATS_PLUS)});
  configure(apb_regs, session);
  held_sweep(session, 6, 1'b0, "run that is not transparent");
endtask
`TB_TEST(held_abort_before_grant)

`endif
