// ============================================================================
// tb_env_sideband.svh : sideband, ring and stop tracing helpers
// ============================================================================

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

task watch_collar(int unsigned ctrl, int unsigned local_index);
  watch_ctrl         = ctrl;
  watch_local        = local_index;
  watch_grants       = 0;
  watch_results      = 0;
  watch_result_shown = -1;
  watch_events.delete();
  watch_enable       = 1'b1;
endtask

task watch_collar_sideband();
  sno_sb_up_t   up;
  sno_sb_down_t down;
  down_event_t  event_seen;
  int unsigned  gidx;
  bit           test_op;
  forever begin
    wait (watch_enable);
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1 && watch_enable) begin
      up   = vif.sb_up[watch_ctrl];
      down = vif.sb_down[watch_ctrl];
      gidx = watch_ctrl * PER_CTRL + watch_local;

      if (up.valid && up.kind == SB_RESULT && int'(up.collar) == watch_local) begin
        if (watch_result_shown < 0) watch_result_shown = vif.cycle;
        if (vif.sb_up_ready[watch_ctrl]) begin
          watch_results++;
          watch_result       = up.result;
        end
      end

      if (down.valid && vif.sb_down_ready[watch_ctrl] && int'(down.collar) == watch_local) begin
        case (down.kind)
          SB_GRANT: begin
            watch_grants++;
            watch_grant_cycle  = vif.cycle;
            watch_result_shown = -1;
            watch_results      = 0;
            watch_events.delete();
            hub_paused         = 1'b0;
            hub_pause_gap      = 0;
            hub_resume_cycle   = -1;
          end
          SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR: begin
            event_seen.kind         = down.kind;
            event_seen.cycle        = vif.cycle;
            event_seen.result_shown = watch_result_shown;
            watch_events.push_back(event_seen);
            if (down.kind == SB_PAUSE && !hub_paused) begin
              hub_paused      = 1'b1;
              hub_pause_cycle = vif.cycle;
            end
            if (down.kind == SB_RESUME) hub_resume_cycle = vif.cycle;
          end
          default: ;
        endcase
      end

      // A pass held by the hub has gaps that no pause element explains. Every
      // idle cycle after the first PAUSE of the grant is added to the expected
      // pause cycles, and the test bounds their sum by the PAUSE to RESUME time.
      test_op = (vif.mem_req[gidx].a.en && !(vif.fn_req[gidx].a.req && vif.fn_rsp[gidx].gnt_a)) ||
                (vif.mem_req[gidx].b.en && !(vif.fn_req[gidx].b.req && vif.fn_rsp[gidx].gnt_b));
      if (hub_paused && !test_op && sb.collars[gidx].granted && sb.collars[gidx].in_pass) begin
        sb.collars[gidx].pause_cycles++;
        hub_pause_gap++;
      end
    end
  end
endtask

function string kind_name(sno_sb_down_e kind);
  case (kind)
    SB_PAUSE:        return "PAUSE";
    SB_RESUME:       return "RESUME";
    SB_ABORT_COLLAR: return "ABORT_COLLAR";
    default:         return kind.name();
  endcase
endfunction

function session_cfg only_collar(session_cfg session, int unsigned local_index);
  session_cfg part;
  part              = new(session.ctrl);
  part.mask         = 16'(1) << local_index;
  part.pairs        = session.pairs;
  part.scramble     = session.scramble;
  part.user_program = session.user_program;
  return part;
endfunction

task read_repair_words(int unsigned gidx, output logic [31:0] words[4]);
  for (int w = 0; w < 4; w++) apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 4 * w)), words[w]);
endtask

function logic [12:0] result_bits(sno_result_t result);
  return {result.held, result.diagnostic, result.interact_na, result.pair_na, result.error,
          result.bira, result.verdict};
endfunction

