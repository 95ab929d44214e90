// ============================================================================
// tb_signature_edge_tests.svh : signature test aborts, FIFO and register edges
// ============================================================================

// ============================================================================
// Shared steps
// ============================================================================

class sig_edge_env extends sig_env;

  // Request and response of one register write, seen on the ring
  bit          ring_armed;
  longint      write_eop;
  longint      reply_sop;
  sno_status_e reply_status;

  // The write request for offset of node ctrl, with its eop on the node's
  // input link, and the node's response on its output link
  task watch_write(int unsigned ctrl, logic [11:0] offset);
    sno_flit_t    flit;
    sno_pkt_hdr_t header;
    int unsigned  in_index;
    int unsigned  out_index;
    bit           in_match;
    bit           out_match;
    in_index  = 0;
    out_index = 0;
    in_match  = 1'b0;
    out_match = 1'b0;
    forever begin
      @(posedge vif.clk);
      flit = vif.ring_hop[ctrl];
      if (flit.valid) begin
        if (flit.sop) begin
          header   = sno_pkt_hdr_t'(flit.data);
          in_index = 0;
          in_match = ring_armed && write_eop < 0 && header.ptype == PKT_WRITE &&
                     int'(header.node) == ctrl;
        end else begin
          in_index++;
        end
        if (in_index == 1 && flit.data[11:0] != offset) in_match = 1'b0;
        if (flit.eop && in_match) write_eop = vif.cycle;
      end
      flit = vif.ring_hop[ctrl+1];
      if (flit.valid) begin
        if (flit.sop) begin
          header    = sno_pkt_hdr_t'(flit.data);
          out_index = 0;
          out_match = write_eop >= 0 && reply_sop < 0 && header.ptype == PKT_RESP &&
                      int'(header.node) == ctrl;
          if (out_match) reply_sop = vif.cycle;
        end else begin
          out_index++;
        end
        if (out_index == 1 && out_match) reply_status = sno_status_e'(flit.data[3:0]);
      end
    end
  endtask

  function void arm_ring();
    write_eop    = -1;
    reply_sop    = -1;
    reply_status = ST_NOT_READY;
    ring_armed   = 1'b1;
  endfunction

  // Word 0 of a SIG_EXPECT entry written once, with the status from the ring.
  // The model takes the word only when the node executed it.
  task expect_word0(int unsigned ctrl, int unsigned local_index, logic [31:0] word,
                    output bit executed, output longint launched);
    sno_status_e status;
    logic [31:0] rdata;
    int unsigned gidx;
    gidx = sb.gidx_of(ctrl, local_index);
    arm_ring();
    launched = vif.cycle;
    apb_regs.port.access(1'b1, reg_layer::sig_expect_addr(ctrl, local_index, 0), word, status,
                         rdata);
    ring_armed = 1'b0;
    executed   = reply_status == ST_OK;
    tb_check(write_eop >= 0 && reply_sop > write_eop,
             $sformatf("SIG_EXPECT[%0d] word 0 write not seen on the ring (eop %0d, response %0d)",
                       local_index, write_eop, reply_sop));
    tb_check(reply_status inside {ST_OK, ST_BUSY},
             $sformatf("SIG_EXPECT[%0d] word 0 write answered %s", local_index, reply_status.name()));
    tb_check((status == ST_OK) == executed,
             $sformatf("SIG_EXPECT[%0d] word 0 write: APB %s, ring status %s", local_index,
                       status.name(), reply_status.name()));
    if (executed) sig_table[gidx][31:0] = word;
  endtask

  // Counters of the controller, without popping
  task read_counts(int unsigned ctrl, output logic [31:0] counts[4]);
    apb_regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), counts[0]);
    apb_regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), counts[1]);
    apb_regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), counts[2]);
    apb_regs.read(ctrl_reg(ctrl, CTRL_POP_COUNT), counts[3]);
  endtask

  // One pop against record index of the model
  task pop_against(int unsigned ctrl, int unsigned index, string what);
    logic [31:0] low;
    logic [31:0] high;
    logic [63:0] expected;
    apb_regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
    apb_regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
    expected = fail_words(sb.ctrl_fails[ctrl][index]);
    if ({high, low} !== expected) begin
      tb_fail($sformatf("%s: record %0d\n      seen     %s\n      expected %s", what, index,
                        fail_string({high, low}), fail_string(expected)));
    end
  endtask
