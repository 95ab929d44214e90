// ============================================================================
// tb_pause_start_tests.svh : PAUSE between GRANT and the first operations
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

// ============================================================================
// Settings and monitor
// ============================================================================

// The acknowledge stays low for EARLY_BACK cycles in a run that resumes,
// well past the first operation of an undisturbed grant. A run that ends in
// ABORT_COLLAR uses a timeout that lets own_gnt and the repair read-back
// come first, so that the RESULT keeps readback set. The same timeout bounds
// the admission, so the client acknowledges without its usual delay.
localparam int unsigned EARLY_BACK    = 24;
localparam int unsigned EARLY_TIMEOUT = 12;
localparam int unsigned EARLY_BEYOND  = 3;
localparam longint      EARLY_LIMIT   = 400000;

// Undisturbed grant, cycles from GRANT
typedef struct {
  longint      first_op;
  longint      own_gnt;
  longint      result;
  sno_result_t outcome;
  longint      cycles [$];
  probe_op_t   ops    [$];
} early_ref_t;

bit          early_enable;
int unsigned early_gidx;
longint      early_grant;
longint      early_released;
int unsigned early_req_drops;
longint      early_macro [$];

initial early_enable = 1'b0;

task automatic early_watch(int unsigned gidx);
  early_gidx      = gidx;
  early_grant     = -1;
  early_released  = -1;
  early_req_drops = 0;
  early_macro.delete();
  early_enable    = 1'b1;
endtask