// An ABORTED result leaves the table entry alone, except that held sets its
// applied flag
task check_aborted_entry(int unsigned gidx, logic [31:0] previous[4], sno_result_t result,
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

function bit abort_collar_seen();
  foreach (watch_events[i]) if (watch_events[i].kind == SB_ABORT_COLLAR) return 1'b1;
  return 1'b0;
endfunction

task cross_step(session_cfg session, session_cfg second, int unsigned gidx,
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

  limit = vif.cycle + 20000;
  while (watch_grants == 0 && vif.cycle < limit) @(posedge vif.clk);
  if (watch_grants == 0) begin
    tb_fail($sformatf("%s: collar 0.6 not granted", name));
    return;
  end

  // A short timeout would deny the admission, so it is set after the grant
  if (timeout != QUIESCE_TIMEOUT_RESET) apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'(timeout));
  tb_check(vif.cycle < watch_grant_cycle + offset, $sformatf("%s: timeout written too late", name));
  while (vif.cycle < watch_grant_cycle + offset) @(posedge vif.clk);
  @(negedge vif.clk);
  client_drop_back[gidx] = back;
  client_drop_ack[gidx]  = 1'b1;

  // The next collar must be admitted under the reset timeout again
  if (timeout != QUIESCE_TIMEOUT_RESET) begin
    limit = vif.cycle + 4000;
    while (!abort_collar_seen() && watch_result_shown < 0 &&
           vif.cycle < watch_grant_cycle + duration - 2 && vif.cycle < limit) begin
      @(posedge vif.clk);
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
  tb_check(vif.quiesce_req[gidx] == 1'b0 && !admit_open[0] && !grant_open[0],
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

task check_watchdog_interrupt(string name);
  logic [31:0] data;
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_WATCHDOG] && data[INT_RUN_ERROR],
           $sformatf("%s: INT_STATUS %h lacks WATCHDOG or RUN_ERROR", name, data));
  wait_cycles(4);
  tb_check(vif.irq === 1'b1, $sformatf("%s: irq_o low with INT_WATCHDOG enabled", name));
  tb_check(vif.error === 1'b1, $sformatf("%s: error_o low after the watchdog", name));
  apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);
  wait_cycles(4);
  tb_check(vif.irq === 1'b0 && vif.error === 1'b0, $sformatf("%s: irq_o or error_o high after the clear", name));
endtask

// ABORT follows START by the watchdog period
task check_watchdog_abort(int unsigned ctrl, int unsigned aborts_before, string name);
  longint elapsed;
  elapsed = abort_cycle[ctrl] - start_cycle[ctrl];
  tb_check(aborts[ctrl] == aborts_before + 1,
           $sformatf("%s: %0d ABORT messages to controller %0d", name, aborts[ctrl] - aborts_before,
                     ctrl));
  $display("MEASURE: %s: ABORT %0d cycles after START, WATCHDOG %0d", name, elapsed, WATCHDOG_SHORT);
  tb_check(elapsed >= WATCHDOG_SHORT - 4 && elapsed <= WATCHDOG_SHORT + 64,
           $sformatf("%s: ABORT %0d cycles after START", name, elapsed));
endtask

// ============================================================================
// Run watchdog with a silent ring node
// ============================================================================

// Requests for the muted node are taken off its input link, one clk edge
// per flit, in the way the ring corruption forces the whole hop vector
int          mute_node = -1;
bit          mute_open;
int unsigned muted_packets;

task mute_node_requests();
  sno_flit_t [NUM_CTRL:0] hops;
  sno_pkt_hdr_t           header;
  forever begin
    if (mute_node < 0) begin
      mute_open = 1'b0;
      wait (mute_node >= 0);
    end
    @(negedge vif.clk);
    if (mute_node >= 0) begin
      hops = vif.ring_hop;
      if (hops[mute_node].valid && hops[mute_node].sop) begin
        header    = sno_pkt_hdr_t'(hops[mute_node].data);
        mute_open = (header.ptype == PKT_READ || header.ptype == PKT_WRITE) &&
                    int'(header.node) == mute_node;
        if (mute_open) muted_packets++;
      end
      if (hops[mute_node].valid && mute_open) begin
        if (hops[mute_node].eop) mute_open = 1'b0;
        hops[mute_node] = '0;
        force_ring(hops);
      end
    end else begin
      mute_open = 1'b0;
    end
  end
endtask

// Lock rules of one controller for a LOCK_CTRL write of bit 0
function bit lock_write(owner_e owner, owner_e source, logic [31:0] word,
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

function race_outcome_t race_model(race_case_t race, bit start_first);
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

task set_owner(owner_e owner);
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
task race_trial(race_case_t race, session_cfg session, int unsigned delay,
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
  do @(negedge vif.tck); while ($time % 60 != 0);
  fork
    begin
      if (race.start_jtag) jtag_port.access(1'b1, hub(HUB_RUN_START), 32'h1, jtag_status, jtag_data);
      else jtag_port.access(1'b1, hub(HUB_LOCK_CTRL), race.lock_word, jtag_status, jtag_data);
    end
    begin
      repeat (delay) @(posedge vif.clk);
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
task race_sweep(race_case_t race, session_cfg session, int unsigned first,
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

// ============================================================================
// Grant trace of one collar
// ============================================================================

bit          trace_enable;
int unsigned trace_ctrl;
int unsigned trace_local;
int unsigned trace_gidx;
longint      trace_grant;
longint      trace_own_gnt;
longint      trace_abort;
longint      trace_abort_collar;
longint      trace_resume_late;
longint      trace_pause;
longint      trace_late_op;
longint      trace_result;
sno_err_e    trace_abort_reason;
sno_err_e    trace_collar_reason;
int unsigned trace_writes;
int unsigned trace_early_writes;
int unsigned trace_late_ops;
bit          trace_pins_moved;
sno_red_t    trace_pins;
logic [CHAIN_W-1:0] trace_readback;
bit          trace_readback_seen;
logic        trace_ack_q;
longint      trace_ack_back;

task trace_collar(int unsigned ctrl, int unsigned local_index);
  trace_ctrl          = ctrl;
  trace_local         = local_index;
  trace_gidx          = sb.gidx_of(ctrl, local_index);
  trace_grant         = -1;
  trace_own_gnt       = -1;
  trace_abort         = -1;
  trace_abort_collar  = -1;
  trace_resume_late   = -1;
  trace_pause         = -1;
  trace_late_op       = -1;
  trace_ack_back      = -1;
  trace_ack_q         = vif.quiesce_ack[trace_gidx];
  trace_result        = -1;
  trace_writes        = 0;
  trace_early_writes  = 0;
  trace_late_ops      = 0;
  trace_pins_moved    = 1'b0;
  trace_pins          = vif.mem_req[trace_gidx].red;
  trace_readback_seen = 1'b0;
  trace_enable        = 1'b1;
endtask

task trace_stops();
  sno_sb_down_t  down;
  sno_sb_up_t    up;
  sno_tbus_req_t bus_req;
  sno_tbus_rsp_t bus_rsp;
  bit            named;
  bit            open;
  bit            test_op;
  forever begin
    wait (trace_enable);
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1 && trace_enable) begin
      down    = vif.sb_down[trace_ctrl];
      up      = vif.sb_up[trace_ctrl];
      bus_req = vif.tbus_req[trace_ctrl];
      bus_rsp = vif.tbus_rsp[trace_ctrl];
      open    = trace_grant >= 0 && trace_result < 0;

      // Sideband
      if (down.valid && vif.sb_down_ready[trace_ctrl]) begin
        if (down.kind == SB_ABORT && trace_abort < 0) begin
          trace_abort        = vif.cycle;
          trace_abort_reason = down.reason;
        end
        if (int'(down.collar) == trace_local) begin
          case (down.kind)
            SB_GRANT: if (trace_grant < 0) trace_grant = vif.cycle;
            SB_ABORT_COLLAR: begin
              if (trace_abort_collar < 0) begin
                trace_abort_collar  = vif.cycle;
                trace_collar_reason = down.reason;
              end
            end
            SB_PAUSE: if (trace_pause < 0) trace_pause = vif.cycle;
            SB_RESUME: if (trace_abort_collar >= 0 && trace_resume_late < 0) trace_resume_late = vif.cycle;
            default: ;
          endcase
        end
      end
      if (up.valid && vif.sb_up_ready[trace_ctrl] && up.kind == SB_RESULT &&
          int'(up.collar) == trace_local && trace_result < 0) begin
        trace_result = vif.cycle;
      end

      // Test bus
      named = bus_req.own && int'(bus_req.collar) == trace_local;
      if (named && bus_rsp.own_gnt && trace_own_gnt < 0) trace_own_gnt = vif.cycle;
      if (open && bus_req.repair_we && int'(bus_req.collar) == trace_local) begin
        trace_writes++;
        if (!(named && bus_rsp.own_gnt)) trace_early_writes++;
      end
      if (named && bus_rsp.own_gnt && trace_writes != 0) begin
        trace_readback      = bus_rsp.repair;
        trace_readback_seen = 1'b1;
      end

      // Acknowledge return after ABORT_COLLAR
      if (vif.quiesce_ack[trace_gidx] === 1'b1 && trace_ack_q === 1'b0 && trace_abort_collar >= 0 &&
          trace_ack_back < 0) begin
        trace_ack_back = vif.cycle;
      end
      trace_ack_q = vif.quiesce_ack[trace_gidx];

      // Macro port. ABORT_COLLAR is taken the cycle after it is accepted and an
      // operation issued then reaches the macro one cycle later, so later
      // operations are counted from two cycles after acceptance.
      test_op = (vif.mem_req[trace_gidx].a.en &&
                 !(vif.fn_req[trace_gidx].a.req && vif.fn_rsp[trace_gidx].gnt_a)) ||
                (vif.mem_req[trace_gidx].b.en &&
                 !(vif.fn_req[trace_gidx].b.req && vif.fn_rsp[trace_gidx].gnt_b));
      if (test_op && trace_abort_collar >= 0 && vif.cycle > trace_abort_collar + 2) begin
        trace_late_ops++;
        if (trace_late_op < 0) trace_late_op = vif.cycle;
      end
      if (vif.mem_req[trace_gidx].red != trace_pins) trace_pins_moved = 1'b1;
    end
  end
endtask

function string trace_string();
  return $sformatf("GRANT %0d own_gnt %0d PAUSE %0d ABORT %0d ABORT_COLLAR %0d acknowledge back %0d RESUME %0d RESULT %0d, %0d repair writes, first late operation %0d",
                   trace_grant, trace_own_gnt, trace_pause, trace_abort, trace_abort_collar,
                   trace_ack_back, trace_resume_late, trace_result, trace_writes, trace_late_op);
endfunction

// ============================================================================
// Shared checks
// ============================================================================

// Sideband result, RESULT register and table entry of an aborted collar
task check_aborted(int unsigned gidx, logic [31:0] previous[4], sno_err_e error,
                             string name);
  collar_track track;
  logic [31:0] data;
  track = sb.collars[gidx];
  apb_regs.read(ctrl_reg(track.ctrl, CTRL_RESULT_BASE + 12'(4 * track.local_index)), data);
  tb_check(track.result_seen, $sformatf("%s: no RESULT on the sideband", name));
  tb_check(data[12:0] == result_bits(track.result),
           $sformatf("%s: RESULT register %h, sideband gives %h", name, data[12:0],
                     result_bits(track.result)));
  tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == error,
           $sformatf("%s: RESULT %h, expected ABORTED with error %s", name, data, error.name()));
  check_aborted_entry(gidx, previous, track.result, name);
  check_table_entry(apb_regs, track);
  apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, {name, ": WEIGHT_SUM"});
  check_fifo(apb_regs, track.ctrl);
endtask

// Grant of collar 0.8 with its acknowledge dropped after 40 operations.
// The acknowledge returns back cycles later, or never when back is 0.
task drop_in_run(session_cfg session, int unsigned back, output longint drop);
  int unsigned gidx;
  longint      limit;
  gidx = sb.gidx_of(0, FINAL_LOCAL);
  trace_collar(0, FINAL_LOCAL);
  watch_collar(0, FINAL_LOCAL);
  start_session(apb_regs, session);
  limit = vif.cycle + 20000;
  while (sb.collars[gidx].ops_seen < 40 && vif.cycle < limit) @(posedge vif.clk);
  tb_check(sb.collars[gidx].ops_seen >= 40, "collar 0.8 not under test");
  @(negedge vif.clk);
  client_drop_back[gidx] = back;
  client_drop_ack[gidx]  = 1'b1;
  drop = vif.cycle;
endtask

// ============================================================================
// Type damage and link 0 record
// ============================================================================

// One bit of the type field of the next first send on link 0 is flipped, so
// node 0 drops a packet that no longer reads as a request
int unsigned type_damage_left;
int unsigned type_damage_bit;
bit          link0_record;
int unsigned link0_index;
logic [15:0] link0_headers [$];
logic [15:0] link0_offsets [$];

task damage_link0_type();
  sno_flit_t [NUM_CTRL:0] hops;
  forever begin
    wait (type_damage_left != 0);
    @(negedge vif.clk);
    hops = vif.ring_hop;
    if (type_damage_left != 0 && hops[0].valid && hops[0].sop && !hops[0].data[HDR_RETRY_BIT]) begin
      hops[0].data[type_damage_bit] = ~hops[0].data[type_damage_bit];
      type_damage_left--;
      hop0_corrupt_cycle = vif.cycle;
      force_ring(hops);
    end
  end
endtask

task record_link0();
  forever begin
    wait (link0_record);
    @(posedge vif.clk);
    if (link0_record && vif.ring_hop[0].valid) begin
      if (vif.ring_hop[0].sop) begin
        link0_index = 0;
        link0_headers.push_back(vif.ring_hop[0].data);
      end else begin
        link0_index++;
        if (link0_index == 1) link0_offsets.push_back(vif.ring_hop[0].data);
      end
    end
  end
endtask

// ============================================================================
// Test
// ============================================================================

// Each case sends a plain read, the damaged access and another plain read to
// node 0. The resend must be the undamaged first send with retry set, and the
// sequence numbers must run on by one.
task ring_retry_case(bit write, int unsigned damage_bit, logic [11:0] offset,
                               logic [31:0] value);
  logic [31:0]  data;
  logic [15:0]  undamaged;
  sno_pkt_hdr_t leading;
  sno_pkt_hdr_t resend;
  sno_pkt_hdr_t trailing;
  string        what;
  what = $sformatf("%s of %h with header bit %0d flipped", write ? "write" : "read", offset,
                   damage_bit);

  link0_headers.delete();
  link0_offsets.delete();
  link0_record = 1'b1;
  apb_regs.read(ctrl_reg(0, CTRL_MASK), data);
  type_damage_bit  = damage_bit;
  type_damage_left = 1;
  if (write) apb_regs.write(ctrl_reg(0, offset), value);
  else apb_regs.read_check(ctrl_reg(0, offset), value, what);
  tb_check(type_damage_left == 0, $sformatf("%s: no first send was damaged", what));
  type_damage_left = 0;
  apb_regs.read(ctrl_reg(0, CTRL_MASK), data);
  link0_record = 1'b0;

  if (link0_headers.size() != 4 || link0_offsets.size() != 4) begin
    tb_fail($sformatf("%s: %0d packets on link 0, expected 4", what, link0_headers.size()));
    return;
  end
  undamaged = link0_headers[1] ^ 16'(1 << damage_bit);
  leading   = sno_pkt_hdr_t'(link0_headers[0]);
  resend    = sno_pkt_hdr_t'(link0_headers[2]);
  trailing  = sno_pkt_hdr_t'(link0_headers[3]);
  tb_check(link0_headers[2] === (undamaged | 16'(1 << HDR_RETRY_BIT)),
           $sformatf("%s: resend header %h, first send %h before damage", what, link0_headers[2],
                     undamaged));
  tb_check(resend.ptype == (write ? PKT_WRITE : PKT_READ) && resend.node == '0,
           $sformatf("%s: resend header %h", what, link0_headers[2]));
  tb_check(link0_offsets[2] === link0_offsets[1] && link0_offsets[1] === 16'(offset),
           $sformatf("%s: offsets %h and %h", what, link0_offsets[1], link0_offsets[2]));
  tb_check(resend.seq == leading.seq + 4'd1 && trailing.seq == resend.seq + 4'd1,
           $sformatf("%s: sequence numbers %0d, %0d, %0d", what, leading.seq, resend.seq,
                     trailing.seq));
  tb_check(!link0_headers[0][HDR_RETRY_BIT] && !link0_headers[3][HDR_RETRY_BIT],
           $sformatf("%s: retry set on a first send", what));
endtask

function void init_sideband();
  watch_enable  = 1'b0;
  hub_paused    = 1'b0;
  hub_pause_gap = 0;
  mute_open     = 1'b0;
  muted_packets = 0;
  trace_enable = 1'b0;
  type_damage_left = 0;
  type_damage_bit  = 15;
  link0_record     = 1'b0;
  link0_index      = 0;
endfunction

task start_sideband();
  fork
    watch_collar_sideband();
    mute_node_requests();
    trace_stops();
    damage_link0_type();
    record_link0();
  join_none
endtask