endclass

// ============================================================================
// Watchdog and quiesce timeout inside a SIGNATURE pass
// ============================================================================

// Collar 2.5 compares its own content first. The entry of collar 2.11 is
// wrong, so a pass of 2.11 that reached its compare would leave a record and
// replace SIG_LAST, and the cut must do neither.
class sig_cut_env extends sig_edge_env;
  int unsigned first_gidx;
  int unsigned cut_gidx;
  int unsigned n;

  task prepare();
    apb_regs.lock(8'h04);
    first_gidx = sb.gidx_of(2, 5);
    cut_gidx   = sb.gidx_of(2, 11);
    n          = sb.collars[cut_gidx].geo.depth;
    sig_expect_write(apb_regs, 2, 5, table_signature(first_gidx, take_content(first_gidx)), 1'b1);
    sig_expect_write(apb_regs, 2, 11,
                     table_signature(cut_gidx, take_content(cut_gidx)) ^ (sig_t'(1) << 3), 1'b1);
  endtask

  task run_cut(session_cfg session, string what);
    configure_all('{session});
    sig_arm('{session});
    expect_sessions('{session});
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    mark_dones();
    apb_regs.write(hub(HUB_RUN_START), 32'h4);
  endtask

  // The pass of 2.11 ended without a compare, a record, a sweep or a change
  // of SIG_LAST, and its RESULT came without the wait of a sweep
  task check_cut(session_cfg session, sno_err_e reason, saved_words_t kept, string what);
    logic [31:0] data;
    longint      release_after;
    release_after = result_cycle[cut_gidx] - sig_abort_at[cut_gidx];
    $display("INFO: %s: %0d of %0d reads, last read %0d cycles after the abort, RESULT %0d cycles after it",
             what, sig_reads[cut_gidx], 2 * n, sig_last_op[cut_gidx] - sig_abort_at[cut_gidx],
             release_after);
    tb_check(sig_aborted[cut_gidx] && sig_compares[cut_gidx] == 0 && sig_reads[cut_gidx] > 0 &&
             sig_reads[cut_gidx] < 2 * n,
             $sformatf("%s: abort seen %0d, %0d of %0d reads, %0d compares", what,
                       sig_aborted[cut_gidx], sig_reads[cut_gidx], 2 * n, sig_compares[cut_gidx]));
    tb_check(sig_bus_writes[cut_gidx] == 0 && sig_ops[cut_gidx] == sig_reads[cut_gidx] &&
             sig_last_op[cut_gidx] <= sig_abort_at[cut_gidx] + ABORT_LAST_AFTER,
             $sformatf("%s: %0d writes and %0d operations besides the pass reads, last one %0d cycles after the abort",
                       what, sig_bus_writes[cut_gidx], sig_ops[cut_gidx] - sig_reads[cut_gidx],
                       sig_last_op[cut_gidx] - sig_abort_at[cut_gidx]));

    // The release bound of an aborted test pass, with a sweep of no address
    tb_check(release_after <= 6 + 16,
             $sformatf("%s: RESULT %0d cycles after the abort, a cut signature pass has no sweep to wait for",
                       what, release_after));
    tb_check(sb.collars[cut_gidx].result_seen &&
             sb.collars[cut_gidx].result.verdict == VERDICT_ABORTED &&
             sb.collars[cut_gidx].result.error == reason,
             $sformatf("%s: RESULT %s error %s, expected ABORTED with %s", what,
                       sb.collars[cut_gidx].result.verdict.name(),
                       sb.collars[cut_gidx].result.error.name(), reason.name()));
    check_aborted_word(2, 11, reason, sb.collars[cut_gidx].tp.held_expected, what);
    check_results(apb_regs, session);

    // No record, no mismatch registers, and SIG_LAST still from collar 2.5
    check_counts(2, 0, 0, 0, 0, what);
    check_fifo(apb_regs, 2);
    check_no_signature(2, what);
    tb_check(sig_last_valid[2] && sig_last_collar[2] == 5 && !sig_last_mismatch[2] &&
             sig_last_seen[2] == sig_table[first_gidx],
             $sformatf("%s: the model's last compared pass is not the match of collar 2.5", what));
    check_sig_last_regs(apb_regs, 2, what);
    compare_words(cut_gidx, kept, what);

    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[2] == 1'b0 && data[10] && data[18],
             $sformatf("%s: RUN_STATUS %h, expected controller 2 done with an error", what, data));
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(!data[INT_TRANSP_FAIL] && data[INT_RUN_ERROR] &&
             data[INT_WATCHDOG] == (reason == ERR_WATCHDOG),
             $sformatf("%s: INT_STATUS %h", what, data));
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
  endtask
endclass

class test_sig_cut_watchdog extends sig_cut_env;
  virtual task body();
    session_cfg   session;
    saved_words_t kept;
    longint       first_read;
    longint       expiry;
    prepare();
    session = transparent_session(2, '{5, 11}, '{signature_pair()});
    save_words(cut_gidx, kept);

    // Whole run, which fails 2.11 and places its pass after START
    sig_run('{session}, 1'b0, 20000, "whole run");
    sig_checks('{session}, "whole run");
    tb_check(sb.collars[cut_gidx].result.verdict == VERDICT_FAIL && sb.fail_total(2) == 1,
             $sformatf("whole run: collar 2.11 %s with %0d records, its entry is wrong",
                       sb.collars[cut_gidx].result.verdict.name(), sb.fail_total(2)));
    check_transp_fail(1'b1, "whole run");
    first_read = sig_last_op[cut_gidx] - longint'(2 * n - 1) - start_cycle[2];

    // Watchdog due half way through the pass of 2.11
    expiry = first_read + n;
    apb_regs.write(hub(HUB_WATCHDOG), 32'(expiry));
    run_cut(session, "watchdog");
    wait_dones(8'h04, 20000, "watchdog");
    apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
    wait_cycles(20);
    check_cut(session, ERR_WATCHDOG, kept, "watchdog");
  endtask
endclass

// The acknowledge of 2.11 falls half way through its pass and stays low.
// Collar 2.14 has no valid entry and still runs after the ABORT_COLLAR.
class test_sig_cut_quiesce extends sig_cut_env;
  virtual task body();
    session_cfg   session;
    saved_words_t kept;
    longint       after;
    longint       limit;
    prepare();
    sig_expect_write(apb_regs, 2, 14, '0, 1'b0);
    session = transparent_session(2, '{5, 11, 14}, '{signature_pair()});
    save_words(cut_gidx, kept);
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'd64);
    after = vif.cycle;
    run_cut(session, "quiesce timeout");
    limit = vif.cycle + 20000;
    wait ((sig_taken[cut_gidx] && sig_grant_at[cut_gidx] > after && sig_reads[cut_gidx] >= n) ||
          vif.cycle > limit);
    @(negedge vif.clk);
    client_drop_back[cut_gidx] = 0;
    client_drop_ack[cut_gidx]  = 1'b1;
    wait_dones(8'h04, 20000, "quiesce timeout");
    client_drop_ack[cut_gidx] = 1'b0;
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'(QUIESCE_TIMEOUT_RESET));
    wait_cycles(20);
    tb_check(sig_paused[cut_gidx] && sig_hold_from[cut_gidx] < sig_abort_at[cut_gidx],
             "quiesce timeout: no PAUSE before the ABORT_COLLAR");
    check_cut(session, ERR_QUIESCE_TIMEOUT, kept, "quiesce timeout");
    tb_check(sb.collars[sb.gidx_of(2, 14)].result_seen &&
             sb.collars[sb.gidx_of(2, 14)].result.verdict == VERDICT_PASS &&
             sb.collars[sb.gidx_of(2, 14)].result.pair_na,
             "quiesce timeout: collar 2.14 did not follow with PASS and pair_na");
  endtask
endclass

// ============================================================================
// Signature records that fill the FIFO
// ============================================================================

// Fourteen SIGNATURE pairs against wrong entries on two single-port collars
// and a dual-port one. Pairs 3 and 9 read port b, which the single-port
// collars lack. Records are popped while the FIFO still has room, so the
// overflow count does not depend on when the pops land.
class test_sig_fifo_fill extends sig_edge_env;
  virtual task body();
    session_cfg  session;
    pair_cfg_t   pairs [$];
    logic [31:0] counts [4];
    int unsigned locals [3];
    int unsigned expected_total;
    int unsigned total;
    int unsigned popped;
    int unsigned overflow;
    int unsigned gidx;
    longint      limit;
    apb_regs.lock(8'h04);
    locals = '{5, 6, 14};
    expected_total = 0;
    foreach (locals[i]) begin
      gidx = sb.gidx_of(2, locals[i]);
      sig_expect_write(apb_regs, 2, locals[i],
                       table_signature(gidx, take_content(gidx)) ^ sig_t'(locals[i]), 1'b1);
      expected_total += CFG.collar[gidx].port_type == PORT_DP ? 14 : 12;
    end
    for (int p = 0; p < 14; p++) pairs.push_back(signature_pair(p == 3 || p == 9));
    session = transparent_session(2, '{5, 6, 14}, pairs);

    // Three pops once sixteen records are due
    popped = 3;
    configure_all('{session});
    sig_arm('{session});
    expect_sessions('{session});
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    mark_dones();
    apb_regs.write(hub(HUB_RUN_START), 32'h4);

    // Poll the model at the falling edge instead of a wait on fail_total(),
    // because Verilator calls a function in a wait condition once, before the
    // wait, and then sees no new record. The falling edge also keeps the poll
    // clear of the monitor, which adds records at the rising edge.
    limit = vif.cycle + 40000;
    while (sb.fail_total(2) < 16 && vif.cycle <= limit) @(negedge vif.clk);
    tb_check(sb.fail_total(2) >= 16,
             $sformatf("%0d records due 40000 cycles after RUN_START", sb.fail_total(2)));
    $display("INFO: FIFO fill: %0d records due in cycle %0d", sb.fail_total(2), vif.cycle);
    wait_cycles(16);
    for (int i = 0; i < int'(popped); i++) pop_against(2, i, "pop during the run");
    tb_check(sb.fail_total(2) < FIFO_DEPTH,
             $sformatf("%0d records due when the pops ended, the FIFO may have filled first",
                       sb.fail_total(2)));
    wait_dones(8'h04, 40000, "FIFO fill");
    wait_cycles(20);

    // Counts at the end, then the records left
    total    = sb.fail_total(2);
    overflow = total - popped - FIFO_DEPTH;
    tb_check(total == expected_total,
             $sformatf("the model made %0d records, every pair that runs mismatches: %0d", total,
                       expected_total));
    read_counts(2, counts);
    $display("INFO: FIFO fill: FAIL_COUNT %0d FIFO_COUNT %0d OVERFLOW_COUNT %0d POP_COUNT %0d",
             counts[0], counts[1], counts[2], counts[3]);
    tb_check(counts[0] == total && counts[1] == FIFO_DEPTH && counts[2] == overflow &&
             counts[3] == popped,
             $sformatf("FAIL_COUNT %0d FIFO_COUNT %0d OVERFLOW_COUNT %0d POP_COUNT %0d, expected %0d %0d %0d %0d",
                       counts[0], counts[1], counts[2], counts[3], total, FIFO_DEPTH, overflow,
                       popped));
    tb_check(counts[1] + counts[3] + counts[2] == counts[0],
             $sformatf("FIFO %0d + pops %0d + overflow %0d != fails %0d", counts[1], counts[3],
                       counts[2], counts[0]));
    for (int i = 0; i < int'(FIFO_DEPTH); i++) pop_against(2, popped + i, "pop after DONE");
    apb_regs.read_check(ctrl_reg(2, CTRL_FIFO_POP), 32'h0, "pop of the empty FIFO");
    apb_regs.read_check(ctrl_reg(2, CTRL_FIFO_HIGH), 32'h0, "FIFO_HIGH after a pop of the empty FIFO");
    read_counts(2, counts);
    tb_check(counts[0] == total && counts[1] == 0 && counts[2] == overflow &&
             counts[3] == popped + FIFO_DEPTH,
             $sformatf("after the pops: FAIL_COUNT %0d FIFO_COUNT %0d OVERFLOW_COUNT %0d POP_COUNT %0d",
                       counts[0], counts[1], counts[2], counts[3]));

    check_results(apb_regs, session);
    check_signatures(apb_regs, 2);
    check_sig_last_regs(apb_regs, 2, "FIFO fill");
    check_sig_grants('{session}, "FIFO fill");
    foreach (locals[i]) begin
      gidx = sb.gidx_of(2, locals[i]);
      tb_check(sb.collars[gidx].result.verdict == VERDICT_FAIL,
               $sformatf("collar 2.%0d: verdict %s with every entry wrong", locals[i],
                         sb.collars[gidx].result.verdict.name()));
    end
    check_transp_fail(1'b1, "FIFO fill");
  endtask
endclass

// ============================================================================
// SIG_EXPECT writes at the START and DONE boundaries
// ============================================================================

// Word 0 of entry 2.5 is written across the boundary, from a wrong value to
// the table's own. The ring shows when the request reached node 2 (eop) and
// when it answered, which brackets the cycle the registers took it.
class sig_boundary_env extends sig_edge_env;
  int unsigned gidx;
  sig_t        right;
  sig_t        wrong;
  session_cfg  session;
  int          early_max;
  int          late_min;
  int unsigned early_count;
  int unsigned late_count;

  task prepare();
    apb_regs.lock(8'h04);
    gidx  = sb.gidx_of(2, 5);
    right = table_signature(gidx, take_content(gidx));
    wrong = right ^ sig_t'(32'h0000_0100);
    sig_expect_write(apb_regs, 2, 5, wrong, 1'b1);
    session        = one_transparent(2, 5, '{signature_pair()});
    early_max   = -1000000;
    late_min    = 1000000;
    early_count = 0;
    late_count  = 0;
    fork
      watch_write(2, CTRL_SIG_EXPECT_BASE + 12'(SIG_EXPECT_STRIDE * 5));
    join_none
  endtask

  task restore_wrong();
    bit     executed;
    longint launched;
    if (sig_table[gidx][31:0] == wrong[31:0]) return;
    expect_word0(2, 5, wrong[31:0], executed, launched);
    tb_check(executed, "entry 2.5 not put back while the controller is idle");
  endtask

  // Outcomes by the eop of the request relative to the boundary. Every
  // early outcome must come at a smaller offset than every late one.
  function void note(int offset, bit early);
    if (early) begin
      early_count++;
      if (offset > early_max) early_max = offset;
    end else begin
      late_count++;
      if (offset < late_min) late_min = offset;
    end
  endfunction

  task arm_run();
    configure_all('{session});
    sig_arm('{session});
    expect_sessions('{session});
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    mark_dones();
  endtask

  task session_checks(string what);
    check_results(apb_regs, session);
    check_fifo(apb_regs, 2);
    check_sig_last_regs(apb_regs, 2, what);
    check_sig_grants('{session}, what);
    sig_expect_check(apb_regs, 2, 5, what);
  endtask
endclass

// START comes from the period timer, so the write can be launched from APB
// at any cycle around it
class test_sig_expect_start extends sig_boundary_env;
  virtual task body();
    longint base;
    longint start_after;
    longint latency;
    longint launched;
    bit     executed;
    string  what;
    prepare();
    apb_regs.write(hub(HUB_PERIOD_MASK), 32'h4);

    // Latency of the write to node 2, and of the timer to START
    expect_word0(2, 5, wrong[31:0], executed, launched);
    tb_check(executed, "SIG_EXPECT write refused while the controller is idle");
    latency = write_eop - launched;
    arm_run();
    apb_regs.write(hub(HUB_PERIOD), 32'h1);
    base = vif.cycle;
    wait_dones(8'h04, 4000, "period run without a write");
    apb_regs.write(hub(HUB_PERIOD), 32'h0);
    start_after = start_cycle[2] - base;
    session_checks("period run without a write");
    check_transp_fail(1'b1, "period run without a write");
    $display("INFO: write reaches node 2 %0d cycles after launch, START %0d cycles after the PERIOD write",
             latency, start_after);

    for (int offset = -5; offset <= 6; offset++) begin
      what = $sformatf("write aimed %0d cycles from START", offset);
      restore_wrong();
      arm_run();
      apb_regs.write(hub(HUB_PERIOD), 32'h1);
      base = vif.cycle;
      while (vif.cycle < base + start_after - latency + offset) @(posedge vif.clk);
      expect_word0(2, 5, right[31:0], executed, launched);
      apb_regs.write(hub(HUB_PERIOD), 32'h0);
      tb_check(!sig_taken[gidx] || sig_compares[gidx] == 0,
               $sformatf("%s: the pass was compared before the write was answered", what));
      wait_dones(8'h04, 4000, what);
      $display("INFO: %s: request eop at START %0d, response at %0d, %s", what,
               write_eop - start_cycle[2], reply_sop - start_cycle[2],
               executed ? "executed" : "BUSY");
      note(int'(write_eop - start_cycle[2]), executed);

      // The registers take the write no earlier than its eop and before its
      // response. Taken at START + 1 or later is BUSY, by START executed.
      if (write_eop >= start_cycle[2] + 1) begin
        tb_check(!executed, $sformatf("%s: reached node 2 after START was taken and executed", what));
      end
      if (reply_sop <= start_cycle[2]) begin
        tb_check(executed, $sformatf("%s: answered before START was taken and refused BUSY", what));
      end

      // The session used the entry exactly when the write was executed
      session_checks(what);
      tb_check(sb.collars[gidx].result.verdict == (executed ? VERDICT_PASS : VERDICT_FAIL),
               $sformatf("%s: verdict %s after a write %s", what,
                         sb.collars[gidx].result.verdict.name(), executed ? "executed" : "refused"));
      check_transp_fail(!executed, what);
    end
    $display("MEASURE: START side: %0d writes executed (eop up to START %0d), %0d BUSY (eop from START %0d)",
             early_count, early_max, late_count, late_min);
    tb_check(early_count > 0 && late_count > 0 && early_max < late_min,
             $sformatf("START side: %0d executed up to %0d, %0d BUSY from %0d", early_count,
                       early_max, late_count, late_min));
  endtask
endclass

// DONE of a run from RUN_START, with the write aimed across it
class test_sig_expect_done extends sig_boundary_env;
  virtual task body();
    longint base;
    longint done_after;
    longint latency;
    longint launched;
    bit     executed;
    string  what;
    prepare();
    expect_word0(2, 5, wrong[31:0], executed, launched);
    tb_check(executed, "SIG_EXPECT write refused while the controller is idle");
    latency = write_eop - launched;
    arm_run();
    apb_regs.write(hub(HUB_RUN_START), 32'h4);
    base = vif.cycle;
    wait_dones(8'h04, 4000, "run without a write");
    done_after = done_cycle[2] - base;
    session_checks("run without a write");
    check_transp_fail(1'b1, "run without a write");
    $display("INFO: write reaches node 2 %0d cycles after launch, DONE %0d cycles after RUN_START",
             latency, done_after);

    for (int offset = -6; offset <= 4; offset++) begin
      what = $sformatf("write aimed %0d cycles from DONE", offset);
      restore_wrong();
      arm_run();
      apb_regs.write(hub(HUB_RUN_START), 32'h4);
      base = vif.cycle;
      while (vif.cycle < base + done_after - latency + offset) @(posedge vif.clk);
      expect_word0(2, 5, right[31:0], executed, launched);
      wait_dones(8'h04, 4000, what);
      $display("INFO: %s: request eop at DONE %0d, response at %0d, %s", what,
               write_eop - done_cycle[2], reply_sop - done_cycle[2], executed ? "executed" : "BUSY");
      note(int'(write_eop - done_cycle[2]), !executed);

      // Taken in the cycle before DONE or later is executed, earlier BUSY
      if (write_eop >= done_cycle[2] - 1) begin
        tb_check(executed, $sformatf("%s: reached node 2 with DONE due and refused BUSY", what));
      end
      if (reply_sop <= done_cycle[2] - 2) begin
        tb_check(!executed, $sformatf("%s: answered while the controller ran and executed", what));
      end

      // The session compared the entry of its START, whatever the write did
      session_checks(what);
      tb_check(sb.collars[gidx].result.verdict == VERDICT_FAIL,
               $sformatf("%s: verdict %s, the session ran with the wrong entry", what,
                         sb.collars[gidx].result.verdict.name()));
      check_transp_fail(1'b1, what);
    end
    $display("MEASURE: DONE side: %0d BUSY (eop up to DONE %0d), %0d executed (eop from DONE %0d)",
             early_count, early_max, late_count, late_min);
    tb_check(early_count > 0 && late_count > 0 && early_max < late_min,
             $sformatf("DONE side: %0d BUSY up to %0d, %0d executed from %0d", early_count,
                       early_max, late_count, late_min));
  endtask
endclass

// ============================================================================
// ROM RESULT at the hub
// ============================================================================

// A readback over a broken chain clears every held bit. ROM results that
// fail, pass and abort then leave the ROM entries and held bits as they
// were, while a RAM result with readback sets its own bit, and the next
// good readback sets them all.
class test_rom_result_hub extends tb_env;
  fuse_model    model;
  logic [N-1:0] held_expected;
  table_words_t kept [N];

  task check_hub(string what);
    logic [N-1:0] held;
    table_words_t words;
    read_held(apb_regs, held);
    tb_check(held === held_expected, $sformatf("%s: REPAIR_HELD %h, expected %h", what, held,
                                               held_expected));
    tb_check(vif.repair_ready === (held_expected === '1),
             $sformatf("%s: repair_ready_o %b", what, vif.repair_ready));
    for (int g = 0; g < N; g++) begin
      if (!sb.collars[g].rom) continue;
      read_entry(apb_regs, g, words);
      for (int w = 0; w < 4; w++) begin
        tb_check(words[w] === kept[g][w],
                 $sformatf("%s: ROM collar %0d REPAIR word %0d is %h, was %h", what, g, w, words[w],
                           kept[g][w]));
        if (w < 3) begin
          tb_check(words[w] === repair_word(model.table_entries[g], 2'(w)),
                   $sformatf("%s: ROM collar %0d REPAIR word %0d is %h, the fuse model gives %h", what,
                             g, w, words[w], repair_word(model.table_entries[g], 2'(w))));
        end
      end
      tb_check(words[3][2:1] == BIRA_NONE,
               $sformatf("%s: ROM collar %0d entry status %0d", what, g, words[3][2:1]));
    end
  endtask

  // RESULT register of a ROM collar against the sideband and the model
  task check_rom_word(collar_track track, sno_verdict_e verdict, sno_err_e error, string what);
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] word;
    tb_check(track.result_seen && track.result.verdict == verdict && track.result.error == error,
             $sformatf("%s: ROM RESULT %s error %s, expected %s error %s", what,
                       track.result.verdict.name(), track.result.error.name(), verdict.name(),
                       error.name()));
    if (verdict != VERDICT_ABORTED) begin
      tb_check(track.rom_compared && sb.rom_verdict_expected(track) == verdict,
               $sformatf("%s: the model gives %s", what, sb.rom_verdict_expected(track).name()));
    end
    expected       = '0;
    expected[2:0]  = verdict;
    expected[8:5]  = error;
    expected[13]   = track.session.transparent;
    apb_regs.read(ctrl_reg(track.ctrl, CTRL_RESULT_BASE + 12'(4 * track.local_index)), data);
    tb_check(data[14:0] == expected[14:0],
             $sformatf("%s: ROM RESULT register %h, expected %h", what, data, expected));
    for (int w = 0; w < 4; w++) begin
      apb_regs.read(ctrl_reg(track.ctrl, CTRL_ALLOC_BASE + 12'(16 * track.local_index + 4 * w)), word);
      tb_check(word == repair_word(track.granted_entry, 2'(w)),
               $sformatf("%s: ALLOC word %0d is %h, the granted entry gives %h", what, w, word,
                         repair_word(track.granted_entry, 2'(w))));
    end
  endtask

  virtual task body();
    logic [31:0] image [];
    session_cfg  rom_session;
    session_cfg  ram_session;
    collar_track first;
    collar_track deep;
    collar_track ram;
    string       error;
    first = sb.collars[rom_collar(0)];
    deep  = sb.collars[rom_collar(1)];
    ram   = null;
    for (int g = N - 1; g >= 0; g--) begin
      if (!sb.collars[g].rom && sb.collars[g].ctrl != first.ctrl &&
          (ram == null || sb.collars[g].geo.depth < ram.geo.depth)) ram = sb.collars[g];
    end
    if (ram == null || deep.ctrl != first.ctrl) begin
      tb_fail("the build lacks two ROM collars on one controller and a RAM collar on another");
      return;
    end

    // Blank OTP, a clean load, then a readback over a broken link
    model = new(CFG);
    otp_clear();
    otp_image(image);
    model.load(image);
    power_up_load(1'b0);
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "load");
    for (int g = 0; g < N; g++) read_entry(apb_regs, g, kept[g]);
    held_expected = '1;
    check_hub("load");
    chain_fault(CHAIN_LINK_BROKEN);
    fuse_command(FUSE_CMD_READBACK, "readback over a broken link");
    chain_fault(CHAIN_INTACT);
    check_chain_state(apb_regs, model, 1'b1, no_collars(), "readback over a broken link");
    held_expected = '0;
    check_hub("readback over a broken link");
    apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
    apb_regs.lock(8'(1 << first.ctrl | 1 << ram.ctrl));

    // ROM FAIL beside a RAM PASS
    first.mem.flip_cell(2, 5);
    rom_session = one_collar(first.ctrl, first.local_index, '{make_pair(ALG_MATS_PLUS)});
    ram_session = one_collar(ram.ctrl, ram.local_index, '{make_pair(ALG_MATS_PLUS)});
    run_sessions(apb_regs, '{rom_session, ram_session}, 200000);
    check_rom_word(first, VERDICT_FAIL, ERR_NONE, "ROM FAIL");
    check_fifo(apb_regs, first.ctrl);
    check_results(apb_regs, ram_session);
    check_fifo(apb_regs, ram.ctrl);
    tb_check(ram.result.readback && ram.result.held,
             $sformatf("RAM collar %0d: readback %b held %b after a clean grant", ram.gidx,
                       ram.result.readback, ram.result.held));
    held_expected[ram.gidx] = 1'b1;
    model.table_entries[ram.gidx] = ram.table_entry;
    check_hub("ROM FAIL beside a RAM PASS");

    // ROM PASS in a transparent session
    tb_check(first.mem.load_image(error), error);
    rom_session = transparent_session(first.ctrl, '{first.local_index}, '{make_pair(ALG_MATS_PLUS)});
    run_sessions(apb_regs, '{rom_session}, 200000);
    check_rom_word(first, VERDICT_PASS, ERR_NONE, "transparent ROM PASS");
    check_fifo(apb_regs, first.ctrl);
    check_hub("transparent ROM PASS");

    // ROM ABORTED half way through its pass
    rom_session = one_collar(deep.ctrl, deep.local_index, '{make_pair(ALG_MATS_PLUS)});
    start_session(apb_regs, rom_session);
    rom_wait_reads(deep.gidx, deep.geo.depth, "ROM abort");
    apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << deep.ctrl));
    wait_done(apb_regs, 8'(1 << deep.ctrl), 100000, 200);
    check_rom_word(deep, VERDICT_ABORTED, ERR_ABORTED, "ROM abort");
    tb_check(!deep.rom_compared, "ROM abort: the model compared the cut pass");
    check_fifo(apb_regs, deep.ctrl);
    check_hub("ROM abort");

    // A good readback sets every held bit, the ROM bits too
    fuse_command(FUSE_CMD_READBACK, "readback");
    check_chain_state(apb_regs, model, 1'b0, no_collars(), "readback", 1'b1);
    held_expected = '1;
    check_hub("readback");
    run_and_check(apb_regs, one_collar(first.ctrl, first.local_index, '{make_pair(ALG_MATS_PLUS)}),
                  200000);
    check_hub("ROM PASS after the readback");
  endtask
endclass
