// ============================================================================
// tb_sideband_tests.svh : sideband crossings, run watchdog and lock races
// ============================================================================

// ============================================================================
// Sideband watch of one collar
// ============================================================================

typedef struct packed {
  sno_sb_down_e kind;
  longint       cycle;
  longint       result_shown;
} down_event_t;

bit          watch_enable;
int unsigned watch_ctrl;
int unsigned watch_local;
int unsigned watch_grants;
int unsigned watch_results;
longint      watch_grant_cycle;
longint      watch_result_shown;
sno_result_t watch_result;
down_event_t watch_events [$];

// Idle cycles of the watched collar that a hub PAUSE explains
bit          hub_paused;
int unsigned hub_pause_gap;
longint      hub_pause_cycle;
longint      hub_resume_cycle;

initial begin
  watch_enable  = 1'b0;
  hub_paused    = 1'b0;
  hub_pause_gap = 0;
end

task automatic watch_collar(int unsigned ctrl, int unsigned local_index);
  watch_ctrl         = ctrl;
  watch_local        = local_index;
  watch_grants       = 0;
  watch_results      = 0;
  watch_result_shown = -1;
  watch_events.delete();
  watch_enable       = 1'b1;
endtask

always @(posedge clk) begin
  sno_sb_up_t   up;
  sno_sb_down_t down;
  down_event_t  event_seen;
  int unsigned  gidx;
  bit           test_op;
  if (rst_n === 1'b1 && watch_enable) begin
    up   = dut.sb_up[watch_ctrl];
    down = dut.sb_down[watch_ctrl];
    gidx = watch_ctrl * PER_CTRL + watch_local;

    if (up.valid && up.kind == SB_RESULT && int'(up.collar) == watch_local) begin
      if (watch_result_shown < 0) watch_result_shown = cycle;
      if (dut.sb_up_ready[watch_ctrl]) begin
        watch_results++;
        watch_result       = up.result;
      end
    end

    if (down.valid && dut.sb_down_ready[watch_ctrl] && int'(down.collar) == watch_local) begin
      case (down.kind)
        SB_GRANT: begin
          watch_grants++;
          watch_grant_cycle  = cycle;
          watch_result_shown = -1;
          watch_results      = 0;
          watch_events.delete();
          hub_paused         = 1'b0;
          hub_pause_gap      = 0;
          hub_resume_cycle   = -1;
        end
        SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR: begin
          event_seen.kind         = down.kind;
          event_seen.cycle        = cycle;
          event_seen.result_shown = watch_result_shown;
          watch_events.push_back(event_seen);
          if (down.kind == SB_PAUSE && !hub_paused) begin
            hub_paused      = 1'b1;
            hub_pause_cycle = cycle;
          end
          if (down.kind == SB_RESUME) hub_resume_cycle = cycle;
        end
        default: ;
      endcase
    end

    // A pass held by the hub has gaps that no pause element explains. Every
    // idle cycle after the first PAUSE of the grant is added to the expected
    // pause cycles, and the test bounds their sum by the PAUSE to RESUME time.
    test_op = (mem_req[gidx].a.en && !(fn_req[gidx].a.req && fn_rsp[gidx].gnt_a)) ||
              (mem_req[gidx].b.en && !(fn_req[gidx].b.req && fn_rsp[gidx].gnt_b));
    if (hub_paused && !test_op && sb.collars[gidx].granted && sb.collars[gidx].in_pass) begin
      sb.collars[gidx].pause_cycles++;
      hub_pause_gap++;
    end
  end
end

function automatic string kind_name(sno_sb_down_e kind);
  case (kind)
    SB_PAUSE:        return "PAUSE";
    SB_RESUME:       return "RESUME";
    SB_ABORT_COLLAR: return "ABORT_COLLAR";
    default:         return kind.name();
  endcase
endfunction

function automatic session_cfg only_collar(session_cfg session, int unsigned local_index);
  session_cfg part;
  part              = new(session.ctrl);
  part.mask         = 16'(1) << local_index;
  part.pairs        = session.pairs;
  part.scramble     = session.scramble;
  part.user_program = session.user_program;
  return part;
endfunction

task automatic read_repair_words(int unsigned gidx, output logic [31:0] words[4]);
  for (int w = 0; w < 4; w++) apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 4 * w)), words[w]);
endtask

function automatic logic [12:0] result_bits(sno_result_t result);
  return {result.held, result.diagnostic, result.interact_na, result.pair_na, result.error,
          result.bira, result.verdict};
endfunction

// An ABORTED result leaves the table entry alone, except that held sets its
// applied flag
task automatic check_aborted_entry(int unsigned gidx, logic [31:0] previous[4], sno_result_t result,
                                   string name);
  logic [31:0] after[4];
  logic [31:0] expected[4];
  expected = previous;
  if (result.held) expected[3][0] = 1'b1;
  read_repair_words(gidx, after);
  for (int w = 0; w < 4; w++) begin
    tb_check(after[w] == expected[w], $sformatf("%s: REPAIR word %0d is %h after an ABORTED result with held %0d, was %h",
                                                name, w, after[w], result.held, previous[w]));
  end