// Test operations on the macro ports, and the quiesce request from GRANT on
always @(posedge clk) begin
  bit test_op;
  if (rst_n === 1'b1 && early_enable) begin
    if (early_grant < 0 && probe_grant >= 0) early_grant = probe_grant;
    test_op = (mem_req[early_gidx].a.en &&
               !(fn_req[early_gidx].a.req && fn_rsp[early_gidx].gnt_a)) ||
              (mem_req[early_gidx].b.en &&
               !(fn_req[early_gidx].b.req && fn_rsp[early_gidx].gnt_b));
    if (test_op) early_macro.push_back(cycle);
    if (early_grant >= 0 && cycle > early_grant && quiesce_req[early_gidx] !== 1'b1) begin
      if (early_released < 0) early_released = cycle;
      if (probe_result_taken < 0) early_req_drops++;
    end
  end
end

function automatic string early_op_text(probe_op_t op, longint grant);
  return $sformatf("%s of %0d at GRANT + %0d, transp %0d origin %0d flip %0d",
                   op.we ? "write" : "read", op.addr, op.cycle - grant, op.transp, op.origin,
                   op.invert);
endfunction

function automatic bit early_same(probe_op_t seen, probe_op_t expected);
  return seen.we == expected.we && seen.addr == expected.addr && seen.transp == expected.transp &&
         seen.origin == expected.origin && seen.invert == expected.invert;
endfunction

// Operation of the undisturbed grant, moved to a GRANT in cycle grant
function automatic probe_op_t early_expected(early_ref_t reference, int unsigned index,
                                             longint grant);
  probe_op_t op;
  op       = reference.ops[index];
  op.cycle = grant + reference.cycles[index];
  return op;
endfunction

// ============================================================================
// Reference run
// ============================================================================

task automatic early_reference(string what, session_cfg session, int unsigned local_index,
                               output early_ref_t reference);
  int unsigned gidx;
  gidx = sb.gidx_of(session.ctrl, local_index);
  reference.cycles.delete();
  reference.ops.delete();
  probe_collar(session.ctrl, local_index);
  start_session(apb_regs, session);
  wait_done(apb_regs, 8'(1 << session.ctrl), EARLY_LIMIT, 50);
  probe_enable = 1'b0;
  if (probe_grant < 0 || probe_ops.size() == 0 || probe_result_taken < 0) begin
    tb_fail($sformatf("%s, undisturbed run: GRANT %0d, %0d operations, RESULT %0d", what,
                      probe_grant, probe_ops.size(), probe_result_taken));
    reference.first_op = -1;
    return;
  end
  foreach (probe_ops[i]) begin
    reference.ops.push_back(probe_ops[i]);
    reference.cycles.push_back(probe_ops[i].cycle - probe_grant);
  end
  reference.first_op = probe_ops[0].cycle - probe_grant;
  reference.own_gnt  = probe_own_rise - probe_grant;
  reference.result   = probe_result_taken - probe_grant;
  reference.outcome  = probe_result;
  tb_check(probe_events.size() == 0, $sformatf("%s, undisturbed run: %0d hub messages", what,
                                               probe_events.size()));
  check_results(apb_regs, session);
  check_fifo(apb_regs, session.ctrl);
  $display("MEASURE: %s, undisturbed run: own_gnt GRANT + %0d, first operation GRANT + %0d, %0d operations, RESULT GRANT + %0d, verdict %s",
           what, reference.own_gnt, reference.first_op, reference.ops.size(), reference.result,
           probe_result.verdict.name());
endtask

// ============================================================================
// One run with the acknowledge high for a given number of cycles
// ============================================================================

// Returns the PAUSE cycle counted from GRANT, or -1 when no PAUSE came
task automatic early_trial(string name, session_cfg session, int unsigned local_index,
                           early_ref_t reference, int unsigned high, bit resume,
                           output longint pause_at);
  logic [31:0]  previous[4];
  logic [31:0]  data;
  string        changed;
  sno_result_t  result;
  sno_err_e     reason;
  int unsigned  gidx;
  int unsigned  issued;
  int unsigned  changes;
  int unsigned  held_ops;
  int           pause;
  int           ending;
  bit           readback;
  bit           held;
  longint       grant;
  longint       message;
  longint       hold_end;
  longint       shift;
  longint       limit;
  longint       due;
  longint       first_held;
  pause_at = -1;
  gidx     = sb.gidx_of(session.ctrl, local_index);
  read_repair_words(gidx, previous);
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), resume ? 32'(QUIESCE_TIMEOUT_RESET) : EARLY_TIMEOUT);
  client_drop_back[gidx] = resume ? EARLY_BACK : 0;

  // Start, then drop the acknowledge after it was high for the given cycles
  probe_collar(session.ctrl, local_index);
  if (!session.transparent) watch_collar(session.ctrl, local_index);
  early_watch(gidx);
  start_session(apb_regs, session);
  limit = cycle + 20000;
  @(negedge clk);
  while (quiesce_ack[gidx] !== 1'b1 && cycle < limit) @(negedge clk);
  if (quiesce_ack[gidx] === 1'b1) begin
    repeat (high - 1) @(negedge clk);
    client_drop_ack[gidx] = 1'b1;
  end else begin
    tb_fail($sformatf("%s: no quiesce acknowledge", name));
  end
  wait_done(apb_regs, 8'(1 << session.ctrl), EARLY_LIMIT, 50);
  wait_cycles(4);
  probe_enable           = 1'b0;
  watch_enable           = 1'b0;
  early_enable           = 1'b0;
  client_drop_ack[gidx]  = 1'b0;
  client_drop_back[gidx] = 0;
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
  apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);

  // Hub messages
  grant  = probe_grant;
  pause  = -1;
  ending = -1;
  foreach (probe_events[i]) begin
    if (probe_events[i].kind == SB_PAUSE && pause < 0) pause = i;
    if (probe_events[i].kind == (resume ? SB_RESUME : SB_ABORT_COLLAR) && ending < 0) ending = i;
  end
  if (grant < 0 || pause < 0 || ending < 0 || probe_result_taken < 0) begin
    tb_fail($sformatf("%s: GRANT %0d, PAUSE %0sseen, %s %0sseen, RESULT %0d", name, grant,
                      pause < 0 ? "not " : "", resume ? "RESUME" : "ABORT_COLLAR",
                      ending < 0 ? "not " : "", probe_result_taken));
    return;
  end
  pause_at = probe_events[pause].cycle - grant;
  message  = probe_events[pause].cycle;
  tb_check(probe_events.size() == 2 && pause == 0 && ending == 1,
           $sformatf("%s: %0d hub messages for the collar, expected PAUSE then %s", name,
                     probe_events.size(), resume ? "RESUME" : "ABORT_COLLAR"));
  if (!resume) begin
    tb_check(probe_events[ending].reason == ERR_QUIESCE_TIMEOUT,
             $sformatf("%s: ABORT_COLLAR with %s", name, probe_events[ending].reason.name()));
  end
  $display("MEASURE: %s: GRANT in cycle %0d, PAUSE GRANT + %0d, own_gnt GRANT + %0d, %s GRANT + %0d, RESULT GRANT + %0d, first operation of the undisturbed grant at GRANT + %0d",
           name, grant, pause_at, probe_own_rise - grant, resume ? "RESUME" : "ABORT_COLLAR",
           probe_events[ending].cycle - grant, probe_result_taken - grant, reference.first_op);

  // Test bus before the hold: the undisturbed operations in their cycles
  issued = 0;
  while (issued < probe_ops.size() && probe_ops[issued].cycle < message + PAUSE_HOLD_AFTER) begin
    if (issued >= reference.ops.size() || !early_same(probe_ops[issued], reference.ops[issued]) ||
        probe_ops[issued].cycle - grant != reference.cycles[issued]) begin
      tb_fail($sformatf("%s: operation %0d is the %s, the undisturbed grant has the %s", name,
                        issued, early_op_text(probe_ops[issued], grant),
                        issued < reference.ops.size() ?
                        early_op_text(early_expected(reference, issued, grant), grant) : "none"));
      return;
    end
    issued++;
  end

  // Hold from PAUSE + 4 up to RESUME + 4, or to the RESULT
  hold_end = resume ? probe_events[ending].cycle + RESUME_OP_AFTER : probe_result_taken + 1;
  if (issued < probe_ops.size()) begin
    tb_check(probe_ops[issued].cycle >= hold_end,
             $sformatf("%s: %s while PAUSE of GRANT + %0d holds issue up to GRANT + %0d", name,
                       early_op_text(probe_ops[issued], grant), pause_at, hold_end - 1 - grant));
  end
  held_ops = 0;
  foreach (early_macro[i]) begin
    if (early_macro[i] > message + PAUSE_HOLD_AFTER && early_macro[i] <= hold_end) begin
      if (held_ops == 0) first_held = early_macro[i];
      held_ops++;
    end
  end
  tb_check(held_ops == 0,
           $sformatf("%s: %0d test operations on the macro port from GRANT + %0d, PAUSE at GRANT + %0d holds them from GRANT + %0d to GRANT + %0d",
                     name, held_ops, first_held - grant, pause_at,
                     pause_at + PAUSE_HOLD_AFTER + BUS_TO_MACRO, hold_end - grant));

  // Quiesce request held to the RESULT and lowered in the next cycle
  tb_check(early_req_drops == 0 && early_released == probe_result_taken + 1,
           $sformatf("%s: quiesce request low in %0d cycles before the RESULT, lowered at GRANT + %0d, RESULT taken at GRANT + %0d",
                     name, early_req_drops, early_released - grant, probe_result_taken - grant));
  apb_regs.read(hub(HUB_WEIGHT_SUM), data);
  tb_check(data[15:0] == 16'h0 && weight_sum == 0,
           $sformatf("%s: WEIGHT_SUM %0d after the RESULT", name, data[15:0]));
  tb_check(probe_own_rises == 1 && probe_fn_owned == 0,
           $sformatf("%s: own rose %0d times, %0d functional grants while owned", name,
                     probe_own_rises, probe_fn_owned));
  result = probe_result;

  if (resume) begin
    // The rest of the grant from RESUME + 4, spaced as undisturbed
    if (issued >= reference.ops.size()) begin
      tb_fail($sformatf("%s: every operation issued before the hold", name));
      return;
    end
    shift = grant + reference.cycles[issued] - hold_end;
    tb_check(probe_ops.size() == reference.ops.size(),
             $sformatf("%s: %0d operations, the undisturbed grant has %0d", name, probe_ops.size(),
                       reference.ops.size()));
    for (int i = int'(issued); i < probe_ops.size() && i < reference.ops.size(); i++) begin
      due = grant + reference.cycles[i] - shift;
      if (!early_same(probe_ops[i], reference.ops[i]) || probe_ops[i].cycle != due) begin
        tb_fail($sformatf("%s: operation %0d is the %s, expected the %s", name, i,
                          early_op_text(probe_ops[i], grant),
                          early_op_text(early_expected(reference, i, grant - shift), grant)));
        break;
      end
    end
    tb_check(probe_result_taken - grant == reference.result - shift,
             $sformatf("%s: RESULT at GRANT + %0d, the undisturbed grant plus the hold of %0d cycles gives GRANT + %0d",
                       name, probe_result_taken - grant, -shift, reference.result - shift));
    tb_check(result_bits(result) == result_bits(reference.outcome) &&
             result.transparent == reference.outcome.transparent &&
             result.readback == reference.outcome.readback,
             $sformatf("%s: RESULT %h transparent %0d readback %0d, undisturbed %h transparent %0d readback %0d",
                       name, result_bits(result), result.transparent, result.readback,
                       result_bits(reference.outcome), reference.outcome.transparent,
                       reference.outcome.readback));
    check_results(apb_regs, session);
  end else begin
    // ABORTED with the timeout, read back unless own_gnt came after m + 1
    reason   = ERR_QUIESCE_TIMEOUT;
    readback = probe_own_rise >= 0 && probe_own_rise <= probe_events[ending].cycle + 1;
    held     = readback && reference.outcome.held;
    tb_check(result.verdict == VERDICT_ABORTED && result.error == reason &&
             result.transparent == session.transparent && result.readback == readback &&
             result.held == held,
             $sformatf("%s: RESULT verdict %s error %s transparent %0d readback %0d held %0d, expected ABORTED, %s, transparent %0d, readback %0d, held %0d",
                       name, result.verdict.name(), result.error.name(), result.transparent,
                       result.readback, result.held, reason.name(), session.transparent, readback,
                       held));
    read_result(apb_regs, gidx, data);
    tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == reason && data[12] == held &&
             data[13] == session.transparent && data[14] == readback,
             $sformatf("%s: RESULT register %h", name, data));
    apb_regs.read(ctrl_reg(session.ctrl, CTRL_STATUS), data);
    tb_check(data[11:8] == reason, $sformatf("%s: session error %0d, expected %s", name,
                                             data[11:8], reason.name()));
    if (session.transparent) begin
      check_entry_kept(gidx, previous, name);
      check_results(apb_regs, session);
    end else begin
      check_aborted_entry(gidx, previous, result, name);
    end
  end

  // A transparent grant leaves every word as it found it
  if (session.transparent) begin
    changes = probe_changed(changed);
    tb_check(changes == 0, $sformatf("%s: %0d words changed, first %s", name, changes, changed));
  end
  check_fifo(apb_regs, session.ctrl);
endtask

// ============================================================================
// PAUSE in every cycle from GRANT + 1 to a few cycles after the first operation
// ============================================================================

task automatic early_sweep(string what, session_cfg session, int unsigned local_index, bit resume);
  early_ref_t  reference;
  string       name;
  longint      last;
  longint      pause_at;
  int          correction;
  int          high;
  int unsigned gidx;
  int unsigned hits;
  bit          hit;
  gidx = sb.gidx_of(session.ctrl, local_index);
  apb_regs.lock(8'(1 << session.ctrl));
  client_ack_delay[gidx] = 0;
  early_reference(what, session, local_index, reference);
  if (reference.first_op < 0) return;
  last       = reference.first_op + EARLY_BEYOND;
  correction = 0;
  hits       = 0;
  for (longint target = 1; target <= last; target++) begin
    hit = 1'b0;
    for (int attempt = 0; attempt < 3 && !hit; attempt++) begin
      high = int'(target) + correction;
      if (high < 1) break;
      name = $sformatf("%s, PAUSE aimed at GRANT + %0d, acknowledge high %0d cycles", what, target,
                       high);
      early_trial(name, session, local_index, reference, high, resume, pause_at);
      if (pause_at < 0) break;
      hit = pause_at == target;
      correction += int'(target - pause_at);
    end
    tb_check(hit, $sformatf("%s: no run put the PAUSE in GRANT + %0d", what, target));
    hits += hit;
  end
  client_ack_delay[gidx] = 4;
  $display("MEASURE: %s: PAUSE placed in %0d of the %0d cycles GRANT + 1 to GRANT + %0d", what,
           hits, last, last);
endtask

task automatic test_pause_start_resume();
  early_sweep("March C- on collar 2.6, RESUME", one_collar(2, 6, '{make_pair(ALG_MARCH_CM)}), 6,
              1'b1);
endtask
`TB_TEST(pause_start_resume)

task automatic test_pause_start_abort();
  early_sweep("March C- on collar 2.6, ABORT_COLLAR", one_collar(2, 6, '{make_pair(ALG_MARCH_CM)}),
              6, 1'b0);
endtask
`TB_TEST(pause_start_abort)

task automatic test_pause_start_transp_resume();
  early_sweep("transparent MATS+ on collar 1.9, RESUME",
              one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)}), 9, 1'b1);
endtask
`TB_TEST(pause_start_transp_resume)

task automatic test_pause_start_transp_abort();
  early_sweep("transparent MATS+ on collar 1.9, ABORT_COLLAR",
              one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)}), 9, 1'b0);
endtask
`TB_TEST(pause_start_transp_abort)

`endif
