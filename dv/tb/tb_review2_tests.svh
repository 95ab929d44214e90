// ============================================================================
// tb_review2_tests.svh : held readback, final aborts and reload tests
// ============================================================================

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

initial trace_enable = 1'b0;

task automatic trace_collar(int unsigned ctrl, int unsigned local_index);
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
  trace_ack_q         = quiesce_ack[trace_gidx];
  trace_result        = -1;
  trace_writes        = 0;
  trace_early_writes  = 0;
  trace_late_ops      = 0;
  trace_pins_moved    = 1'b0;
  trace_pins          = mem_req[trace_gidx].red;
  trace_readback_seen = 1'b0;
  trace_enable        = 1'b1;
endtask

always @(posedge clk) begin
  sno_sb_down_t  down;
  sno_sb_up_t    up;
  sno_tbus_req_t bus_req;
  sno_tbus_rsp_t bus_rsp;
  bit            named;
  bit            open;
  bit            test_op;
  if (rst_n === 1'b1 && trace_enable) begin
    down    = dut.sb_down[trace_ctrl];
    up      = dut.sb_up[trace_ctrl];
    bus_req = dut.tbus_req[trace_ctrl];
    bus_rsp = dut.tbus_rsp[trace_ctrl];
    open    = trace_grant >= 0 && trace_result < 0;

    // Sideband
    if (down.valid && dut.sb_down_ready[trace_ctrl]) begin
      if (down.kind == SB_ABORT && trace_abort < 0) begin
        trace_abort        = cycle;
        trace_abort_reason = down.reason;
      end
      if (int'(down.collar) == trace_local) begin
        case (down.kind)
          SB_GRANT: if (trace_grant < 0) trace_grant = cycle;
          SB_ABORT_COLLAR: begin
            if (trace_abort_collar < 0) begin
              trace_abort_collar  = cycle;
              trace_collar_reason = down.reason;
            end
          end
          SB_PAUSE: if (trace_pause < 0) trace_pause = cycle;
          SB_RESUME: if (trace_abort_collar >= 0 && trace_resume_late < 0) trace_resume_late = cycle;
          default: ;
        endcase
      end
    end
    if (up.valid && dut.sb_up_ready[trace_ctrl] && up.kind == SB_RESULT &&
        int'(up.collar) == trace_local && trace_result < 0) begin
      trace_result = cycle;
    end

    // Test bus
    named = bus_req.own && int'(bus_req.collar) == trace_local;
    if (named && bus_rsp.own_gnt && trace_own_gnt < 0) trace_own_gnt = cycle;
    if (open && bus_req.repair_we && int'(bus_req.collar) == trace_local) begin
      trace_writes++;
      if (!(named && bus_rsp.own_gnt)) trace_early_writes++;
    end
    if (named && bus_rsp.own_gnt && trace_writes != 0) begin
      trace_readback      = bus_rsp.repair;
      trace_readback_seen = 1'b1;
    end

    // Acknowledge return after ABORT_COLLAR
    if (quiesce_ack[trace_gidx] === 1'b1 && trace_ack_q === 1'b0 && trace_abort_collar >= 0 &&
        trace_ack_back < 0) begin
      trace_ack_back = cycle;
    end
    trace_ack_q = quiesce_ack[trace_gidx];

    // Macro port. ABORT_COLLAR is taken the cycle after it is accepted and an
    // operation issued then reaches the macro one cycle later, so later
    // operations are counted from two cycles after acceptance.
    test_op = (mem_req[trace_gidx].a.en &&
               !(fn_req[trace_gidx].a.req && fn_rsp[trace_gidx].gnt_a)) ||
              (mem_req[trace_gidx].b.en &&
               !(fn_req[trace_gidx].b.req && fn_rsp[trace_gidx].gnt_b));
    if (test_op && trace_abort_collar >= 0 && cycle > trace_abort_collar + 2) begin
      trace_late_ops++;
      if (trace_late_op < 0) trace_late_op = cycle;
    end
    if (mem_req[trace_gidx].red != trace_pins) trace_pins_moved = 1'b1;
  end
end

function automatic string trace_string();
  return $sformatf("GRANT %0d own_gnt %0d PAUSE %0d ABORT %0d ABORT_COLLAR %0d acknowledge back %0d RESUME %0d RESULT %0d, %0d repair writes, first late operation %0d",
                   trace_grant, trace_own_gnt, trace_pause, trace_abort, trace_abort_collar,
                   trace_ack_back, trace_resume_late, trace_result, trace_writes, trace_late_op);
endfunction

// ============================================================================
// Shared checks
// ============================================================================

// Sideband result, RESULT register and table entry of an aborted collar
task automatic check_aborted(int unsigned gidx, logic [31:0] previous[4], sno_err_e error,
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

// ============================================================================
// RESULT held follows the update stage readback
// ============================================================================

task automatic test_held_readback();
  fuse_model    model;
  session_cfg   session;
  sno_repair_t  entry;
  sno_repair_t  forced;
  logic [N-1:0] held;
  logic [31:0]  data;
  int unsigned  gidx;
  int           spare;
  int unsigned  position;
  gidx = RECOVER_GIDX;
  plant_records(model);
  power_up_load(1'b0);
  check_chain_state(apb_regs, model, 1'b0, no_collars(), "clean load");

  // Row address bit 1 of the used spare, so it replaces the wrong row
  entry = model.table_entries[gidx];
  spare = -1;
  for (int s = 0; s < int'(CFG.spare_rows); s++) begin
    if (spare < 0 && entry.rows[s].state == SPARE_USED) spare = s;
  end
  tb_check(spare >= 0, $sformatf("collar %0d has no used spare row", gidx));
  if (spare < 0) return;
  position       = spare * (ROW_W + 2) + 1;
  forced         = entry;
  forced.applied = 1'b1;
  forced.rows[spare].row[1] = ~forced.rows[spare].row[1];

  // Stuck stage from the first cycle the collar is owned
  apb_regs.lock(8'h01);
  session = one_collar(0, gidx, '{make_pair(ALG_MATS_PLUS)});
  trace_collar(0, gidx);
  configure(apb_regs, session);
  sb.expect_session(session);
  sb.collars[gidx].stage_stuck = 1'b1;
  fork
    begin
      do @(negedge clk); while (owned[gidx] !== 1'b1);
      flip_update(model, gidx, position);
      sb.collars[gidx].pass_red = entry_pins(forced, CFG);
    end
  join_none
  apb_regs.write(hub(HUB_RUN_START), 32'h1);
  wait_done(apb_regs, 8'h01, 200000);
  check_results(apb_regs, session);
  check_fifo(apb_regs, 0);

  $display("INFO: stuck stage run: %s", trace_string());
  tb_check(trace_readback_seen && trace_readback == update_flip_value[gidx],
           $sformatf("test bus readback %h, stuck stage holds %h", trace_readback,
                     update_flip_value[gidx]));
  tb_check(pins_replace_row(mem_req[gidx].red, int'(forced.rows[spare].row)),
           $sformatf("pins %h do not show the stuck row address", mem_req[gidx].red));
  tb_check(sb.collars[gidx].result.verdict == VERDICT_PASS,
           $sformatf("stuck stage run verdict %s", sb.collars[gidx].result.verdict.name()));
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * gidx)), data);
  tb_check(!data[12], $sformatf("RESULT %h, held set over a stuck update stage", data));
  read_held(apb_regs, held);
  tb_check(!held[gidx], $sformatf("REPAIR_HELD %h, bit %0d set over a stuck update stage",
                                            held, gidx));
  for (int g = 0; g < N; g++) begin
    if (g != gidx) tb_check(held[g], $sformatf("REPAIR_HELD bit %0d cleared by a run of collar %0d", g,
                                               gidx));
  end
  tb_check(repair_ready === 1'b0, "repair_ready_o high over a stuck update stage");
  wait_cycles(20);
  tb_check(repair_ready === 1'b0, "repair_ready_o rose with the update stage still stuck");

  // Same run with the stage free
  release_updates();
  sb.collars[gidx].stage_stuck = 1'b0;
  trace_collar(0, gidx);
  run_and_check(apb_regs, session, 200000);
  $display("INFO: free stage run: %s", trace_string());
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * gidx)), data);
  tb_check(data[2:0] == VERDICT_PASS && data[12], $sformatf("RESULT %h after the run with the stage free",
                                                           data));
  read_held(apb_regs, held);
  tb_check(held == '1, $sformatf("REPAIR_HELD %h after the run with the stage free", held));
  tb_check(repair_ready === 1'b1, "repair_ready_o low after the run with the stage free");
  entry.applied = 1'b1;
  tb_check(pins_match(mem_req[gidx].red, entry_pins(entry, CFG)),
           $sformatf("pins %h after the run with the stage free, entry gives %h", mem_req[gidx].red,
                     entry_pins(entry, CFG)));
  trace_enable = 1'b0;
endtask

// ============================================================================
// ABORT between GRANT and own_gnt
// ============================================================================

// The stages keep their reset value after a failed load, so a repair write
// into the collar shows on its pins
task automatic test_abort_before_own();
  fuse_model   model;
  session_cfg  session;
  logic [31:0] previous[4];
  logic [N-1:0] held;
  int unsigned gidx;
  int unsigned windows;
  int unsigned late;
  int          offset;
  int          first;
  longint      rise;
  longint      issue;
  longint      lead;
  string       name;
  gidx = RECOVER_GIDX;
  plant_records(model);
  chain_fault(CHAIN_OUT_HIGH);
  power_up_load(1'b0);
  check_chain_state(apb_regs, model, 1'b1, no_collars(), "stuck output before the aborts");
  tb_check(!pins_replace_row(mem_req[gidx].red, RECOVER_ROW),
           "spare row applied although the chain load failed");
  apb_regs.lock(8'h01);
  session = one_collar(0, gidx, '{make_pair(ALG_MATS_PLUS)});

  // Latency from the RUN_ABORT write to ABORT on the sideband
  trace_collar(0, gidx);
  start_session(apb_regs, session);
  wait (quiesce_req[gidx] === 1'b1);
  rise = cycle;
  wait (trace_grant >= 0);
  wait_cycles(200);
  issue = cycle;
  apb_regs.write(hub(HUB_RUN_ABORT), 32'h1);
  wait_done(apb_regs, 8'h01, 20000, 50);
  lead = trace_abort - issue;
  $display("INFO: GRANT %0d cycles after the quiesce request, own_gnt %0d after GRANT, ABORT %0d after the write",
           trace_grant - rise, trace_own_gnt - trace_grant, lead);
  first = int'(trace_grant - rise - lead) - 3;
  if (first < 0) first = 0;
  power_up_load(1'b0);
  apb_regs.lock(8'h01);

  // Sweep the write across the grant
  windows = 0;
  late    = 0;
  for (offset = first; offset < first + 10 && late == 0; offset++) begin
    name = $sformatf("abort offset %0d", offset);
    read_repair_words(gidx, previous);
    trace_collar(0, gidx);
    start_session(apb_regs, session);
    wait (quiesce_req[gidx] === 1'b1);
    wait_cycles(offset);
    apb_regs.write(hub(HUB_RUN_ABORT), 32'h1);
    wait_done(apb_regs, 8'h01, 20000, 50);
    $display("INFO: %s: %s", name, trace_string());
    tb_check(trace_early_writes == 0, $sformatf("%s: %0d repair writes before own_gnt", name,
                                                trace_early_writes));
    if (trace_grant < 0) continue;
    check_aborted(gidx, previous, ERR_ABORTED, name);
    if (trace_abort > trace_grant && (trace_own_gnt < 0 || trace_own_gnt > trace_abort + 1)) begin
      windows++;
      tb_check(trace_writes == 0, $sformatf("%s: %0d repair writes after an ABORT taken before own_gnt",
                                            name, trace_writes));
      tb_check(!trace_pins_moved, $sformatf("%s: pins moved to %h, were %h", name,
                                            mem_req[gidx].red, trace_pins));
      tb_check(!sb.collars[gidx].result.held, $sformatf("%s: RESULT held set", name));
      read_held(apb_regs, held);
      tb_check(!held[gidx], $sformatf("%s: REPAIR_HELD %h", name, held));
    end else if (trace_own_gnt >= 0 && trace_own_gnt <= trace_abort) begin
      late++;
    end
  end
  $display("MEASURE: %0d aborts between GRANT and own_gnt", windows);
  tb_check(windows > 0, "no ABORT reached the controller between GRANT and own_gnt");
  chain_fault(CHAIN_INTACT);
endtask

// ============================================================================
// ABORT and ABORT_COLLAR are final
// ============================================================================

localparam int unsigned FINAL_LOCAL = 8;
localparam int unsigned FINAL_TIMEOUT = 200;

// Grant of collar 0.8 with its acknowledge dropped after 40 operations.
// The acknowledge returns back cycles later, or never when back is 0.
task automatic drop_in_run(session_cfg session, int unsigned back, output longint drop);
  int unsigned gidx;
  longint      limit;
  gidx = sb.gidx_of(0, FINAL_LOCAL);
  trace_collar(0, FINAL_LOCAL);
  watch_collar(0, FINAL_LOCAL);
  start_session(apb_regs, session);
  limit = cycle + 20000;
  while (sb.collars[gidx].ops_seen < 40 && cycle < limit) @(posedge clk);
  tb_check(sb.collars[gidx].ops_seen >= 40, "collar 0.8 not under test");
  @(negedge clk);
  client_drop_back[gidx] = back;
  client_drop_ack[gidx]  = 1'b1;
  drop = cycle;
endtask

task automatic test_abort_final();
  session_cfg  session;
  logic [31:0] previous[4];
  int unsigned gidx;
  int unsigned resumed;
  int unsigned returned;
  int unsigned orders[2];
  longint      drop;
  longint      target;
  bit          abort_first;
  sno_err_e    expected;
  string       name;
  gidx = sb.gidx_of(0, FINAL_LOCAL);
  apb_regs.lock(8'h01);
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'(FINAL_TIMEOUT));
  session = one_collar(0, FINAL_LOCAL, '{make_pair(ALG_MARCH_CM)});

  // Acknowledge back around the timeout, RESUME after ABORT_COLLAR
  resumed  = 0;
  returned = 0;
  for (int back = FINAL_TIMEOUT - 2; back < FINAL_TIMEOUT + 12; back++) begin
    name = $sformatf("acknowledge back after %0d", back);
    read_repair_words(gidx, previous);
    drop_in_run(session, back, drop);
    wait_done(apb_regs, 8'h01, 40000, 100);
    client_drop_ack[gidx]  = 1'b0;
    client_drop_back[gidx] = 0;
    $display("INFO: %s: %s", name, trace_string());
    if (trace_abort_collar < 0) begin
      tb_check(sb.collars[gidx].result.verdict == VERDICT_PASS,
               $sformatf("%s: no ABORT_COLLAR and verdict %s", name,
                         sb.collars[gidx].result.verdict.name()));
      continue;
    end
    check_aborted(gidx, previous, ERR_QUIESCE_TIMEOUT, name);
    tb_check(trace_late_ops == 0, $sformatf("%s: %0d test operations after ABORT_COLLAR", name,
                                            trace_late_ops));
    if (trace_ack_back > trace_abort_collar && trace_ack_back < trace_result) returned++;
    if (trace_resume_late >= 0) resumed++;
  end
  $display("MEASURE: %0d acknowledges back between ABORT_COLLAR and RESULT, %0d RESUME messages after ABORT_COLLAR",
           returned, resumed);
  tb_check(returned > 0, "no acknowledge returned between ABORT_COLLAR and the RESULT");

  // RUN_ABORT around the timeout, the first reason stands
  orders = '{0, 0};
  for (int offset = -20; offset < 8; offset += 2) begin
    name = $sformatf("RUN_ABORT at timeout %0d", offset);
    read_repair_words(gidx, previous);
    drop_in_run(session, 0, drop);
    target = drop + longint'(FINAL_TIMEOUT) + longint'(offset);
    while (cycle < target) @(posedge clk);
    apb_regs.write(hub(HUB_RUN_ABORT), 32'h1);
    wait_done(apb_regs, 8'h01, 40000, 100);
    client_drop_ack[gidx] = 1'b0;
    $display("INFO: %s: %s", name, trace_string());
    if (trace_abort < 0 && trace_abort_collar < 0) begin
      tb_fail($sformatf("%s: neither ABORT nor ABORT_COLLAR was sent", name));
      continue;
    end
    abort_first = trace_abort >= 0 && (trace_abort_collar < 0 || trace_abort < trace_abort_collar);
    expected    = abort_first ? trace_abort_reason : trace_collar_reason;
    check_aborted(gidx, previous, expected, name);
    tb_check(trace_late_ops == 0, $sformatf("%s: %0d test operations after ABORT_COLLAR", name,
                                            trace_late_ops));
    if (trace_abort >= 0 && trace_abort_collar >= 0 && trace_abort < trace_result &&
        trace_abort_collar < trace_result) begin
      orders[abort_first]++;
    end
  end
  $display("MEASURE: ABORT_COLLAR first %0d, ABORT first %0d", orders[0], orders[1]);
  tb_check(orders[0] > 0 && orders[1] > 0, "the sweep did not give both orders of ABORT and ABORT_COLLAR");
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
  trace_enable = 1'b0;
endtask

// ============================================================================
// Failed reload keeps REPAIR_HELD
// ============================================================================

task automatic test_reload_keeps_held();
  fuse_model    model;
  session_cfg   session;
  logic [N-1:0] held;
  logic [N-1:0] only_recovered;
  logic [31:0]  data;
  sno_repair_t  entry;
  int unsigned  gidx;
  gidx = RECOVER_GIDX;
  plant_records(model);
  chain_fault(CHAIN_OUT_LOW);
  power_up_load(1'b0);
  check_chain_state(apb_regs, model, 1'b1, no_collars(), "stuck output");

  // A test run restores one collar
  apb_regs.lock(8'h01);
  session = one_collar(0, gidx, '{make_pair(ALG_MATS_PLUS)});
  run_and_check(apb_regs, session, 200000);
  only_recovered       = '0;
  only_recovered[gidx] = 1'b1;
  read_held(apb_regs, held);
  tb_check(held == only_recovered, $sformatf("REPAIR_HELD %h after the test run", held));
  model.table_entries[gidx].status  = BIRA_REPAIRABLE;
  model.table_entries[gidx].applied = 1'b1;
  entry = model.table_entries[gidx];
  tb_check(pins_match(mem_req[gidx].red, entry_pins(entry, CFG)),
           $sformatf("collar %0d pins %h after the test run, entry gives %h", gidx, mem_req[gidx].red,
                     entry_pins(entry, CFG)));

  // Reload over the stuck output
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_CHAIN));
  watch_pins();
  fuse_command(FUSE_CMD_RELOAD, "reload over a stuck output");
  stop_watch();
  foreach (pin_moved[g]) tb_check(!pin_moved[g], $sformatf("collar %0d pins moved in a failed reload", g));
  read_held(apb_regs, held);
  tb_check(held == only_recovered, $sformatf("REPAIR_HELD %h after a failed reload, was %h", held,
                                             only_recovered));
  tb_check(repair_ready === 1'b0, "repair_ready_o high after a failed reload");
  apb_regs.read(hub(HUB_FUSE_STATUS), data);
  tb_check(data[3:0] == ERR_CHAIN && data[5:4] == 2'b10, $sformatf("FUSE_STATUS %h after a failed reload",
                                                                  data));
  apb_regs.read_check(hub(HUB_FUSE_CHAIN), 32'h200, "FUSE_CHAIN after a failed reload");
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_CHAIN], $sformatf("INT_STATUS %h, CHAIN clear after a failed reload", data));
  for (int g = 0; g < N; g++) begin
    for (int w = 0; w < 4; w++) begin
      sno_repair_t expected;
      expected = model.table_entries[g];
      if (g != gidx) expected.applied = 1'b0;
      apb_regs.read_check(hub(HUB_REPAIR_BASE + 12'(16 * g + 4 * w)), repair_word(expected, 2'(w)),
                          $sformatf("REPAIR[%0d] word %0d after a failed reload", g, w));
    end
  end

  // Reload with the chain repaired
  chain_fault(CHAIN_INTACT);
  reload_and_check(model, "reload after the stuck output");
  read_held(apb_regs, held);
  tb_check(held == '1, $sformatf("REPAIR_HELD %h after a passing reload", held));
  tb_check(repair_ready === 1'b1, "repair_ready_o low after a passing reload");
  for (int g = 0; g < N; g++) begin
    apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * g + 12)), data);
    tb_check(data[0], $sformatf("REPAIR[%0d] applied clear after a passing reload", g));
  end
endtask
