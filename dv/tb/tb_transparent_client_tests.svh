// ============================================================================
// tb_transparent_client_tests.svh : transparent refusals, clients and pauses
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

// START to DONE of a refused session, on the sideband
localparam int unsigned REFUSE_DONE_MAX = 32;

// Acknowledge low time of a hub PAUSE, well inside QUIESCE_TIMEOUT
localparam int unsigned PAUSE_HOLD = 40;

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

initial quiet_enable = 1'b0;

always @(posedge clk) begin
  int unsigned gidx;
  if (rst_n === 1'b1 && quiet_enable) begin
    if (dut.sb_up[quiet_ctrl].valid && dut.sb_up_ready[quiet_ctrl] &&
        dut.sb_up[quiet_ctrl].kind == SB_ADMIT)
      quiet_admits++;
    for (int k = 0; k < PER_CTRL; k++) begin
      gidx = quiet_ctrl * PER_CTRL + k;
      if (quiesce_req[gidx] && !quiet_req_q[gidx]) quiet_requests++;
      if ((mem_req[gidx].a.en && !(fn_req[gidx].a.req && fn_rsp[gidx].gnt_a)) ||
          (mem_req[gidx].b.en && !(fn_req[gidx].b.req && fn_rsp[gidx].gnt_b)))
        quiet_ops++;
    end
  end
  quiet_req_q = quiesce_req;
end

task automatic quiet_start(int unsigned ctrl);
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
int unsigned own_rises   [N];
int unsigned own_granted [N];
int unsigned own_blocked [N];
int unsigned own_stalled [N];
bit          own_named_q [N];

initial begin
  own_watch = 1'b0;
  foreach (own_watched[g]) own_watched[g] = 1'b0;
end

always @(posedge clk) begin
  bit named;
  bit granted;
  bit refused;
  if (rst_n === 1'b1 && own_watch) begin
    for (int g = 0; g < N; g++) begin
      if (!own_watched[g]) continue;
      named   = dut.tbus_req[g/PER_CTRL].own && int'(dut.tbus_req[g/PER_CTRL].collar) == g % PER_CTRL;
      granted = (fn_req[g].a.req && fn_rsp[g].gnt_a) || (fn_req[g].b.req && fn_rsp[g].gnt_b);
      refused = (fn_req[g].a.req && !fn_rsp[g].gnt_a) || (fn_req[g].b.req && !fn_rsp[g].gnt_b);
      if (named && !own_named_q[g]) own_rises[g]++;
      if (named && granted) own_granted[g]++;
      if (named && refused) own_blocked[g]++;
      if (!named && !own_named_q[g] && refused) own_stalled[g]++;
      own_named_q[g] = named;
    end
  end
end

task automatic own_watch_start(int unsigned picks[$]);
  foreach (own_watched[g]) begin
    own_watched[g] = 1'b0;
    own_rises[g]   = 0;
    own_granted[g] = 0;
    own_blocked[g] = 0;
    own_stalled[g] = 0;
    own_named_q[g] = 1'b0;
  end
  foreach (picks[i]) own_watched[picks[i]] = 1'b1;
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

initial origin_watch = 1'b0;

always @(posedge clk) begin
  sno_tbus_req_t bus;
  sno_sb_down_t  down;
  bit            named;
  if (rst_n === 1'b1 && origin_watch) begin
    bus   = dut.tbus_req[origin_ctrl];
    down  = dut.sb_down[origin_ctrl];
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
      origin_last_op = cycle;
    end
    if (down.valid && dut.sb_down_ready[origin_ctrl] && int'(down.collar) == origin_local) begin
      if (down.kind == SB_PAUSE) begin
        origin_pauses++;
        origin_pause_ops      = origin_ops;
        origin_pause_test_ops = origin_test_ops;
      end
      if (down.kind == SB_RESUME) begin
        origin_resumes++;
        origin_resume_gap = cycle - origin_last_op;
        origin_between    = origin_open && origin_resume_gap > longint'(origin_latency) + 4;
      end
    end
  end
end

task automatic origin_start(int unsigned ctrl, int unsigned local_index);
  origin_ctrl           = ctrl;
  origin_local          = local_index;
  origin_latency        = int'(CFG.collar[sb.gidx_of(ctrl, local_index)].latency);
  origin_ops            = 0;
  origin_test_ops       = 0;
  origin_reads          = 0;
  origin_open           = 1'b0;
  origin_addr           = 0;
  origin_last_op        = cycle;
  origin_pauses         = 0;
  origin_resumes        = 0;
  origin_pause_ops      = 0;
  origin_pause_test_ops = 0;
  origin_between        = 1'b0;
  origin_resume_gap     = 0;
  origin_repair_writes  = 0;
  origin_watch          = 1'b1;
endtask

// ============================================================================
// Client own-data mode by collar index
// ============================================================================

localparam int KEEP_QUERY = -1;
localparam int KEEP_OFF   = 0;
localparam int KEEP_FILL  = 1;
localparam int KEEP_RUN   = 2;
localparam int KEEP_CHECK = 3;

int unsigned keep_gidx;
int          keep_mode;
bit          keep_go  = 1'b0;
bit          keep_ack = 1'b0;
bit          keep_done;
int unsigned keep_errors;
int unsigned keep_reads;
int unsigned keep_writes;

for (genvar g = 0; g < N; g++) begin : g_keep
  initial begin
    forever begin
      wait (keep_go && !keep_ack && keep_gidx == g);
      if (keep_mode != KEEP_QUERY) g_collar[g].u_client.own_data_mode(keep_mode);
      keep_done   = g_collar[g].u_client.own_done;
      keep_errors = g_collar[g].u_client.own_errors;
      keep_reads  = g_collar[g].u_client.own_reads;
      keep_writes = g_collar[g].u_client.own_writes;
      keep_ack    = 1'b1;
    end
  end
end

task automatic keep_client(int unsigned gidx, int mode);
  keep_gidx = gidx;
  keep_mode = mode;
  keep_ack  = 1'b0;
  keep_go   = 1'b1;
  wait (keep_ack);
  keep_go = 1'b0;
endtask

// Runs FILL or CHECK on every collar of the list to its end
task automatic keep_sweep(int unsigned picks[$], int mode, string what);
  bit     all_done;
  longint start;
  foreach (picks[i]) keep_client(picks[i], mode);
  start = cycle;
  do begin
    wait_cycles(200);
    all_done = 1'b1;
    foreach (picks[i]) begin
      keep_client(picks[i], KEEP_QUERY);
      if (!keep_done) all_done = 1'b0;
    end
  end while (!all_done && cycle - start < 100000);
  tb_check(all_done, $sformatf("%s not finished after %0d cycles", what, cycle - start));
endtask

// ============================================================================
// Helpers
// ============================================================================

function automatic int unsigned low_mask(int unsigned collars);
  return (1 << collars) - 1;
endfunction

// First rule of section 16.2 that a committed program breaks
function automatic sno_trule_e rule_broken(word_list_t prog);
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

// Every word of a collar as its ports see it
typedef word_t content_t[];

function automatic content_t take_content(int unsigned gidx);
  macro_model mem;
  content_t   words;
  mem   = sb.collars[gidx].mem;
  words = new[mem.geo.depth];
  foreach (words[a]) words[a] = mem.peek(a);
  return words;
endfunction

function automatic void check_content(int unsigned gidx, content_t words, string what);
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
task automatic expected_held(reg_layer regs, int unsigned gidx, output bit held);
  logic [N-1:0] held_bits;
  read_held(regs, held_bits);
  held = held_bits[gidx];
endtask

// Waits for a count of the test bus watch to reach its target
typedef enum int {
  CUE_OPS,
  CUE_TEST_OPS,
  CUE_ORIGIN_READS
} cue_e;

function automatic int unsigned cue_count(cue_e cue);
  case (cue)
    CUE_OPS:      return origin_ops;
    CUE_TEST_OPS: return origin_test_ops;
    default:      return origin_reads;
  endcase
endfunction

task automatic wait_cue(cue_e cue, int unsigned target, longint max_cycles, string what,
                        output bit reached);
  longint start;
  start = cycle;
  while (cue_count(cue) < target && cycle - start < max_cycles) @(posedge clk);
  reached = cue_count(cue) >= target;
  tb_check(reached, $sformatf("%s: %s count %0d after %0d cycles, never reached %0d", what,
                              cue.name(), cue_count(cue), max_cycles, target));
endtask

task automatic read_result(reg_layer regs, int unsigned gidx, output logic [31:0] data);
  regs.read(ctrl_reg(gidx / PER_CTRL, CTRL_RESULT_BASE + 12'(4 * (gidx % PER_CTRL))), data);
endtask

// RESULT fields of a transparent collar that ran to its end with a clean memory
task automatic check_transparent_pass(reg_layer regs, int unsigned gidx, bit pair_na, bit held,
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
task automatic refuse_case(reg_layer regs, int unsigned ctrl, word_list_t pairs,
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
  tb_check(error === 1'b1, {what, ": error_o low after a refused session"});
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
task automatic admit_case(reg_layer regs, session_cfg session, string what,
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

task automatic test_transp_refusals();
  session_cfg  session;
  logic [31:0] mats;
  logic [31:0] data;
  int unsigned local_index;
  local_index = 6;
  mats        = pair_word(make_pair(ALG_MATS_PLUS));
  apb_regs.lock(8'h01);

  // Algorithm
  refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_BWE))}, REFUSE_ALGORITHM, "BWE pair");
  refuse_case(apb_regs, 0, '{mats, pair_word(make_pair(ALG_MARCH_CM)),
                             pair_word(make_pair(ALG_BWE, BG_SOLID, 1'b1, 1'b1))},
              REFUSE_ALGORITHM, "BWE as the third pair");

  // Background
  refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MATS_PLUS, BG_CHECKER))}, REFUSE_BACKGROUND,
              "checkerboard pair");
  refuse_case(apb_regs, 0, '{mats, pair_word(make_pair(ALG_MARCH_SS, BG_INV_CHECKER))},
              REFUSE_BACKGROUND, "inverse checkerboard pair");
  refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MARCH_CM, BG_ROW_STRIPE, 1'b1))},
              REFUSE_BACKGROUND, "row stripe pair");
  refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MATS_PLUS, BG_COL_STRIPE, 1'b0, 1'b1))},
              REFUSE_BACKGROUND, "column stripe pair");
  refuse_case(apb_regs, 0, '{mats, pair_word(make_pair(ALG_MATS_PLUS, BG_INTRA, 1'b0, 1'b0, 0))},
              REFUSE_BACKGROUND, "intra-word 0 pair");

  // Diagnosis
  refuse_case(apb_regs, 0, '{mats}, REFUSE_DIAGNOSIS, "DIAG_STOP 1", 16'd1);
  refuse_case(apb_regs, 0, '{mats}, REFUSE_DIAGNOSIS, "DIAG_STOP 65535", 16'hFFFF);
  refuse_case(apb_regs, 0, '{mats}, REFUSE_DIAGNOSIS, "restart enable", 16'd0, 32'h1);
  refuse_case(apb_regs, 0, '{mats}, REFUSE_DIAGNOSIS, "repeat-read count 2", 16'd0, 32'(2 << 1));
  refuse_case(apb_regs, 0, '{mats}, REFUSE_DIAGNOSIS, "repeat-read count 4", 16'd0, 32'(4 << 1));

  // First cause in the order algorithm, background, diagnosis
  refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MATS_PLUS, BG_CHECKER)),
                             pair_word(make_pair(ALG_BWE))},
              REFUSE_ALGORITHM, "checkerboard, then BWE, with DIAG_STOP", 16'd3);
  refuse_case(apb_regs, 0, '{mats, pair_word(make_pair(ALG_MARCH_CM, BG_ROW_STRIPE))},
              REFUSE_BACKGROUND, "row stripe with repeat-read count 3", 16'd0, 32'(3 << 1));
  refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MATS_PLUS, BG_INTRA, 1'b0, 1'b0, 0))},
              REFUSE_BACKGROUND, "intra-word 0 with restart enable and DIAG_STOP", 16'd2, 32'h1);

  // Checked only up to PAIR_COUNT, and a repeat-read count of 1 is off
  apb_regs.write(ctrl_reg(0, CTRL_PAIR_BASE + 12'h4), pair_word(make_pair(ALG_BWE, BG_CHECKER)));
  session = one_transparent(0, local_index, '{make_pair(ALG_MATS_PLUS)});
  admit_case(apb_regs, session, "BWE behind PAIR_COUNT");
  admit_case(apb_regs, session, "repeat-read count 1", 32'(1 << 1));

  // A session that is not transparent runs the refused pairs as in 1.0
  session = one_collar(0, local_index, '{make_pair(ALG_BWE), make_pair(ALG_MATS_PLUS, BG_CHECKER)});
  run_and_check(apb_regs, session, 200000);
  apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
  tb_check(data[11:8] == ERR_NONE && data[23:21] == REFUSE_NONE,
           $sformatf("session that is not transparent: STATUS %h", data));
endtask
`TB_TEST(transp_refusals)

// ============================================================================
// Programs and the transparent rules
// ============================================================================

// Commit, then STATUS bits 20 and 19:17 against the rule the case breaks
task automatic commit_rule_case(reg_layer regs, int unsigned ctrl, word_list_t prog,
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
task automatic broken_case(word_list_t prog, sno_trule_e rule, string what);
  commit_rule_case(apb_regs, 0, prog, rule, what);
  refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_USER))}, REFUSE_ALGORITHM,
              {"user pair, ", what});
endtask

task automatic test_transp_programs();
  word_list_t  good [$];
  word_list_t  prog;
  session_cfg  session;
  logic [31:0] data;
  apb_regs.lock(8'h01);

  // One rule broken, or several with the first named
  broken_case('{march_word(DIR_EITHER, '{OP_W0, OP_R0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})},
              TRULE_FIRST, "T1, a read in element 0");
  broken_case('{march_word(DIR_EITHER, '{OP_W0, OP_R0}), march_word(DIR_UP, '{OP_W1})},
              TRULE_FIRST, "T1 ahead of T2, T4 and T6");
  broken_case('{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_W1, OP_R1}),
                march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})},
              TRULE_READ_FIRST, "T2, element 1 starts with a write");
  broken_case('{march_word(DIR_EITHER, '{OP_W0}), pause_word(6), march_word(DIR_UP, '{OP_R0, OP_W1}),
                march_word(DIR_DOWN, '{OP_W0, OP_R0})},
              TRULE_READ_FIRST, "T2 behind a pause");
  broken_case('{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}, 0, 1'b1),
                march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})},
              TRULE_INTERACT, "T3, interaction in element 1");
  broken_case('{march_word(DIR_EITHER, '{OP_W0}, 0, 1'b1), march_word(DIR_UP, '{OP_R0, OP_W1}),
                march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})},
              TRULE_INTERACT, "T3, interaction in element 0");
  broken_case('{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                march_word(DIR_DOWN, '{OP_R1})},
              TRULE_RESTORE, "T4, ends on 1 after w0");
  broken_case('{march_word(DIR_EITHER, '{OP_W1}), march_word(DIR_UP, '{OP_R1, OP_W0}), pause_word(3),
                march_word(DIR_DOWN, '{OP_R0, OP_R0}, 2)},
              TRULE_RESTORE, "T4, ends on 0 after w1");
  broken_case('{march_word(DIR_EITHER, '{OP_W0}), pause_word(8)},
              TRULE_READ_AFTER, "T5, a pause alone after element 0");
  broken_case('{march_word(DIR_EITHER, '{OP_W0, OP_W1})}, TRULE_READ_AFTER, "T5, element 0 alone");
  broken_case('{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                march_word(DIR_DOWN, '{OP_R1, OP_W0})},
              TRULE_LAST_READS, "T6, MATS+ without its last read");
  broken_case('{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                march_word(DIR_DOWN, '{OP_R1, OP_W0}), pause_word(2),
                march_word(DIR_EITHER, '{OP_R0, OP_W0}), pause_word(9)},
              TRULE_LAST_READS, "T6, a write in the last element ahead of a pause");

  // A program without a form does not matter when no pair names it
  session = one_transparent(0, 6, '{make_pair(ALG_MARCH_CM)});
  admit_case(apb_regs, session, "committed program without a form, no user pair");

  // Programs that are not committed
  prog = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
           march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})};
  write_program(apb_regs, 0, prog, prog.size());
  apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
  tb_check(data[13:12] == PROG_EMPTY && data[20:17] == 4'h0, $sformatf("EMPTY program: STATUS %h", data));
  refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_MATS_PLUS)), pair_word(make_pair(ALG_USER))},
              REFUSE_ALGORITHM, "user pair on an EMPTY program");
  prog = '{march_word(DIR_UP, '{OP_R0, OP_W1}), march_word(DIR_DOWN, '{OP_R1})};
  write_program(apb_regs, 0, prog, prog.size());
  apb_regs.write(ctrl_reg(0, CTRL_PROG_COMMIT), 32'h1);
  apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
  tb_check(data[13:12] == PROG_REJECTED && data[20:17] == 4'h0,
           $sformatf("REJECTED program: STATUS %h", data));
  refuse_case(apb_regs, 0, '{pair_word(make_pair(ALG_USER))}, REFUSE_ALGORITHM,
              "user pair on a REJECTED program");

  // Programs with a form, which must run
  good.push_back(mats_plus_listing());
  prog = '{march_word(DIR_EITHER, '{OP_W1}), pause_word(20),
           march_word(DIR_UP, '{OP_R1, OP_W0, OP_R0, OP_W1}, 1), march_word(DIR_DOWN, '{OP_R1, OP_W0}),
           march_word(DIR_UP, '{OP_R0, OP_W1}), march_word(DIR_EITHER, '{OP_R1}), pause_word(10)};
  good.push_back(prog);
  prog = '{march_word(DIR_EITHER, '{OP_W0, OP_W1}), march_word(DIR_UP, '{OP_R1, OP_W0}),
           march_word(DIR_DOWN, '{OP_R0, OP_W1, OP_R1, OP_W0}, 3), march_word(DIR_UP, '{OP_R0, OP_W1}),
           march_word(DIR_EITHER, '{OP_R1})};
  good.push_back(prog);
  foreach (good[i]) begin
    commit_rule_case(apb_regs, 0, good[i], TRULE_NONE, $sformatf("program %0d with a form", i));
    session              = one_transparent(0, 6, '{make_pair(ALG_USER)});
    session.user_program = good[i];
    admit_case(apb_regs, session, $sformatf("user pair on program %0d with a form", i));
    apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
    tb_check(data[13:12] == PROG_COMMITTED && data[20] && data[19:17] == 3'h0,
             $sformatf("program %0d after its run: STATUS %h", i, data));
  end

  // A write to PROG_LEN after the commit clears both fields
  apb_regs.write(ctrl_reg(0, CTRL_PROG_LEN), 32'(good[0].size()));
  apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
  tb_check(data[13:12] == PROG_EMPTY && data[20:17] == 4'h0,
           $sformatf("PROG_LEN written after the commit: STATUS %h", data));
endtask
`TB_TEST(transp_programs)

// ============================================================================
// Intra-word pairs that are zero on a narrow collar
// ============================================================================

// k = 4 is zero on 8 bits and not on 9, k = 5 is zero on 8 and 9 bits and
// not on 18. A skipped pair sets pair_na and the other pairs run.
task automatic test_transp_narrow();
  session_cfg  session;
  logic [31:0] data;
  int unsigned picks   [3];
  bit          skipped [3];
  bit          held    [3];
  content_t    saved   [3];
  apb_regs.lock(8'h04);
  picks   = '{0, 2, 8};
  skipped = '{1'b1, 1'b0, 1'b1};
  tb_check(CFG.collar[sb.gidx_of(2, 0)].width == 8 && CFG.collar[sb.gidx_of(2, 2)].width == 18 &&
           CFG.collar[sb.gidx_of(2, 8)].width == 9, "narrow collars of controller 2 are not 8, 18 and 9 bits");
  session             = new(2);
  session.mask        = 16'h0105;
  session.transparent = 1'b1;
  session.pairs       = '{intra_pair(ALG_MATS_PLUS, 4), intra_pair(ALG_MATS_PLUS, 5, 1'b1),
                          make_pair(ALG_MATS_PLUS)};
  foreach (picks[i]) begin
    saved[i] = take_content(sb.gidx_of(2, picks[i]));
    expected_held(apb_regs, sb.gidx_of(2, picks[i]), held[i]);
  end
  run_and_check(apb_regs, session, 600000);
  apb_regs.read(ctrl_reg(2, CTRL_STATUS), data);
  tb_check(data[11:8] == ERR_NONE && data[23:21] == REFUSE_NONE,
           $sformatf("zero flip masks: STATUS %h", data));
  foreach (picks[i]) begin
    check_transparent_pass(apb_regs, sb.gidx_of(2, picks[i]), skipped[i], held[i],
                           "zero flip masks");
    check_content(sb.gidx_of(2, picks[i]), saved[i], "zero flip masks");
  end
endtask
`TB_TEST(transp_narrow)

// ============================================================================
// Functional client that keeps requesting
// ============================================================================

// The client fills its collars, requests on every port in every cycle while
// the transparent run goes on, and then reads every word back
task automatic keep_run(session_cfg session, longint max_cycles, bit abort_in_test, string what);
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
             keep_reads, keep_writes);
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
    tb_check(keep_errors == 0, $sformatf("%s: collar %0d returned %0d words its client did not write",
                                         what, picks[i], keep_errors));
    keep_client(picks[i], KEEP_OFF);
  end
endtask

task automatic test_transp_client();
  session_cfg session;
  apb_regs.lock(8'h02);
  tb_check(CFG.collar[sb.gidx_of(1, 6)].port_type == PORT_2P &&
           CFG.collar[sb.gidx_of(1, 8)].port_type == PORT_SP &&
           CFG.collar[sb.gidx_of(1, 9)].port_type == PORT_DP, "collars 1.6, 1.8 and 1.9 are not 2P, SP and DP");
  session             = new(1);
  session.mask        = 16'h0340;
  session.transparent = 1'b1;
  session.pairs       = '{make_pair(ALG_MATS_PLUS), make_pair(ALG_MARCH_CM, BG_SOLID, 1'b1, 1'b1),
                          intra_pair(ALG_MARCH_SS, 2)};
  keep_run(session, 800000, 1'b0, "client on 2P, SP and DP");
endtask
`TB_TEST(transp_client)

task automatic test_transp_client_abort();
  session_cfg session;
  apb_regs.lock(8'h02);
  session = one_transparent(1, 9, '{make_pair(ALG_MARCH_CM)});
  keep_run(session, 200000, 1'b1, "client with an abort in the test pass");
  tb_check(sb.collars[sb.gidx_of(1, 9)].result.verdict == VERDICT_ABORTED,
           $sformatf("abort in the test pass: verdict %s", sb.collars[sb.gidx_of(1, 9)].result.verdict.name()));
endtask
`TB_TEST(transp_client_abort)

// ============================================================================
// PAUSE and RESUME
// ============================================================================

// Drops the quiesce acknowledge delay cycles after the cue count reaches its
// target, for PAUSE_HOLD cycles, then checks the run against the model and
// the content
task automatic pause_trial(session_cfg session, int unsigned gidx, cue_e cue,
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
    repeat (delay) @(posedge clk);
    @(negedge clk);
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

// The acknowledge falls d cycles after an origin read of the test pass,
// swept so that the stop lands at every phase of the address
task automatic test_transp_pause_origin();
  session_cfg  session;
  int unsigned gidx;
  int unsigned between;
  int unsigned trials;
  apb_regs.lock(8'h06);
  between = 0;
  trials  = 0;

  // MATS+ on a dual-port collar at RL 3: r, three idles, w per address
  gidx    = sb.gidx_of(1, 9);
  session = one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)});
  for (int d = 0; d < 7; d++) begin
    pause_trial(session, gidx, CUE_ORIGIN_READS, 11 + 7 * d, d,
                $sformatf("MATS+ RL 3, %0d cycles after an origin read", d));
    between += origin_between;
    trials++;
  end

  // Seven reads ahead of the write on a single-port collar at RL 3
  gidx                 = sb.gidx_of(2, 10);
  session              = one_transparent(2, 10, '{make_pair(ALG_USER)});
  session.user_program = '{march_word(DIR_EITHER, '{OP_W0}),
                           march_word(DIR_UP, '{OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_W1}),
                           march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})};
  for (int d = 0; d < 4; d++) begin
    pause_trial(session, gidx, CUE_ORIGIN_READS, 40 + 13 * d, 2 * d,
                $sformatf("long read run RL 3, %0d cycles after an origin read", 2 * d));
    between += origin_between;
    trials++;
  end
  $display("MEASURE: %0d of %0d pauses stopped issue between an origin read and its write", between,
           trials);
  tb_check(between > 0, "no PAUSE stopped issue between an origin read and its write");
endtask
`TB_TEST(transp_pause_origin)

// A PAUSE in a down element of the prediction pass and of the test pass
task automatic test_transp_pause_down();
  session_cfg  session;
  int unsigned gidx;
  int unsigned n;
  apb_regs.lock(8'h02);

  // MATS+ form: up, down, either. Prediction reads n, n and n, test pass 2n, 2n and n.
  gidx    = sb.gidx_of(1, 9);
  n       = int'(CFG.collar[gidx].depth);
  session = one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)});
  pause_trial(session, gidx, CUE_OPS, n + n / 2, 0, "MATS+, down element of the prediction pass");
  tb_check(origin_pause_test_ops == 0 && origin_pause_ops > n && origin_pause_ops < 2 * n,
           $sformatf("PAUSE after %0d operations, not in the down element of the prediction pass",
                     origin_pause_ops));
  pause_trial(session, gidx, CUE_TEST_OPS, 2 * n + n / 2, 0, "MATS+, down element of the test pass");
  tb_check(origin_pause_test_ops > 2 * n && origin_pause_test_ops < 4 * n,
           $sformatf("PAUSE after %0d test pass operations, not in its down element",
                     origin_pause_test_ops));

  // March C- on a single-port collar at RL 2, in its second down element
  gidx    = sb.gidx_of(1, 13);
  n       = int'(CFG.collar[gidx].depth);
  session = one_transparent(1, 13, '{make_pair(ALG_MARCH_CM)});
  pause_trial(session, gidx, CUE_TEST_OPS, 6 * n + n / 3, 0,
              "March C-, second down element of the test pass");
  tb_check(origin_pause_test_ops > 6 * n && origin_pause_test_ops < 8 * n,
           $sformatf("PAUSE after %0d test pass operations, not in the second down element",
                     origin_pause_test_ops));
endtask
`TB_TEST(transp_pause_down)

// ============================================================================
// Repair entry at grant
// ============================================================================

// Pins, repair writes and the RESULT of one transparent run of a collar
// whose table entry and update stage are set up by the caller
task automatic repair_trial(session_cfg session, int unsigned gidx, bit held, string what);
  logic [31:0]  words_before[4];
  logic [31:0]  words_after[4];
  logic [N-1:0] held_bits;
  sno_red_t     pins;
  bit           pins_moved;
  bit           running;
  content_t     saved;
  read_repair_words(gidx, words_before);
  saved = take_content(gidx);
  pins       = mem_req[gidx].red;
  pins_moved = 1'b0;
  running    = 1'b1;
  fork
    while (running) begin
      @(posedge clk);
      if (mem_req[gidx].red != pins) pins_moved = 1'b1;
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

task automatic test_transp_repair_grant();
  session_cfg         session;
  session_cfg         plain;
  sno_repair_t        entry;
  logic [31:0]        words[4];
  logic [CHAIN_W-1:0] stage;
  int unsigned        gidx;
  int unsigned        free_row;
  apb_regs.lock(8'h02);
  gidx     = sb.gidx_of(1, 13);
  free_row = 1;
  session  = one_transparent(1, 13, '{make_pair(ALG_MARCH_CM)});
  plain    = one_collar(1, 13, '{make_pair(ALG_MARCH_CM)});

  // After the power-up load the stage holds the entry with applied clear,
  // as the table does
  repair_trial(session, gidx, 1'b1, "entry without a fused repair");
  tb_check(repair_ready === 1'b1, "repair_ready_o low after a transparent result with held set");

  // Applied set in the stage over a table entry without it
  read_repair_words(gidx, words);
  entry                   = entry_from_words(words);
  stage                   = entry[CHAIN_W-1:0];
  update_flip[gidx]       = 1'b1;
  update_flip_value[gidx] = stage | (CHAIN_W'(1) << (CHAIN_W - 1));
  ->update_flip_change;
  wait_cycles(2);
  repair_trial(session, gidx, 1'b0, "stage with applied over a table entry without it");
  tb_check(repair_ready === 1'b0, "repair_ready_o high after a transparent result with held clear");
  update_flip[gidx] = 1'b0;
  ->update_flip_change;

  // A spare row over a stuck cell, written by a run that is not transparent
  sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA0, 21, 100));
  expect_bira = 1'b1;
  run_and_check(apb_regs, plain, 400000);
  expect_bira = 1'b0;
  read_repair_words(gidx, words);
  tb_check(words[0][13:12] == SPARE_USED && words[3][0],
           $sformatf("entry %h %h %h %h after the repair run, no spare row 0 applied", words[0],
                     words[1], words[2], words[3]));
  tb_check(repair_ready === 1'b1, "repair_ready_o low after the repair run");

  // The stage holds the entry, and the spare hides the stuck cell
  repair_trial(session, gidx, 1'b1, "stage holding the repair entry");

  // Applied upset before the run
  entry = entry_from_words(words);
  stage = entry[CHAIN_W-1:0];
  update_flip[gidx]       = 1'b1;
  update_flip_value[gidx] = stage ^ (CHAIN_W'(1) << (CHAIN_W - 1));
  ->update_flip_change;
  wait_cycles(2);
  repair_trial(session, gidx, 1'b0, "stage with applied upset");

  // Row address of a free spare upset, which enables nothing. The force is
  // applied while repair_ready_o is low, as the pins move with it.
  tb_check(int'(CFG.spare_rows) > free_row && entry.rows[free_row].state == SPARE_FREE,
           "spare row 1 is not free");
  tb_check(repair_ready === 1'b0, "repair_ready_o high before the second upset");
  update_flip_value[gidx] = stage ^ (CHAIN_W'(1) << (free_row * (ROW_W + 2) + 3));
  ->update_flip_change;
  wait_cycles(2);
  repair_trial(session, gidx, 1'b0, "free spare row address upset");

  // The next run that is not transparent writes the stage again
  update_flip[gidx] = 1'b0;
  ->update_flip_change;
  run_and_check(apb_regs, plain, 400000);
  tb_check(repair_ready === 1'b1, "repair_ready_o low after the run that rewrote the stage");
  repair_trial(session, gidx, 1'b1, "stage rewritten");
  sb.collars[gidx].mem.clear_faults();
endtask
`TB_TEST(transp_repair_grant)

`endif
