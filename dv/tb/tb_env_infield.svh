// ============================================================================
// tb_env_infield.svh : client, in-field run and period timer helpers
// ============================================================================

// ============================================================================
// Controller watch
// ============================================================================

// Admissions, quiesce request rises and test operations of one controller
bit           quiet_enable;
int unsigned  quiet_ctrl;
int unsigned  quiet_admits;
int unsigned  quiet_requests;
int unsigned  quiet_ops;
logic [N-1:0] quiet_req_q;

task watch_quiet();
  int unsigned gidx;
  forever begin
    if (!quiet_enable) begin
      wait (quiet_enable);
      quiet_req_q = vif.quiesce_req;
    end
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1 && quiet_enable) begin
      if (vif.sb_up[quiet_ctrl].valid && vif.sb_up_ready[quiet_ctrl] &&
          vif.sb_up[quiet_ctrl].kind == SB_ADMIT)
        quiet_admits++;
      for (int k = 0; k < PER_CTRL; k++) begin
        gidx = quiet_ctrl * PER_CTRL + k;
        if (vif.quiesce_req[gidx] && !quiet_req_q[gidx]) quiet_requests++;
        if ((vif.mem_req[gidx].a.en && !(vif.fn_req[gidx].a.req && vif.fn_rsp[gidx].gnt_a)) ||
            (vif.mem_req[gidx].b.en && !(vif.fn_req[gidx].b.req && vif.fn_rsp[gidx].gnt_b)) ||
            (vif.mem_req[gidx].cam.we && !(vif.fn_req[gidx].cam.we && vif.fn_rsp[gidx].gnt_a)) ||
            (vif.mem_req[gidx].cam.se && !(vif.fn_req[gidx].cam.se && vif.fn_rsp[gidx].gnt_b)))
          quiet_ops++;
      end
    end
    quiet_req_q = vif.quiesce_req;
  end
endtask

task quiet_start(int unsigned ctrl);
  quiet_ctrl     = ctrl;
  quiet_admits   = 0;
  quiet_requests = 0;
  quiet_ops      = 0;
  quiet_enable   = 1'b1;
endtask

// ============================================================================
// Ownership watch
// ============================================================================

// Per collar: own rises, functional grants and refusals while named by own,
// and refusals after own has been low for a whole cycle
bit          own_watch;
bit          own_watched [N];
int unsigned own_list    [$];
int unsigned own_rises   [N];
int unsigned own_granted [N];
int unsigned own_blocked [N];
int unsigned own_stalled [N];
bit          own_named_q [N];

task watch_own();
  int unsigned g;
  bit          named;
  bit          granted;
  bit          refused;
  forever begin
    wait (own_watch);
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1 && own_watch) begin
      foreach (own_list[i]) begin
        g       = own_list[i];
        named   = vif.tbus_req[g/PER_CTRL].own && int'(vif.tbus_req[g/PER_CTRL].collar) == g % PER_CTRL;
        granted = (vif.fn_req[g].a.req && vif.fn_rsp[g].gnt_a) || (vif.fn_req[g].b.req && vif.fn_rsp[g].gnt_b);
        refused = (vif.fn_req[g].a.req && !vif.fn_rsp[g].gnt_a) || (vif.fn_req[g].b.req && !vif.fn_rsp[g].gnt_b);
        if (named && !own_named_q[g]) own_rises[g]++;
        if (named && granted) own_granted[g]++;
        if (named && refused) own_blocked[g]++;
        if (!named && !own_named_q[g] && refused) own_stalled[g]++;
        own_named_q[g] = named;
      end
    end
  end
endtask

task own_watch_start(int unsigned picks[$]);
  foreach (own_watched[g]) begin
    own_watched[g] = 1'b0;
    own_rises[g]   = 0;
    own_granted[g] = 0;
    own_blocked[g] = 0;
    own_stalled[g] = 0;
    own_named_q[g] = 1'b0;
  end
  foreach (picks[i]) own_watched[picks[i]] = 1'b1;
  own_list.delete();
  foreach (own_watched[g]) if (own_watched[g]) own_list.push_back(g);
  own_watch = 1'b1;
endtask

// ============================================================================
// Test bus watch of one collar
// ============================================================================

// Operations of the grant, origin reads and their writes, and the state of
// issue when the hub sends PAUSE and RESUME
bit          origin_watch;
int unsigned origin_ctrl;
int unsigned origin_local;
int unsigned origin_latency;
int unsigned origin_ops;
int unsigned origin_test_ops;
int unsigned origin_reads;
bit          origin_open;
int unsigned origin_addr;
longint      origin_last_op;
int unsigned origin_pauses;
int unsigned origin_resumes;
int unsigned origin_pause_ops;
int unsigned origin_pause_test_ops;
bit          origin_between;
longint      origin_resume_gap;
int unsigned origin_repair_writes;