endtask

// ============================================================================
// PAUSE, RESUME and ABORT_COLLAR crossing a RESULT
// ============================================================================

// Idle cycles a PAUSE may add beyond its hold, for the stop and restart
localparam int unsigned PAUSE_SLACK = 8;

typedef enum int {
  CROSS_PAUSE,
  CROSS_RESUME,
  CROSS_ABORT_COLLAR
} cross_plan_e;

task automatic test_sideband_cross();
  session_cfg   session;
  session_cfg   second;
  sno_result_t  reference;
  longint       duration;
  int unsigned  gidx;
  int unsigned  crossed  [3];
  int unsigned  decided[3];
  int unsigned  aborted;
  int unsigned  steps;
  cross_plan_e  plan;
  int unsigned  backs    [$];
  int unsigned  timeouts [$];
  int           last_offset;
  gidx          = sb.gidx_of(0, 6);
  session       = new(0);
  session.mask  = 16'h0140;
  session.pairs = '{make_pair(ALG_MATS_PLUS, BG_CHECKER)};
  second        = only_collar(session, 8);
  foreach (crossed[i]) begin
    crossed[i]   = 0;
    decided[i] = 0;
  end
  aborted = 0;
  steps   = 0;
  apb_regs.lock(8'h01);
  configure(apb_regs, session);

  // Undisturbed run gives the result and the grant to RESULT time
  watch_collar(0, 6);
  sb.expect_session(session);
  apb_regs.write(hub(HUB_RUN_START), 32'h1);
  wait_done(apb_regs, 8'h01, 50000, 100);
  check_results(apb_regs, session);
  check_fifo(apb_regs, 0);
  tb_check(watch_results == 1 && watch_grants == 1 && watch_result_shown > watch_grant_cycle,
           $sformatf("reference run: %0d grants, %0d results", watch_grants, watch_results));
  reference = watch_result;
  duration  = watch_result_shown - watch_grant_cycle;
  $display("MEASURE: collar 0.6 RESULT shown %0d cycles after its GRANT", duration);

  // The acknowledge falls once per run, swept over the last cycles of the
  // collar. The RESUME plan returns it after one to three cycles and the
  // ABORT_COLLAR plan never returns it, under short quiesce timeouts.
  for (int p = 0; p < 3; p++) begin
    plan = cross_plan_e'(p);
    case (plan)
      CROSS_PAUSE: begin
        backs    = '{80};
        timeouts = '{1024};
      end
      CROSS_RESUME: begin
        backs    = '{1, 2, 3};
        timeouts = '{1024};
      end
      default: begin
        backs    = '{0};
        timeouts = '{1, 2, 4, 8};
      end
    endcase

    // Collar 0.8 is admitted while the short timeout is being restored. No
    // ABORT_COLLAR can follow a RESULT the hub has taken, so that plan stops
    // short of it.
    client_ack_delay[sb.gidx_of(0, 8)] = plan == CROSS_ABORT_COLLAR ? 40 : 4;
    last_offset = plan == CROSS_ABORT_COLLAR ? -1 : 2;
    foreach (timeouts[t]) begin
      foreach (backs[b]) begin
        for (longint offset = duration - 24; offset <= duration + last_offset; offset++) begin
          cross_step(session, second, gidx, reference, duration, offset, backs[b], timeouts[t],
                     crossed, decided, aborted);
          steps++;
        end
      end
    end
  end

  $display("MEASURE: %0d runs, crossings PAUSE %0d RESUME %0d ABORT_COLLAR %0d, after the decision %0d %0d %0d, %0d aborted collars",
           steps, crossed[0], crossed[1], crossed[2], decided[0], decided[1], decided[2],
           aborted);
  tb_check(crossed[0] > 0, "no PAUSE reached the controller after its RESULT left");
  tb_check(crossed[1] > 0, "no RESUME reached the controller after its RESULT left");
  tb_check(crossed[2] > 0, "no ABORT_COLLAR reached the controller after its RESULT left");

  // Undisturbed run after the sweep
  client_ack_delay[sb.gidx_of(0, 8)] = 4;
  watch_enable = 1'b0;
  run_and_check(apb_regs, session, 50000);
endtask

function automatic bit abort_collar_seen();
  foreach (watch_events[i]) if (watch_events[i].kind == SB_ABORT_COLLAR) return 1'b1;
  return 1'b0;
endfunction

task automatic cross_step(session_cfg session, session_cfg second, int unsigned gidx,
                          sno_result_t reference, longint duration, longint offset,
                          int unsigned back, int unsigned timeout, ref int unsigned crossed[3],
                          ref int unsigned decided[3], ref int unsigned aborted);
  logic [31:0] entry_before[4];
  logic [31:0] entry_after [4];
  logic [31:0] data;
  string       name;
  longint      limit;
  bit          must_abort;
  bit          may_abort;
  int unsigned index;
  int unsigned errors;
  longint      abort_at;
  name   = $sformatf("back %0d timeout %0d offset %0d", back, timeout, offset);
  errors = tb_errors;
  read_repair_words(gidx, entry_before);
  watch_collar(0, 6);
  hub_pause_gap = 0;
  sb.expect_session(session);
  apb_regs.write(hub(HUB_RUN_START), 32'h1);

  limit = cycle + 20000;
  while (watch_grants == 0 && cycle < limit) @(posedge clk);
  if (watch_grants == 0) begin
    tb_fail($sformatf("%s: collar 0.6 not granted", name));
    return;
  end

  // A short timeout would deny the admission, so it is set after the grant
  if (timeout != QUIESCE_TIMEOUT_RESET) apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'(timeout));
  tb_check(cycle < watch_grant_cycle + offset, $sformatf("%s: timeout written too late", name));
  while (cycle < watch_grant_cycle + offset) @(posedge clk);
  @(negedge clk);
  client_drop_back[gidx] = back;
  client_drop_ack[gidx]  = 1'b1;

  // The next collar must be admitted under the reset timeout again
  if (timeout != QUIESCE_TIMEOUT_RESET) begin
    limit = cycle + 4000;
    while (!abort_collar_seen() && watch_result_shown < 0 &&
           cycle < watch_grant_cycle + duration - 2 && cycle < limit) begin
      @(posedge clk);
    end
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
  end
  wait_done(apb_regs, 8'h01, 40000, 100);
  client_drop_ack[gidx]  = 1'b0;
  client_drop_back[gidx] = 0;

  // Exactly one RESULT, and the messages classed against it
  tb_check(watch_grants == 1 && watch_results == 1,
           $sformatf("%s: %0d grants and %0d results of collar 0.6", name, watch_grants,
                     watch_results));
  must_abort = 1'b0;
  may_abort  = 1'b0;
  abort_at   = -1;
  foreach (watch_events[i]) begin
    index = watch_events[i].kind == SB_PAUSE ? 0 : watch_events[i].kind == SB_RESUME ? 1 : 2;
    if (watch_events[i].result_shown >= 0) begin
      crossed[index]++;
      $display("INFO: %s: %s accepted %0d cycles after the RESULT was shown", name,
               kind_name(watch_events[i].kind), watch_events[i].cycle - watch_events[i].result_shown);
    end else if (watch_result_shown >= 0 && watch_result_shown <= watch_events[i].cycle + 3) begin
      decided[index]++;
      if (index == 2) may_abort = 1'b1;
    end else if (index == 2) begin
      must_abort = 1'b1;
      abort_at   = watch_events[i].cycle - watch_grant_cycle;
    end
  end

  // The RESULT stands unless an ABORT_COLLAR came first
  if (watch_result.verdict == VERDICT_ABORTED) begin
    aborted++;
    tb_check(must_abort || may_abort, $sformatf("%s: collar ABORTED without an ABORT_COLLAR ahead of its RESULT",
                                                name));
    tb_check(watch_result.error == ERR_QUIESCE_TIMEOUT,
             $sformatf("%s: ABORTED with error %s", name, watch_result.error.name()));
    check_aborted_entry(gidx, entry_before, watch_result, name);
  end else begin
    tb_check(!must_abort,
             $sformatf("%s: ABORT_COLLAR accepted %0d cycles after the GRANT, last operation at %0d, RESULT shown at %0d with verdict %s",
                       name, abort_at, sb.collars[gidx].last_op_cycle - watch_grant_cycle,
                       watch_result_shown - watch_grant_cycle, watch_result.verdict.name()));
    tb_check(watch_result == reference,
             $sformatf("%s: RESULT %h differs from the undisturbed %h", name, watch_result,
                       reference));
    check_table_entry(apb_regs, sb.collars[gidx]);
    read_repair_words(gidx, entry_after);
    for (int w = 0; w < 4; w++) begin
      tb_check(entry_after[w] == repair_word(watch_result.repair, 2'(w)),
               $sformatf("%s: REPAIR word %0d is %h, the RESULT entry gives %h", name, w,
                         entry_after[w], repair_word(watch_result.repair, 2'(w))));
    end
  end
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * 6)), data);
  tb_check(data[12:0] == result_bits(watch_result),
           $sformatf("%s: RESULT[6] %h differs from the sideband result", name, data));

  // Next collar, counters and records
  check_results(apb_regs, second);
  check_fifo(apb_regs, 0);
  apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, {name, ": WEIGHT_SUM"});
  apb_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(data[8] && !data[0] && data[16] == (watch_result.verdict == VERDICT_ABORTED),
           $sformatf("%s: RUN_STATUS %h", name, data));
  tb_check(quiesce_req[gidx] == 1'b0 && !admit_open[0] && !grant_open[0],
           $sformatf("%s: quiesce request or sideband exchange left open", name));
  if (hub_pause_gap != 0 && watch_result.verdict != VERDICT_ABORTED) begin
    $display("INFO: %s: %0d cycles held by the hub, RESUME %0d cycles after PAUSE", name,
             hub_pause_gap, hub_resume_cycle - hub_pause_cycle);
    tb_check(hub_resume_cycle > hub_pause_cycle &&
             hub_pause_gap <= hub_resume_cycle - hub_pause_cycle + PAUSE_SLACK,
             $sformatf("%s: %0d idle cycles for a PAUSE held %0d cycles", name, hub_pause_gap,
                       hub_resume_cycle - hub_pause_cycle));
  end
  if (tb_errors != errors) $display("INFO: %s: %0d errors in this run", name, tb_errors - errors);
endtask

// ============================================================================
// Run watchdog
// ============================================================================

localparam int unsigned WATCHDOG_SHORT = 6000;

task automatic check_watchdog_interrupt(string name);
  logic [31:0] data;
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_WATCHDOG] && data[INT_RUN_ERROR],
           $sformatf("%s: INT_STATUS %h lacks WATCHDOG or RUN_ERROR", name, data));
  wait_cycles(4);
  tb_check(irq === 1'b1, $sformatf("%s: irq_o low with INT_WATCHDOG enabled", name));
  tb_check(error === 1'b1, $sformatf("%s: error_o low after the watchdog", name));
  apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);
  wait_cycles(4);
  tb_check(irq === 1'b0 && error === 1'b0, $sformatf("%s: irq_o or error_o high after the clear", name));
endtask

// ABORT follows START by the watchdog period
task automatic check_watchdog_abort(int unsigned ctrl, int unsigned aborts_before, string name);
  longint elapsed;
  elapsed = abort_cycle[ctrl] - start_cycle[ctrl];
  tb_check(aborts[ctrl] == aborts_before + 1,
           $sformatf("%s: %0d ABORT messages to controller %0d", name, aborts[ctrl] - aborts_before,
                     ctrl));
  $display("MEASURE: %s: ABORT %0d cycles after START, WATCHDOG %0d", name, elapsed, WATCHDOG_SHORT);
  tb_check(elapsed >= WATCHDOG_SHORT - 4 && elapsed <= WATCHDOG_SHORT + 64,
           $sformatf("%s: ABORT %0d cycles after START", name, elapsed));
endtask

// A collar whose client never acknowledges holds the admission queue until
// the watchdog ends the run, while a collar of another controller is granted
task automatic test_watchdog_quiesce();
  session_cfg   first;
  session_cfg   other;
  session_cfg   list[$];
  logic [31:0]  data;
  logic [31:0]  entry_before[4];
  int unsigned  stuck;
  int unsigned  running;
  int unsigned  aborts_before[2];
  sno_verdict_e verdict;
  stuck   = sb.gidx_of(0, 8);
  running = sb.gidx_of(1, 1);
  apb_regs.lock(8'h03);
  sb.collars[running].mem.add_fault(fault_at(FAULT_SA1, 3, 800));

  first       = new(0);
  first.mask  = 16'h0140;
  first.pairs = '{make_pair(ALG_MATS_PLUS)};
  other       = one_collar(1, 1, '{make_pair(ALG_MATS_PLUS)});
  configure(apb_regs, first);
  configure(apb_regs, other);
  sb.expect_session(first);
  sb.expect_session(other);
  read_repair_words(running, entry_before);
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'hFFFF);
  apb_regs.write(hub(HUB_WATCHDOG), WATCHDOG_SHORT);
  apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_WATCHDOG));
  client_never_ack[stuck] = 1'b1;
  aborts_before[0] = aborts[0];
  aborts_before[1] = aborts[1];
  apb_regs.write(hub(HUB_RUN_START), 32'h3);
  wait_done(apb_regs, 8'h03, 3 * WATCHDOG_SHORT, 200);
  client_never_ack[stuck] = 1'b0;
  check_watchdog_abort(0, aborts_before[0], "controller 0");
  check_watchdog_abort(1, aborts_before[1], "controller 1");

  // Collar 0.6 finished before the watchdog
  check_results(apb_regs, only_collar(first, 6));

  // The waiting admission is denied and its request withdrawn
  tb_check(sb.collars[stuck].denied, "collar 0.8 not denied after the watchdog");
  tb_check(sb.collars[stuck].deny_reason inside {ERR_ABORTED, ERR_WATCHDOG},
           $sformatf("collar 0.8 denied with %s", sb.collars[stuck].deny_reason.name()));
  $display("INFO: collar 0.8 denied with %s", sb.collars[stuck].deny_reason.name());
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * 8)), data);
  tb_check(data[2:0] == VERDICT_DENIED && data[8:5] == sb.collars[stuck].deny_reason && !data[12],
           $sformatf("RESULT[8] of controller 0 is %h", data));
  tb_check(quiesce_req[stuck] == 1'b0, "quiesce request of collar 0.8 still high");
  apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
  tb_check(data[11:8] == sb.collars[stuck].deny_reason,
           $sformatf("controller 0 session error %0d", data[11:8]));

  // The granted collar ends ABORTED with WATCHDOG and keeps its table entry
  tb_check(sb.collars[running].result_seen, "no RESULT of collar 1.1");
  verdict = sno_verdict_e'(sb.collars[running].result.verdict);
  tb_check(verdict == VERDICT_ABORTED && sb.collars[running].result.error == ERR_WATCHDOG,
           $sformatf("collar 1.1 verdict %s error %s, expected ABORTED with WATCHDOG", verdict.name(),
                     sb.collars[running].result.error.name()));
  apb_regs.read(ctrl_reg(1, CTRL_RESULT_BASE + 12'(4 * 1)), data);
  tb_check(data[12:0] == result_bits(sb.collars[running].result),
           $sformatf("RESULT[1] of controller 1 is %h", data));
  check_aborted_entry(running, entry_before, sb.collars[running].result, "collar 1.1");
  apb_regs.read(ctrl_reg(1, CTRL_STATUS), data);
  tb_check(data[11:8] == ERR_WATCHDOG, $sformatf("controller 1 session error %0d", data[11:8]));
  tb_check(sb.fail_total(1) > 0, "the stuck cell of collar 1.1 was not reached before the watchdog");
  check_fifo(apb_regs, 0);
  check_fifo(apb_regs, 1);

  apb_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(data[23:16] == 8'h03 && data[15:8] == 8'h03 && data[7:0] == 8'h00,
           $sformatf("RUN_STATUS %h after the watchdog", data));
  apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, "WEIGHT_SUM after the watchdog");
  tb_check(quiesce_req == '0, "quiesce requests high after the watchdog");
  check_watchdog_interrupt("quiesce watchdog");

  // Clean rerun with the watchdog off
  apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'd1024);
  expect_bira = 1'b1;
  list = '{first, other};
  run_sessions(apb_regs, list, 400000);
  foreach (list[i]) begin
    check_results(apb_regs, list[i]);
    check_fifo(apb_regs, list[i].ctrl);
  end
  apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0000_0300, "RUN_STATUS after the rerun");
  sb.collars[running].mem.clear_faults();
endtask

// ============================================================================
// Run watchdog with a silent ring node
// ============================================================================

// Requests for the muted node are taken off its input link, one clk edge
// per flit, in the way the ring corruption forces the whole hop vector
int          mute_node = -1;
bit          mute_open;
int unsigned muted_packets;

initial begin
  mute_open     = 1'b0;
  muted_packets = 0;
end

always @(negedge clk) begin
  sno_flit_t [NUM_CTRL:0] hops;
  sno_pkt_hdr_t           header;
  if (mute_node >= 0) begin
    hops = dut.ring_hop;
    if (hops[mute_node].valid && hops[mute_node].sop) begin
      header    = sno_pkt_hdr_t'(hops[mute_node].data);
      mute_open = (header.ptype == PKT_READ || header.ptype == PKT_WRITE) &&
                  int'(header.node) == mute_node;
      if (mute_open) muted_packets++;
    end
    if (hops[mute_node].valid && mute_open) begin
      if (hops[mute_node].eop) mute_open = 1'b0;
      hops[mute_node] = '0;
      force dut.ring_hop = hops;
      @(posedge clk);
      #0.2 release dut.ring_hop;
    end
  end else begin
    mute_open = 1'b0;
  end
end

task automatic test_watchdog_ring();
  session_cfg  session;
  word_list_t  prog;
  logic [31:0] data;
  logic [31:0] links_before;
  logic [31:0] links_after;
  logic [31:0] entry_before[4];
  int unsigned gidx;
  int unsigned aborts_before;
  longint      limit;
  gidx = sb.gidx_of(1, 11);
  apb_regs.lock(8'h02);

  // A long pause element keeps the collar granted past the watchdog
  prog = '{march_word(DIR_UP, '{OP_W0}), pause_word(200000), march_word(DIR_DOWN, '{OP_R0, OP_W1}),
           march_word(DIR_UP, '{OP_R1})};
  session              = one_collar(1, 11, '{make_pair(ALG_USER)});
  session.user_program = prog;
  configure(apb_regs, session);
  sb.expect_session(session);
  read_repair_words(gidx, entry_before);
  apb_regs.read(hub(HUB_NET_LINK), links_before);
  apb_regs.write(hub(HUB_WATCHDOG), WATCHDOG_SHORT);
  apb_regs.write(hub(HUB_INT_ENABLE), 32'(1 << INT_WATCHDOG));
  aborts_before = aborts[1];
  apb_regs.write(hub(HUB_RUN_START), 32'h2);

  // Node 1 goes silent once the collar is in its pause
  limit = cycle + 20000;
  while (sb.collars[gidx].ops_seen < 64 && cycle < limit) @(posedge clk);
  tb_check(sb.collars[gidx].ops_seen == 64, $sformatf("collar 1.11 issued %0d operations before the pause",
                                                      sb.collars[gidx].ops_seen));
  mute_node = 1;
  jtag_regs.read(ctrl_reg(1, CTRL_STATUS), data, ST_LINK);
  wait_done(apb_regs, 8'h02, 3 * WATCHDOG_SHORT, 200);
  jtag_regs.read(ctrl_reg(1, CTRL_RESULT_BASE + 12'(4 * 11)), data, ST_LINK);
  tb_check(sb.collars[gidx].ops_seen == 64, $sformatf("collar 1.11 issued %0d operations in its pause",
                                                      sb.collars[gidx].ops_seen));
  check_watchdog_abort(1, aborts_before, "silent node");

  // Sideband view while the node is silent
  tb_check(sb.collars[gidx].result_seen && sb.collars[gidx].result.verdict == VERDICT_ABORTED &&
           sb.collars[gidx].result.error == ERR_WATCHDOG,
           $sformatf("collar 1.11 result seen %0d verdict %0d error %0d, expected ABORTED with WATCHDOG",
                     sb.collars[gidx].result_seen, sb.collars[gidx].result.verdict,
                     sb.collars[gidx].result.error));
  apb_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(data[17] && data[9] && !data[1], $sformatf("RUN_STATUS %h after the watchdog", data));
  apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, "WEIGHT_SUM after the watchdog");
  tb_check(quiesce_req[gidx] == 1'b0, "quiesce request of collar 1.11 still high");
  apb_regs.read(hub(HUB_NET_LINK), links_after);
  tb_check(links_after == links_before + 2, $sformatf("NET_LINK went from %0d to %0d over two silent accesses",
                                                      links_before, links_after));
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_LINK], $sformatf("INT_STATUS %h lacks LINK", data));
  check_watchdog_interrupt("ring watchdog");

  // Two LINK errors stay below the node-down limit, so the node answers again
  mute_node = -1;
  $display("MEASURE: %0d requests for node 1 taken off the ring", muted_packets);
  apb_regs.read(ctrl_reg(1, CTRL_STATUS), data);
  tb_check(data[1:0] == 2'd3 && data[11:8] == ERR_WATCHDOG,
           $sformatf("controller 1 STATUS %h, expected DONE with session error WATCHDOG", data));
  apb_regs.read(ctrl_reg(1, CTRL_RESULT_BASE + 12'(4 * 11)), data);
  tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == ERR_WATCHDOG,
           $sformatf("RESULT[11] of controller 1 is %h", data));
  tb_check(data[12:0] == result_bits(sb.collars[gidx].result),
           $sformatf("RESULT[11] %h differs from the sideband result", data));
  check_aborted_entry(gidx, entry_before, sb.collars[gidx].result, "collar 1.11");
  check_fifo(apb_regs, 1);

  // Clean rerun, the same program with a short pause
  apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
  session.user_program[1] = pause_word(100);
  run_and_check(apb_regs, session, 50000);
  apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0000_0200, "RUN_STATUS after the rerun");
  run_and_check(apb_regs, one_collar(1, 11, '{make_pair(ALG_MATS_PLUS)}), 50000);
endtask

// ============================================================================
// RUN_START racing a lock change
// ============================================================================

typedef enum logic [1:0] {
  OWNER_FREE = 2'd0,
  OWNER_JTAG = 2'd1,
  OWNER_APB  = 2'd2
} owner_e;

typedef struct {
  string  name;
  owner_e initial_owner;
  bit     start_jtag;
  logic [31:0] lock_word;
} race_case_t;

typedef struct packed {
  logic   start_ok;
  logic   lock_ok;
  owner_e owner;
} race_outcome_t;

// Lock rules of one controller for a LOCK_CTRL write of bit 0
function automatic bit lock_write(owner_e owner, owner_e source, logic [31:0] word,
                                  output owner_e next);
  next = owner;
  if (word[31] && source == OWNER_APB) return 1'b0;
  if (word[31] && word[0] && next == OWNER_APB) next = OWNER_FREE;
  if (word[0] && next != OWNER_FREE && next != source) return 1'b0;
  if (word[8] && next != source) return 1'b0;
  if (word[0]) next = source;
  if (word[8]) next = OWNER_FREE;
  return 1'b1;
endfunction

function automatic race_outcome_t race_model(race_case_t race, bit start_first);
  race_outcome_t outcome;
  owner_e        start_source;
  owner_e        lock_source;
  owner_e        next;
  start_source = race.start_jtag ? OWNER_JTAG : OWNER_APB;
  lock_source  = race.start_jtag ? OWNER_APB : OWNER_JTAG;
  if (start_first) outcome.start_ok = race.initial_owner == start_source;
  outcome.lock_ok = lock_write(race.initial_owner, lock_source, race.lock_word, next);
  outcome.owner   = next;
  if (!start_first) outcome.start_ok = next == start_source;
  return outcome;
endfunction

task automatic set_owner(owner_e owner);
  logic [31:0] data;
  apb_regs.read(hub(HUB_LOCK_STATUS), data);
  if (data[1:0] == OWNER_JTAG && owner != OWNER_JTAG) jtag_regs.lock(8'h00, 8'h01);
  if (data[1:0] == OWNER_APB && owner != OWNER_APB) apb_regs.lock(8'h00, 8'h01);
  if (owner == OWNER_JTAG && data[1:0] != OWNER_JTAG) jtag_regs.lock(8'h01);
  if (owner == OWNER_APB && data[1:0] != OWNER_APB) apb_regs.lock(8'h01);
  apb_regs.read_check(hub(HUB_LOCK_STATUS), 32'(owner), "LOCK_STATUS before a race", 32'h3);
endtask

// One race: the JTAG access is launched from a fixed clock phase and the
// APB access follows after delay clk cycles. Returns 1 for JTAG first, 0
// for APB first and -1 when both orders give the outcome seen.
task automatic race_trial(race_case_t race, session_cfg session, int unsigned delay,
                          bit apb_last, output int order);
  logic [31:0]   data;
  logic [31:0]   jtag_data;
  logic [31:0]   apb_data;
  sno_status_e   jtag_status;
  sno_status_e   apb_status;
  race_outcome_t seen;
  race_outcome_t apb_first;
  race_outcome_t jtag_first;
  int unsigned   starts_before;
  string         name;
  reg_layer      owner_regs;
  name  = $sformatf("%s delay %0d after %s", race.name, delay, apb_last ? "APB" : "JTAG");
  order = -1;
  set_owner(race.initial_owner);
  apb_regs.write(hub(HUB_LOCK_EVENT), 32'hFF);
  apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);
  sb.expect_session(session);
  starts_before = starts[0];
  if (apb_last) apb_regs.read(hub(HUB_ID), data);
  else jtag_regs.read(hub(HUB_ID), data);

  // tck and clk are in phase again every 60 ns
  do @(negedge tck); while ($time % 60 != 0);
  fork
    begin
      if (race.start_jtag) jtag_port.access(1'b1, hub(HUB_RUN_START), 32'h1, jtag_status, jtag_data);
      else jtag_port.access(1'b1, hub(HUB_LOCK_CTRL), race.lock_word, jtag_status, jtag_data);
    end
    begin
      repeat (delay) @(posedge clk);
      if (race.start_jtag) apb_port.access(1'b1, hub(HUB_LOCK_CTRL), race.lock_word, apb_status, apb_data);
      else apb_port.access(1'b1, hub(HUB_RUN_START), 32'h1, apb_status, apb_data);
    end
  join
  wait_cycles(40);

  // Outcome against the two orders of the lock rules
  apb_regs.read(hub(HUB_LOCK_STATUS), data);
  seen.owner    = owner_e'(data[1:0]);
  seen.start_ok = race.start_jtag ? jtag_status == ST_OK : apb_status == ST_OK;
  seen.lock_ok  = race.start_jtag ? apb_status == ST_OK : jtag_status == ST_OK;
  apb_first     = race_model(race, !race.start_jtag);
  jtag_first    = race_model(race, race.start_jtag);
  if (seen == apb_first && seen != jtag_first) order = 0;
  if (seen == jtag_first && seen != apb_first) order = 1;
  tb_check(seen == apb_first || seen == jtag_first,
           $sformatf("%s: start %0d lock change %0d owner %s fit neither order (APB first %0d %0d %s, JTAG first %0d %0d %s)",
                     name, seen.start_ok, seen.lock_ok, seen.owner.name(), apb_first.start_ok,
                     apb_first.lock_ok, apb_first.owner.name(), jtag_first.start_ok,
                     jtag_first.lock_ok, jtag_first.owner.name()));
  if (race.start_jtag) begin
    tb_check(jtag_status == ST_OK || jtag_status == ST_LOCK,
             $sformatf("%s: JTAG RUN_START ended with %s", name, jtag_status.name()));
  end else begin
    tb_check(jtag_status == ST_OK || jtag_status == ST_LOCK,
             $sformatf("%s: JTAG LOCK_CTRL ended with %s", name, jtag_status.name()));
  end

  // A start runs the session, a refused one starts nothing
  if (seen.start_ok) begin
    tb_check(starts[0] == starts_before + 1, $sformatf("%s: %0d START messages after an accepted RUN_START",
                                                       name, starts[0] - starts_before));
    owner_regs = seen.owner == OWNER_JTAG ? jtag_regs : apb_regs;
    if (seen.owner == OWNER_FREE) begin
      apb_regs.lock(8'h01);
      owner_regs = apb_regs;
    end
    wait_done(apb_regs, 8'h01, 50000, 100);
    check_results(apb_regs, session);
    check_fifo(owner_regs, 0);
  end else begin
    tb_check(starts[0] == starts_before, $sformatf("%s: START sent after a refused RUN_START", name));
    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[0] == 1'b0, $sformatf("%s: RUN_STATUS %h after a refused RUN_START", name, data));
    tb_check(!admit_open[0] && !grant_open[0], $sformatf("%s: admission after a refused RUN_START", name));
  end
  apb_regs.read(hub(HUB_LOCK_EVENT), data);
  tb_check(data[0] == (race.lock_word[31] && race.initial_owner == OWNER_APB),
           $sformatf("%s: LOCK_EVENT %h", name, data));
endtask

// Orders seen over a sweep must change once, from the access that came
// first to the other
task automatic race_sweep(race_case_t race, session_cfg session, int unsigned first,
                          int unsigned last, bit apb_last, output int switch_delay);
  int order;
  int previous;
  int apb_first;
  int jtag_first;
  previous     = -1;
  apb_first    = 0;
  jtag_first   = 0;
  switch_delay = -1;
  for (int unsigned delay = first; delay <= last; delay++) begin
    race_trial(race, session, delay, apb_last, order);
    if (order == 0) apb_first++;
    if (order == 1) jtag_first++;
    if (order >= 0) begin
      if (race.start_jtag ? (previous == 1 && order == 0) : (previous == 0 && order == 1)) begin
        if (switch_delay < 0) switch_delay = int'(delay);
      end
      if (race.start_jtag ? (previous == 0 && order == 1) : (previous == 1 && order == 0)) begin
        tb_fail($sformatf("%s: order went back at delay %0d", race.name, delay));
      end
      previous = order;
    end
  end
  $display("MEASURE: %s after %s, delays %0d to %0d: APB first %0d, JTAG first %0d, switch at %0d",
           race.name, apb_last ? "APB" : "JTAG", first, last, apb_first, jtag_first, switch_delay);
endtask

task automatic test_run_lock_race();
  session_cfg  session;
  race_case_t  races[$];
  race_case_t  forced;
  int          coarse;
  int          fine_apb;
  int          fine_jtag;
  int          unused;
  int          order;
  session = one_collar(0, 8, '{make_pair(ALG_MATS_PLUS)});
  apb_regs.lock(8'h01);
  configure(apb_regs, session);
  jtag_regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID over JTAG");

  forced = '{name: "APB start, JTAG force", initial_owner: OWNER_APB, start_jtag: 1'b0,
             lock_word: 32'h8000_0001};

  // Coarse steps find where the APB access overtakes the JTAG one
  coarse = -1;
  for (int unsigned delay = 250; delay <= 500 && coarse < 0; delay += 10) begin
    race_trial(forced, session, delay, 1'b1, order);
    if (order == 1) coarse = int'(delay);
  end
  tb_check(coarse > 0, "the coarse sweep never saw the force before the start");
  if (coarse < 0) return;

  // Cycle steps across the meeting point, after each source in turn
  race_sweep(forced, session, coarse - 14, coarse + 2, 1'b1, fine_apb);
  race_sweep(forced, session, coarse - 14, coarse + 2, 1'b0, fine_jtag);
  tb_check(fine_apb > 0 && fine_jtag > 0, "a cycle sweep did not see both orders");

  // At the delay where both reach the arbiter together, the source that was
  // not served last goes first, so the order changes one step later after
  // a JTAG access than after an APB access
  tb_check(fine_jtag == fine_apb + 1,
           $sformatf("order changes at delay %0d after APB and %0d after JTAG, expected one apart",
                     fine_apb, fine_jtag));

  // Lock changes whose order cannot change the outcome
  races = '{
      '{name: "APB start, JTAG acquire", initial_owner: OWNER_FREE, start_jtag: 1'b0,
        lock_word: 32'h0000_0001},
      '{name: "APB start, JTAG release", initial_owner: OWNER_JTAG, start_jtag: 1'b0,
        lock_word: 32'h0000_0100},
      '{name: "JTAG start, APB acquire", initial_owner: OWNER_JTAG, start_jtag: 1'b1,
        lock_word: 32'h0000_0001},
      '{name: "JTAG start, APB release", initial_owner: OWNER_APB, start_jtag: 1'b1,
        lock_word: 32'h0000_0100},
      '{name: "JTAG start, APB acquire of a free lock", initial_owner: OWNER_FREE, start_jtag: 1'b1,
        lock_word: 32'h0000_0001}
  };
  foreach (races[i]) begin
    race_sweep(races[i], session, coarse - 8, coarse + 2, 1'b1, unused);
    race_sweep(races[i], session, coarse - 8, coarse + 2, 1'b0, unused);
  end
endtask