task watch_origin();
  sno_tbus_req_t bus;
  sno_sb_down_t  down;
  bit            named;
  forever begin
    wait (origin_watch);
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1 && origin_watch) begin
      bus   = vif.tbus_req[origin_ctrl];
      down  = vif.sb_down[origin_ctrl];
      named = bus.own && int'(bus.collar) == origin_local;
      if (named && bus.repair_we) origin_repair_writes++;
      if (named && bus.op.en) begin
        origin_ops++;
        if (!bus.op.we && bus.op.desc.origin) begin
          origin_reads++;
          origin_open = 1'b1;
          origin_addr = int'(bus.op.addr);
        end
        if (origin_reads != 0) origin_test_ops++;
        if (bus.op.we && bus.op.desc.origin && int'(bus.op.addr) == origin_addr) origin_open = 1'b0;
        origin_last_op = vif.cycle;
      end
      if (down.valid && vif.sb_down_ready[origin_ctrl] && int'(down.collar) == origin_local) begin
        if (down.kind == SB_PAUSE) begin
          origin_pauses++;
          origin_pause_ops      = origin_ops;
          origin_pause_test_ops = origin_test_ops;
        end
        if (down.kind == SB_RESUME) begin
          origin_resumes++;
          origin_resume_gap = vif.cycle - origin_last_op;
          origin_between    = origin_open && origin_resume_gap > longint'(origin_latency) + 4;
        end
      end
    end
  end
endtask

task origin_start(int unsigned ctrl, int unsigned local_index);
  origin_ctrl           = ctrl;
  origin_local          = local_index;
  origin_latency        = int'(CFG.collar[sb.gidx_of(ctrl, local_index)].latency);
  origin_ops            = 0;
  origin_test_ops       = 0;
  origin_reads          = 0;
  origin_open           = 1'b0;
  origin_addr           = 0;
  origin_last_op        = vif.cycle;
  origin_pauses         = 0;
  origin_resumes        = 0;
  origin_pause_ops      = 0;
  origin_pause_test_ops = 0;
  origin_between        = 1'b0;
  origin_resume_gap     = 0;
  origin_repair_writes  = 0;
  origin_watch          = 1'b1;
endtask


task keep_client(int unsigned gidx, int mode);
  vif.keep_gidx = gidx;
  vif.keep_mode = mode;
  vif.keep_ack  = 1'b0;
  vif.keep_go   = 1'b1;
  wait (vif.keep_ack);
  vif.keep_go = 1'b0;
endtask

// Runs FILL or CHECK on every collar of the list to its end
task keep_sweep(int unsigned picks[$], int mode, string what);
  bit     all_done;
  longint start;
  foreach (picks[i]) keep_client(picks[i], mode);
  start = vif.cycle;
  do begin
    wait_cycles(200);
    all_done = 1'b1;
    foreach (picks[i]) begin
      keep_client(picks[i], KEEP_QUERY);
      if (!vif.keep_done) all_done = 1'b0;
    end
  end while (!all_done && vif.cycle - start < 100000);
  tb_check(all_done, $sformatf("%s not finished after %0d cycles", what, vif.cycle - start));
endtask

// ============================================================================
// Helpers
// ============================================================================

function int unsigned low_mask(int unsigned collars);
  return (1 << collars) - 1;
endfunction

// First rule of section 16.2 that a committed program breaks
function sno_trule_e rule_broken(word_list_t prog);
  bit          first_value;
  bit          last_value;
  bit          later_write;
  bit          later_read;
  int          last_march;
  if (prog.size() == 0 || prog[0][31:30] != ELEM_MARCH) return TRULE_FIRST;
  for (int i = 0; i <= int'(prog[0][22:20]); i++) if (!prog[0][2*i+1]) return TRULE_FIRST;
  first_value = element_leaves(prog[0], 1'b0);
  for (int e = 1; e < prog.size(); e++) begin
    if (prog[e][31:30] == ELEM_MARCH && prog[e][1]) return TRULE_READ_FIRST;
  end
  foreach (prog[e]) if (prog[e][31:30] == ELEM_MARCH && prog[e][27]) return TRULE_INTERACT;
  later_write = 1'b0;
  later_read  = 1'b0;
  last_value  = first_value;
  last_march  = 0;
  for (int e = 1; e < prog.size(); e++) begin
    if (prog[e][31:30] != ELEM_MARCH) continue;
    last_march = e;
    for (int i = 0; i <= int'(prog[e][22:20]); i++) begin
      if (prog[e][2*i+1]) begin
        later_write = 1'b1;
        last_value  = prog[e][2*i];
      end else begin
        later_read = 1'b1;
      end
    end
  end
  if (later_write && last_value != first_value) return TRULE_RESTORE;
  if (!later_read) return TRULE_READ_AFTER;
  for (int i = 0; i <= int'(prog[last_march][22:20]); i++) begin
    if (prog[last_march][2*i+1]) return TRULE_LAST_READS;
  end
  return TRULE_NONE;
endfunction

function content_t take_content(int unsigned gidx);
  macro_model mem;
  content_t   words;
  mem   = sb.collars[gidx].mem;
  words = new[mem.geo.depth];
  foreach (words[a]) words[a] = mem.peek(a);
  return words;
endfunction

function void check_content(int unsigned gidx, content_t words, string what);
  macro_model  mem;
  int unsigned changed;
  mem     = sb.collars[gidx].mem;
  changed = 0;
  foreach (words[a]) begin
    if (mem.peek(a) != words[a]) begin
      changed++;
      if (changed <= 4) begin
        tb_fail($sformatf("%s: word %0d of collar %0d is %h, was %h", what, a, gidx, mem.peek(a),
                          words[a]));
      end
    end
  end
  tb_check(changed == 0, $sformatf("%s: %0d words of collar %0d changed", what, changed, gidx));
endfunction

// The read-back at grant compares with the table entry, applied flag
// included, so it matches when the collar holds its entry
task expected_held(reg_layer regs, int unsigned gidx, output bit held);
  logic [N-1:0] held_bits;
  read_held(regs, held_bits);
  held = held_bits[gidx];
endtask

function int unsigned cue_count(cue_e cue);
  case (cue)
    CUE_OPS:      return origin_ops;
    CUE_TEST_OPS: return origin_test_ops;
    default:      return origin_reads;
  endcase
endfunction

task wait_cue(cue_e cue, int unsigned target, longint max_cycles, string what,
                        output bit reached);
  longint start;
  start = vif.cycle;
  while (cue_count(cue) < target && vif.cycle - start < max_cycles) @(posedge vif.clk);
  reached = cue_count(cue) >= target;
  tb_check(reached, $sformatf("%s: %s count %0d after %0d cycles, never reached %0d", what,
                              cue.name(), cue_count(cue), max_cycles, target));
endtask

task read_result(reg_layer regs, int unsigned gidx, output logic [31:0] data);
  regs.read(ctrl_reg(gidx / PER_CTRL, CTRL_RESULT_BASE + 12'(4 * (gidx % PER_CTRL))), data);
endtask

// RESULT fields of a transparent collar that ran to its end with a clean memory
task check_transparent_pass(reg_layer regs, int unsigned gidx, bit pair_na, bit held,
                                      string what);
  logic [31:0] data;
  read_result(regs, gidx, data);
  tb_check(data[2:0] == VERDICT_PASS && data[4:3] == BIRA_NONE && data[8:5] == ERR_NONE &&
           data[9] == pair_na && data[12] == held && data[13] && data[14],
           $sformatf("%s: collar %0d RESULT %h, expected PASS, BIRA NONE, pair_na %0d, held %0d, transparent and readback",
                     what, gidx, data, pair_na, held));
endtask

// ============================================================================
// Refused sessions
// ============================================================================

// START of a transparent session that its checks must refuse: no admission,
// no quiesce request, no operation, DONE at once with ILLEGAL_PROGRAM and
// the cause in STATUS 23:21
task refuse_case(reg_layer regs, int unsigned ctrl, word_list_t pairs,
                           sno_refusal_e cause, string what, logic [15:0] diag_stop = '0,
                           logic [31:0] diag_ctrl = '0);
  logic [31:0] data;
  int unsigned starts_before;
  int unsigned dones_before;
  longint      took;
  session_cfg  session;
  session             = new(ctrl);
  session.mask        = 16'(low_mask(PER_CTRL));
  session.transparent = 1'b1;
  regs.write(ctrl_reg(ctrl, CTRL_MASK), low_mask(PER_CTRL));
  regs.write(ctrl_reg(ctrl, CTRL_SESSION), 32'h3);
  regs.write(ctrl_reg(ctrl, CTRL_PAIR_COUNT), pairs.size());
  foreach (pairs[p]) regs.write(ctrl_reg(ctrl, CTRL_PAIR_BASE + 12'(4 * p)), pairs[p]);
  regs.write(ctrl_reg(ctrl, CTRL_DIAG_STOP), 32'(diag_stop));
  regs.write(ctrl_reg(ctrl, CTRL_DIAG_CTRL), diag_ctrl);
  regs.write(hub(HUB_INT_STATUS), 32'h7F);
  sb.expect_refusal(session);
  starts_before = starts[ctrl];
  dones_before  = dones[ctrl];
  quiet_start(ctrl);
  regs.write(hub(HUB_RUN_START), 32'(1 << ctrl));
  wait_done(regs, 8'(1 << ctrl), 20000, 20);
  wait_cycles(40);
  quiet_enable = 1'b0;

  // Nothing admitted, DONE at once
  tb_check(quiet_admits == 0 && quiet_requests == 0 && quiet_ops == 0,
           $sformatf("%s: %0d ADMIT, %0d quiesce requests, %0d test operations", what, quiet_admits,
                     quiet_requests, quiet_ops));
  tb_check(starts[ctrl] == starts_before + 1 && dones[ctrl] == dones_before + 1,
           $sformatf("%s: %0d START and %0d DONE on the sideband", what, starts[ctrl] - starts_before,
                     dones[ctrl] - dones_before));
  took = done_cycle[ctrl] - start_cycle[ctrl];
  $display("INFO: %s: DONE %0d cycles after START", what, took);
  tb_check(took <= longint'(REFUSE_DONE_MAX), $sformatf("%s: DONE %0d cycles after START", what, took));

  // Registers and interrupt
  regs.read(ctrl_reg(ctrl, CTRL_STATUS), data);
  tb_check(data[1:0] == 2'd3 && data[11:8] == ERR_ILLEGAL_PROGRAM && data[23:21] == cause,
           $sformatf("%s: STATUS %h, state %0d, session error %0d, refusal %0d, expected DONE, ILLEGAL_PROGRAM, %s",
                     what, data, data[1:0], data[11:8], data[23:21], cause.name()));
  regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(!data[ctrl] && data[8+ctrl] && data[16+ctrl], $sformatf("%s: RUN_STATUS %h", what, data));
  regs.read_check(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_ERROR | 1 << INT_RUN_DONE),
                  {what, ": INT_STATUS"}, 32'(1 << INT_RUN_ERROR | 1 << INT_RUN_DONE));
  tb_check(vif.error === 1'b1, {what, ": error_o low after a refused session"});
  for (int k = 0; k < PER_CTRL; k++) begin
    regs.read_check(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * k)), 32'h0,
                    $sformatf("%s: RESULT[%0d]", what, k));
  end
  regs.read_check(ctrl_reg(ctrl, CTRL_FAIL_COUNT), 32'h0, {what, ": FAIL_COUNT"});
  regs.read_check(ctrl_reg(ctrl, CTRL_SIG_INFO), 32'(misr_width(CFG)) << 16, {what, ": SIG_INFO"});

  regs.write(ctrl_reg(ctrl, CTRL_DIAG_STOP), 32'h0);
  regs.write(ctrl_reg(ctrl, CTRL_DIAG_CTRL), 32'h0);
  regs.write(hub(HUB_INT_STATUS), 32'h7F);
endtask

// A transparent session on one small collar that its checks must let run
task admit_case(reg_layer regs, session_cfg session, string what,
                          logic [31:0] diag_ctrl = '0);
  logic [31:0] data;
  content_t    saved;
  int unsigned gidx;
  gidx = sb.gidx_of(session.ctrl, 0);
  for (int k = 0; k < PER_CTRL; k++) if (session.mask[k]) gidx = sb.gidx_of(session.ctrl, k);
  regs.write(ctrl_reg(session.ctrl, CTRL_DIAG_CTRL), diag_ctrl);
  saved = take_content(gidx);
  run_and_check(regs, session, 400000);
  regs.read(ctrl_reg(session.ctrl, CTRL_STATUS), data);
  tb_check(data[11:8] == ERR_NONE && data[23:21] == REFUSE_NONE,
           $sformatf("%s: STATUS %h, session error %0d, refusal %0d", what, data, data[11:8],
                     data[23:21]));
  read_result(regs, gidx, data);
  tb_check(data[2:0] == VERDICT_PASS && data[13],
           $sformatf("%s: RESULT %h, expected a transparent PASS", what, data));
  check_content(gidx, saved, what);
  regs.write(ctrl_reg(session.ctrl, CTRL_DIAG_CTRL), 32'h0);
endtask

// ============================================================================
// Programs and the transparent rules
// ============================================================================

// Commit, then STATUS bits 20 and 19:17 against the rule the case breaks
task commit_rule_case(reg_layer regs, int unsigned ctrl, word_list_t prog,
                                sno_trule_e rule, string what);
  logic [31:0] data;
  tb_check(commit_reason(prog, prog.size()) == REJECT_NONE,
           $sformatf("%s: the loader model rejects the program", what));
  tb_check(rule_broken(prog) == rule, $sformatf("%s: rule model gives %s, case written for %s",
                                                what, rule_broken(prog).name(), rule.name()));
  write_program(regs, ctrl, prog, prog.size());
  regs.read(ctrl_reg(ctrl, CTRL_STATUS), data);
  tb_check(data[13:12] == PROG_EMPTY && data[20:17] == 4'h0,
           $sformatf("%s: STATUS %h before the commit", what, data));
  regs.write(ctrl_reg(ctrl, CTRL_PROG_COMMIT), 32'h1);
  regs.read(ctrl_reg(ctrl, CTRL_STATUS), data);
  tb_check(data[13:12] == PROG_COMMITTED && data[20] == (rule == TRULE_NONE) && data[19:17] == rule,
           $sformatf("%s: STATUS %h, program state %0d, form %0d, rule %0d, expected COMMITTED with %s",
                     what, data, data[13:12], data[20], data[19:17], rule.name()));
endtask

// A committed program without a form refuses a transparent user pair
task broken_case(word_list_t prog, sno_trule_e rule, string what);
  commit_rule_case(apb_regs, 0, prog, rule, what);
  refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_USER))}, REFUSE_ALGORITHM,
              {"user pair, ", what});
endtask

// ============================================================================
// Functional client that keeps requesting
// ============================================================================

// The client fills its collars, requests on every port in every cycle while
// the transparent run goes on, and then reads every word back
task keep_run(session_cfg session, longint max_cycles, bit abort_in_test, string what);
  int unsigned picks [$];
  int unsigned gidx;
  bit          reached;
  for (int k = 0; k < PER_CTRL; k++) if (session.mask[k]) picks.push_back(sb.gidx_of(session.ctrl, k));
  keep_sweep(picks, KEEP_FILL, {what, ": fill"});
  foreach (picks[i]) keep_client(picks[i], KEEP_RUN);
  wait_cycles(50);
  own_watch_start(picks);
  if (!abort_in_test) begin
    run_and_check(apb_regs, session, max_cycles);
  end else begin
    origin_start(session.ctrl, picks[0] % PER_CTRL);
    start_session(apb_regs, session);
    wait_cue(CUE_ORIGIN_READS, int'(CFG.collar[picks[0]].depth) / 3, max_cycles, what, reached);
    if (reached) apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
    $display("INFO: %s: RUN_ABORT after %0d origin reads", what, origin_reads);
    wait_done(apb_regs, 8'(1 << session.ctrl), max_cycles, 200);
    origin_watch = 1'b0;
    check_results(apb_regs, session);
    check_fifo(apb_regs, session.ctrl);
  end
  wait_cycles(50);
  own_watch = 1'b0;

  foreach (picks[i]) begin
    gidx = picks[i];
    keep_client(gidx, KEEP_QUERY);
    $display("INFO: %s: collar %0d %s, own rose %0d times, %0d cycles refused while named, %0d reads and %0d writes granted",
             what, gidx, CFG.collar[gidx].port_type.name(), own_rises[gidx], own_blocked[gidx],
             vif.keep_reads, vif.keep_writes);
    tb_check(own_rises[gidx] == 1, $sformatf("%s: own of collar %0d rose %0d times", what, gidx,
                                             own_rises[gidx]));
    tb_check(own_granted[gidx] == 0, $sformatf("%s: %0d functional grants on collar %0d while own named it",
                                               what, own_granted[gidx], gidx));
    tb_check(own_blocked[gidx] > 0, $sformatf("%s: no functional request met own on collar %0d", what,
                                              gidx));
    tb_check(own_stalled[gidx] == 0, $sformatf("%s: %0d requests of collar %0d refused with own low",
                                               what, own_stalled[gidx], gidx));
  end

  // Read-back of every word
  keep_sweep(picks, KEEP_CHECK, {what, ": read-back"});
  foreach (picks[i]) begin
    keep_client(picks[i], KEEP_QUERY);
    tb_check(vif.keep_errors == 0, $sformatf("%s: collar %0d returned %0d words its client did not write",
                                         what, picks[i], vif.keep_errors));
    keep_client(picks[i], KEEP_OFF);
  end
endtask

// ============================================================================
// PAUSE and RESUME
// ============================================================================

// Drops the quiesce acknowledge delay cycles after the cue count reaches its
// target, for PAUSE_HOLD cycles, then checks the run against the model and
// the content
task pause_trial(session_cfg session, int unsigned gidx, cue_e cue,
                           int unsigned target, int unsigned delay, string what);
  content_t saved;
  bit       held;
  bit       reached;
  expected_held(apb_regs, gidx, held);
  saved = take_content(gidx);
  origin_start(session.ctrl, gidx % PER_CTRL);
  client_drop_back[gidx] = PAUSE_HOLD;
  start_session(apb_regs, session);
  wait_cue(cue, target, 400000, what, reached);
  if (reached) begin
    repeat (delay) @(posedge vif.clk);
    @(negedge vif.clk);
    client_drop_ack[gidx] = 1'b1;
  end
  wait_done(apb_regs, 8'(1 << session.ctrl), 400000, 200);
  origin_watch          = 1'b0;
  client_drop_ack[gidx] = 1'b0;
  $display("INFO: %s: PAUSE after %0d operations (%0d of the test pass), RESUME %0d cycles after the last operation, origin write %s",
           what, origin_pause_ops, origin_pause_test_ops, origin_resume_gap,
           origin_between ? "pending" : "not pending");
  tb_check(origin_pauses == 1 && origin_resumes == 1,
           $sformatf("%s: %0d PAUSE and %0d RESUME for the collar", what, origin_pauses, origin_resumes));
  check_results(apb_regs, session);
  check_fifo(apb_regs, session.ctrl);
  check_transparent_pass(apb_regs, gidx, 1'b0, held, what);
  check_content(gidx, saved, what);
endtask

// ============================================================================
// Repair entry at grant
// ============================================================================

// Pins, repair writes and the RESULT of one transparent run of a collar
// whose table entry and update stage are set up by the caller
task repair_trial(session_cfg session, int unsigned gidx, bit held, string what);
  logic [31:0]  words_before[4];
  logic [31:0]  words_after[4];
  logic [N-1:0] held_bits;
  sno_red_t     pins;
  bit           pins_moved;
  bit           running;
  content_t     saved;
  read_repair_words(gidx, words_before);
  saved = take_content(gidx);
  pins       = vif.mem_req[gidx].red;
  pins_moved = 1'b0;
  running    = 1'b1;
  fork
    while (running) begin
      @(posedge vif.clk);
      if (vif.mem_req[gidx].red != pins) pins_moved = 1'b1;
    end
  join_none
  origin_start(session.ctrl, gidx % PER_CTRL);
  run_and_check(apb_regs, session, 400000);
  running      = 1'b0;
  origin_watch = 1'b0;

  check_transparent_pass(apb_regs, gidx, 1'b0, held, what);
  tb_check(sb.collars[gidx].result_seen && sb.collars[gidx].result.repair == sb.collars[gidx].granted_entry,
           $sformatf("%s: RESULT entry %h, granted entry %h", what, sb.collars[gidx].result.repair,
                     sb.collars[gidx].granted_entry));
  tb_check(origin_repair_writes == 0, $sformatf("%s: %0d repair writes on the test bus", what,
                                                origin_repair_writes));
  tb_check(!pins_moved, $sformatf("%s: redundancy pins changed during the run", what));
  check_content(gidx, saved, what);
  read_repair_words(gidx, words_after);
  for (int w = 0; w < 4; w++) begin
    tb_check(words_after[w] == words_before[w],
             $sformatf("%s: REPAIR word %0d is %h, was %h", what, w, words_after[w], words_before[w]));
  end
  read_held(apb_regs, held_bits);
  tb_check(held_bits[gidx] == held, $sformatf("%s: REPAIR_HELD bit %0d is %0d after a result with held %0d",
                                              what, gidx, held_bits[gidx], held));
endtask

start_note_t start_notes [$];
bit          port_watch;
int unsigned port_watch_ctrl;
int unsigned port_ops;
bit          ready_watch;
bit          ready_fell;

task watch_starts();
  start_note_t note;
  int unsigned gidx;
  forever begin
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1) begin
      for (int c = 0; c < NUM_CTRL; c++) begin
        if (vif.sb_down[c].valid && vif.sb_down_ready[c] && vif.sb_down[c].kind == SB_START) begin
          note.ctrl    = c;
          note.cycle   = vif.cycle;
          note.infield = vif.sb_down[c].infield;
          start_notes.push_back(note);
        end
      end
      if (port_watch) begin
        for (int k = 0; k < PER_CTRL; k++) begin
          gidx = port_watch_ctrl * PER_CTRL + k;
          if (vif.mem_req[gidx].a.en || vif.mem_req[gidx].b.en || vif.mem_req[gidx].cam.we ||
              vif.mem_req[gidx].cam.se)
            port_ops++;
        end
      end
    end
    if (ready_watch && vif.repair_ready !== 1'b1) ready_fell = 1'b1;

    // Idle until a sideband message, a watch or a fall of repair_ready
    if (vif.sb_down_valid === '0 && !port_watch && !(ready_watch && vif.repair_ready !== 1'b1)) begin
      @(vif.sb_down_valid or port_watch or ready_watch or vif.repair_ready);
    end
  end
endtask

function int find_start(int unsigned ctrl, longint from, longint to);
  foreach (start_notes[i]) begin
    if (start_notes[i].ctrl == ctrl && start_notes[i].cycle >= from && start_notes[i].cycle <= to) begin
      return i;
    end
  end
  return -1;
endfunction

function int unsigned count_starts(logic [7:0] mask, longint from, longint to);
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

function longint expiry_start(int unsigned k);
  return timer_base + longint'(k) * longint'(timer_units) * longint'(PERIOD_UNIT) + expiry_lag;
endfunction

function logic [7:0] ctrl_mask(session_cfg sessions[$]);
  logic [7:0] mask;
  mask = '0;
  foreach (sessions[s]) mask[sessions[s].ctrl] = 1'b1;
  return mask;
endfunction

task wait_until(longint when);
  while (vif.cycle < when) @(negedge vif.clk);
endtask

task mark_dones();
  foreach (done_mark[c]) done_mark[c] = dones[c];
endtask

task wait_dones(logic [7:0] mask, longint max_cycles, string what);
  longint limit;
  bit     finished;
  limit = vif.cycle + max_cycles;
  forever begin
    finished = 1'b1;
    for (int c = 0; c < NUM_CTRL; c++) if (mask[c] && dones[c] == done_mark[c]) finished = 1'b0;
    if (finished || vif.cycle >= limit) break;
    @(negedge vif.clk);
  end
  tb_check(finished, $sformatf("%s: controllers %h not all DONE after %0d cycles", what, mask,
                               max_cycles));
endtask

task expect_sessions(session_cfg sessions[$]);
  foreach (sessions[s]) sb.expect_session(sessions[s]);
endtask

task configure_all(session_cfg sessions[$]);
  foreach (sessions[s]) configure(apb_regs, sessions[s]);
endtask

task save_words(int unsigned gidx, output saved_words_t words);
  words = new[sb.collars[gidx].geo.depth];
  foreach (words[a]) words[a] = sb.collars[gidx].mem.peek(a);
endtask

task compare_words(int unsigned gidx, saved_words_t words, string what);
  int unsigned changed;
  changed = 0;
  foreach (words[a]) if (sb.collars[gidx].mem.peek(a) != words[a]) changed++;
  tb_check(changed == 0, $sformatf("%s: %0d words of collar %0d changed", what, changed, gidx));
endtask

// irq_o and error_o against an INT_STATUS value just read
task check_pins(logic [31:0] status, string what);
  logic [31:0] enable;
  apb_regs.read(hub(HUB_INT_ENABLE), enable);
  tb_check(vif.error === |(status & INT_ERROR_MASK),
           $sformatf("%s: error_o %b with INT_STATUS %h", what, vif.error, status));
  tb_check(vif.irq === |(status & enable & INT_STATUS_ALL),
           $sformatf("%s: irq_o %b with INT_STATUS %h and INT_ENABLE %h", what, vif.irq, status, enable));
endtask

task check_counters(string what);
  apb_regs.read_check(hub(HUB_PERIOD_STARTED), 32'(model_started), {what, ": PERIOD_STARTED"});
  apb_regs.read_check(hub(HUB_PERIOD_SKIPPED), 32'(model_skipped), {what, ": PERIOD_SKIPPED"});
endtask

task arm_timer(int unsigned units);
  apb_regs.write(hub(HUB_PERIOD), 32'(units));
  timer_base  = vif.cycle;
  timer_units = units;
endtask

task stop_timer();
  apb_regs.write(hub(HUB_PERIOD), 32'h0);
  timer_units = 0;
endtask

task core_reset();
  @(negedge vif.clk);
  vif.rst_n = 1'b0;
  wait_cycles(20);
  @(negedge vif.clk);
  vif.rst_n = 1'b1;
endtask

task expect_all_held(string what);
  logic [N-1:0] held;
  read_held(apb_regs, held);
  tb_check(held === '1, $sformatf("%s: REPAIR_HELD %h, every bit must stay set", what, held));
  tb_check(vif.repair_ready === 1'b1, $sformatf("%s: repair_ready_o %b", what, vif.repair_ready));
endtask

// ============================================================================
// Runs
// ============================================================================

// A run that is not transparent writes each update stage with applied set,
// so the read-back at a later transparent grant matches
task prime_collars(session_cfg sessions[$]);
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
task finish_run(session_cfg sessions[$], string what);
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
task calibrate_write(session_cfg sessions[$]);
  longint returned;
  int     index;
  configure_all(sessions);
  expect_sessions(sessions);
  mark_dones();
  apb_regs.write(hub(HUB_RUN_START), {23'h0, 1'b1, ctrl_mask(sessions)});
  returned = vif.cycle;
  wait_until(returned + 64);
  index = find_start(sessions[0].ctrl, returned - 64, vif.cycle);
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
task catch_start(int unsigned k, session_cfg sessions[$], string what);
  longint due;
  longint window;
  longint nominal;
  int     index;
  window = expiry_known ? EXPIRY_SLACK : 64;
  due    = expiry_start(k);
  wait_until(due + window);
  foreach (sessions[s]) begin
    index = find_start(sessions[s].ctrl, due - window, vif.cycle);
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
  tb_check(vif.busy === 1'b1, $sformatf("%s: busy_o low %0d cycles after expiry %0d", what, vif.cycle - due, k));
  model_started++;
endtask

// Expiry k starts a run of the sessions, which is checked before the next one
task expect_started(int unsigned k, session_cfg sessions[$], string what);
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
    tb_check(vif.cycle < expiry_start(k + 1) - EXPIRY_SLACK,
             $sformatf("%s: checks of the run of expiry %0d went on into the next expiry", what, k));
  end
endtask

// Expiry k passes without a START in the mask, and is counted
task expect_skip(int unsigned k, logic [7:0] mask, string what);
  logic [31:0] data;
  longint      due;
  due = expiry_start(k);
  wait_until(due + EXPIRY_SLACK);
  tb_check(count_starts(mask, due - EXPIRY_SLACK, vif.cycle) == 0,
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
task period_setup(session_cfg sessions[$], int unsigned units);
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
task infield_refusal(int unsigned ctrl, logic [7:0] mask, string what);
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
  returned = vif.cycle;
  wait_dones(mask, 400000, what);
  wait_cycles(40);
  quiet_enable = 1'b0;
  port_watch   = 1'b0;

  // Sideband and ports
  index = find_start(ctrl, returned - 64, vif.cycle);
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
  tb_check(vif.error === 1'b1, $sformatf("%s: error_o low after the refusal", what));
  check_pins(data, what);
  for (int k = 0; k < PER_CTRL; k++) begin
    apb_regs.read_check(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * k)), 32'h0,
                        $sformatf("%s: RESULT[%0d]", what, k));
  end
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_FAIL_COUNT), 32'h0, {what, ": FAIL_COUNT"});
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_FIFO_COUNT), 32'h0, {what, ": FIFO_COUNT"});
endtask

// ============================================================================
// Period timer: skip causes
// ============================================================================

// A readback or reload over an expiry. Its length is measured first with the
// timer stopped, and the command is then placed to cover an expiry.
task fuse_skip(int unsigned command, session_cfg sessions[$], string what);
  logic [31:0] data;
  longint      issued;
  longint      ended;
  longint      length;
  int unsigned certain;
  int unsigned doubtful;
  int unsigned next;
  issued = vif.cycle;
  fuse_command(command, {what, " with the timer stopped"});
  length = vif.cycle - issued;
  arm_timer(3);
  wait_until(expiry_start(1) - length / 2);
  apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << command));
  issued = vif.cycle;
  do begin
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
  end while (data[4] && vif.cycle < issued + 400000);
  ended = vif.cycle;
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
  tb_check(count_starts(ctrl_mask(sessions), issued, vif.cycle) == 0,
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

// ============================================================================
// Period timer: RUN_START in the cycle of an expiry
// ============================================================================

// The RUN_START write is placed so that its START, at write_lag after its
// return, falls offset cycles from the START the expiry gives. The expiry
// acts as a RUN_START write would, so offset 0 is the write executed in the
// cycle of the expiry, which the write must win.
task expiry_race_trial(session_cfg sessions[$], int unsigned k, longint wanted, bit infield,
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
  returned    = vif.cycle;
  offset      = returned + write_lag - due;
  write_first = status == ST_OK;
  name        = $sformatf("expiry %0d, RUN_START with in-field %0d at offset %0d", k, infield, offset);
  $display("INFO: %s: the %s went first", name, write_first ? "write" : "expiry");
  tb_check(write_first == (offset <= 0),
           $sformatf("%s: the %s went first", name, write_first ? "write" : "expiry"));

  wait_until(due + EXPIRY_SLACK);
  tb_check(count_starts(8'h02, returned - 64, vif.cycle) == 1,
           $sformatf("%s: %0d START messages", name, count_starts(8'h02, returned - 64, vif.cycle)));
  index = find_start(1, returned - 64, vif.cycle);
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

// ============================================================================
// REPAIR_HELD after an abort around the grant
// ============================================================================

// RUN_ABORT offset cycles after the quiesce request rises, or 200 cycles
// after the GRANT when offset is negative. A RESULT with readback clear must
// leave REPAIR_HELD as it was, and each trial starts with every bit set.
task held_trial(session_cfg session, int unsigned local_index, bit infield, int offset,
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
  returned = vif.cycle;
  limit    = vif.cycle + 5000;
  while (vif.quiesce_req[gidx] !== 1'b1 && vif.cycle < limit) @(posedge vif.clk);
  rise = vif.cycle;
  if (offset < 0) begin
    while (trace_grant < 0 && vif.cycle < limit) @(posedge vif.clk);
    wait_cycles(200);
  end else begin
    wait_cycles(offset);
  end
  issue = vif.cycle;
  apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
  wait_dones(8'(1 << session.ctrl), 20000, name);
  wait_cycles(8);
  ready_watch  = 1'b0;
  trace_enable = 1'b0;
  grant_after  = trace_grant - rise;
  abort_lead   = trace_abort - issue;
  $display("INFO: %s: %s", name, trace_string());
  index = find_start(session.ctrl, returned - 64, vif.cycle);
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
task held_sweep(session_cfg session, int unsigned local_index, bit infield, string what);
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

// ============================================================================
// Signature sessions
// ============================================================================

// Runs the sessions to DONE, in the field or from a plain RUN_START, with
// the signature model watching their grants
task sig_run(session_cfg sessions[$], bit infield, longint max_cycles, string what);
  configure_all(sessions);
  sig_arm(sessions);
  expect_sessions(sessions);
  mark_dones();
  apb_regs.write(hub(HUB_RUN_START), {23'h0, infield, ctrl_mask(sessions)});
  wait_dones(ctrl_mask(sessions), max_cycles, what);
endtask

// Pair words written as given, PAIR_COUNT count, then a START that the
// controller must refuse: no admission, no quiesce request, no test
// operation, DONE at once with the session error and refusal 4 in STATUS
task signature_refusal(int unsigned ctrl, logic [31:0] words[$], int unsigned count, bit infield,
                       string what);
  logic [31:0] data;
  sig_t        seen;
  session_cfg  session;
  int unsigned starts_before;
  int unsigned dones_before;
  sno_err_e    error;
  session      = new(ctrl);
  session.mask = 16'(low_mask(PER_CTRL));
  apb_regs.write(ctrl_reg(ctrl, CTRL_MASK), low_mask(PER_CTRL));
  apb_regs.write(ctrl_reg(ctrl, CTRL_SESSION), 32'h1);
  foreach (words[p]) apb_regs.write(ctrl_reg(ctrl, CTRL_PAIR_BASE + 12'(4 * p)), words[p]);
  apb_regs.write(ctrl_reg(ctrl, CTRL_PAIR_COUNT), count);
  apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
  sb.expect_refusal(session);
  starts_before   = starts[ctrl];
  dones_before    = dones[ctrl];
  port_watch_ctrl = ctrl;
  port_ops        = 0;
  port_watch      = 1'b1;
  quiet_start(ctrl);
  mark_dones();
  apb_regs.write(hub(HUB_RUN_START), {23'h0, infield, 8'(1 << ctrl)});
  wait_dones(8'(1 << ctrl), 20000, what);
  wait_cycles(40);
  quiet_enable = 1'b0;
  port_watch   = 1'b0;

  // Nothing admitted, nothing on a macro port, DONE at once
  tb_check(quiet_admits == 0 && quiet_requests == 0 && quiet_ops == 0 && port_ops == 0,
           $sformatf("%s: %0d ADMIT, %0d quiesce requests, %0d test operations, %0d cycles of macro port operations",
                     what, quiet_admits, quiet_requests, quiet_ops, port_ops));
  tb_check(starts[ctrl] == starts_before + 1 && dones[ctrl] == dones_before + 1,
           $sformatf("%s: %0d START and %0d DONE on the sideband", what, starts[ctrl] - starts_before,
                     dones[ctrl] - dones_before));
  tb_check(done_cycle[ctrl] - start_cycle[ctrl] <= longint'(REFUSE_DONE_MAX),
           $sformatf("%s: DONE %0d cycles after START", what, done_cycle[ctrl] - start_cycle[ctrl]));

  // An in-field start reports NOT_TRANSPARENT, which is checked first
  error = infield ? ERR_NOT_TRANSPARENT : ERR_ILLEGAL_PROGRAM;
  apb_regs.read(ctrl_reg(ctrl, CTRL_STATUS), data);
  tb_check(data[1:0] == 2'd3 && data[11:8] == error && data[23:21] == REFUSE_SIGNATURE,
           $sformatf("%s: STATUS %h, state %0d, session error %0d, refusal %0d, expected DONE, %s, SIGNATURE",
                     what, data, data[1:0], data[11:8], data[23:21], error.name()));
  apb_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(!data[ctrl] && data[8+ctrl] && data[16+ctrl], $sformatf("%s: RUN_STATUS %h", what, data));
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_RUN_ERROR] && data[INT_RUN_DONE] && !data[INT_TRANSP_FAIL],
           $sformatf("%s: INT_STATUS %h, expected RUN_ERROR and RUN_DONE", what, data));
  check_pins(data, what);
  for (int k = 0; k < PER_CTRL; k++) begin
    apb_regs.read_check(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * k)), 32'h0,
                        $sformatf("%s: RESULT[%0d]", what, k));
  end
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_FAIL_COUNT), 32'h0, {what, ": FAIL_COUNT"});
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_FIFO_COUNT), 32'h0, {what, ": FIFO_COUNT"});
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_SIG_INFO), 32'(misr_width(CFG)) << 16, {what, ": SIG_INFO"});
  apb_regs.read_sig_last(ctrl, data, seen);
  tb_check(data == 32'h0 && seen == '0,
           $sformatf("%s: SIG_LAST_INFO %h SIG_LAST %h after a refused START", what, data, seen));
  apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
endtask

function void init_infield();
  quiet_enable = 1'b0;
  own_watch = 1'b0;
  foreach (own_watched[g]) own_watched[g] = 1'b0;
  own_list.delete();
  origin_watch = 1'b0;
  port_watch  = 1'b0;
  ready_watch = 1'b0;
  ready_fell  = 1'b0;
  timer_base    = 0;
  timer_units   = 0;
  write_lag     = 0;
  expiry_lag    = 0;
  expiry_known  = 1'b0;
  model_started = 0;
  model_skipped = 0;
endfunction

task start_infield();
  fork
    watch_quiet();
    watch_own();
    watch_origin();
    watch_starts();
  join_none
endtask
