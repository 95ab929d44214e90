// ============================================================================
// tb_gate_tests.svh : port-level monitor and the gate-level session
// ============================================================================

`ifdef SNO_TB_PORTS_ONLY

// ============================================================================
// Port monitor
// ============================================================================

// The hub raises a quiesce request only for an admitted collar and sends
// its GRANT after the acknowledge, with the table entry read before
// RUN_START. The request falls in the cycle after the RESULT, whose fields
// are read back over the registers once the run is done.
sno_repair_t  port_entry      [N];
bit           port_granted    [N];
bit           port_result_due [N];
logic [N-1:0] quiesce_req_q;
logic [N-1:0] quiesce_ack_q;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    if (sb != null) sb.reset();
    foreach (port_granted[g]) begin
      port_granted[g]    = 1'b0;
      port_result_due[g] = 1'b0;
    end
    quiesce_req_q = '0;
    quiesce_ack_q = '0;
  end else if (sb != null) begin
    sb.cycle = cycle;
    for (int g = 0; g < N; g++) begin
      if (quiesce_req[g] && !quiesce_req_q[g] && !sb.collars[g].expected) begin
        tb_fail($sformatf("collar %0d.%0d: quiesce request outside its session", g / PER_CTRL,
                          g % PER_CTRL));
      end
      if (quiesce_req[g] && quiesce_ack[g] && !quiesce_ack_q[g] && !port_granted[g] &&
          sb.collars[g].expected) begin
        tb_check(busy === 1'b1, $sformatf("collar %0d.%0d: busy_o low at the grant", g / PER_CTRL,
                                          g % PER_CTRL));
        port_granted[g] = 1'b1;
        grant_cycle[g]  = cycle;
        grants++;
        sb.on_grant(g / PER_CTRL, g % PER_CTRL, port_entry[g]);
      end
      if (!quiesce_req[g] && port_granted[g]) begin
        port_granted[g]    = 1'b0;
        port_result_due[g] = 1'b1;
        result_cycle[g]    = cycle;
        results++;
      end
    end
    quiesce_req_q = quiesce_req;
    quiesce_ack_q = quiesce_ack;
  end
end

function automatic sno_repair_t port_words_entry(logic [31:0] words[4]);
  sno_repair_t entry;
  entry = '0;
  for (int s = 0; s < MAX_SPARE_ROWS; s++) begin
    entry.rows[s].row   = words[s/2][16*(s%2)+:12];
    entry.rows[s].state = sno_spare_e'(words[s/2][16*(s%2)+12+:2]);
  end
  for (int s = 0; s < MAX_SPARE_COLS; s++) begin
    entry.cols[s].io    = words[2][16*s+:8];
    entry.cols[s].state = sno_spare_e'(words[2][16*s+8+:2]);
  end
  entry.applied = words[3][0];
  entry.status  = sno_bira_e'(words[3][2:1]);
  return entry;
endfunction

// Table entries of the collars about to run, which their GRANTs will carry
task automatic port_grant_entries(reg_layer regs, logic [7:0] mask);
  logic [31:0] words[4];
  for (int c = 0; c < NUM_CTRL; c++) begin
    if (!mask[c]) continue;
    for (int k = 0; k < PER_CTRL; k++) begin
      for (int w = 0; w < 4; w++) regs.read(hub(HUB_REPAIR_BASE + 12'(16 * (c * PER_CTRL + k) + 4 * w)), words[w]);
      port_entry[c*PER_CTRL+k] = port_words_entry(words);
    end
  end
endtask

// RESULT register and ALLOC entry of every collar released since the start
task automatic port_results(reg_layer regs, logic [7:0] mask);
  logic [31:0] data;
  logic [31:0] words[4];
  sno_result_t result;
  int unsigned gidx;
  for (int c = 0; c < NUM_CTRL; c++) begin
    if (!mask[c]) continue;
    for (int k = 0; k < PER_CTRL; k++) begin
      gidx = c * PER_CTRL + k;
      if (!port_result_due[gidx]) continue;
      port_result_due[gidx] = 1'b0;
      regs.read(ctrl_reg(c, CTRL_RESULT_BASE + 12'(4 * k)), data);
      for (int w = 0; w < 4; w++) regs.read(ctrl_reg(c, CTRL_ALLOC_BASE + 12'(16 * k + 4 * w)), words[w]);
      result             = '0;
      result.verdict     = sno_verdict_e'(data[2:0]);
      result.bira        = sno_bira_e'(data[4:3]);
      result.error       = sno_err_e'(data[8:5]);
      result.pair_na     = data[9];
      result.interact_na = data[10];
      result.diagnostic  = data[11];
      result.held        = data[12];
      result.repair      = port_words_entry(words);
      sb.on_result(c, k, result);
    end
  end
endtask

// Called from the macro port at the first test operation of a grant. The
// pins show the enabled spares only, so the rest is taken from the grant.
function automatic void port_repair_write(int unsigned gidx, sno_red_t red);
  collar_track track;
  sno_repair_t seen;
  track = sb.collars[gidx];
  if (!track.granted || track.repair_writes != 0) return;
  seen         = track.granted_entry;
  seen.applied = 1'b1;
  for (int s = 0; s < int'(CFG.spare_rows); s++) begin
    if (red.row_en[s]) begin
      seen.rows[s].state = SPARE_USED;
      seen.rows[s].row   = red.row_addr[s];
    end else if (seen.rows[s].state == SPARE_USED) begin
      seen.rows[s].state = SPARE_FREE;
    end
  end
  for (int s = 0; s < int'(CFG.spare_cols); s++) begin
    if (red.col_en[s]) begin
      seen.cols[s].state = SPARE_USED;
      seen.cols[s].io    = red.col_io[s];
    end else if (seen.cols[s].state == SPARE_USED) begin
      seen.cols[s].state = SPARE_FREE;
    end
  end
  sb.on_repair_write(gidx, seen);
endfunction

`endif

// ============================================================================
// Outputs from X
// ============================================================================

task automatic port_check_outputs(string when);
  tb_check(!$isunknown(jtag.tdo), {"tdo_o unknown ", when});
  tb_check(!$isunknown(jtag.tdo_en), {"tdo_en_o unknown ", when});
  tb_check(!$isunknown(apb.rsp), {"apb_rsp_o unknown ", when});
  tb_check(!$isunknown(otp_req), {"otp_req_o unknown ", when});
  tb_check(!$isunknown(irq), {"irq_o unknown ", when});
  tb_check(!$isunknown(busy), {"busy_o unknown ", when});
  tb_check(!$isunknown(error), {"error_o unknown ", when});
  tb_check(!$isunknown(repair_ready), {"repair_ready_o unknown ", when});
  for (int g = 0; g < N; g++) begin
    tb_check(!$isunknown(fn_rsp[g]), $sformatf("fn_rsp_o[%0d] unknown %s", g, when));
    tb_check(!$isunknown(quiesce_req[g]), $sformatf("quiesce_req_o[%0d] unknown %s", g, when));
    tb_check(!$isunknown(mem_req[g]), $sformatf("mem_req_o[%0d] unknown %s", g, when));
  end
endtask

localparam int unsigned PORT_SETTLE_CYCLES = 8;

`ifdef SNO_TB_PORTS_ONLY

initial begin
  int unsigned errors_before;
  @(negedge rst_n);
  @(posedge rst_n);
  repeat (PORT_SETTLE_CYCLES) @(posedge clk);
  errors_before = tb_errors;
  port_check_outputs("after reset");
  if (tb_errors == errors_before) begin
    $display("INFO: every output known %0d cycles after reset", PORT_SETTLE_CYCLES);
  end
end

// ============================================================================
// Tests without inner nets
// ============================================================================

// Every other test reads or forces nets inside the design, or relies on the
// sideband counts, so it is refused here
initial begin
  @(tests_start);
  if (!(test_name inside {"jtag_mats", "apb_mats", "gate_session"})) begin
    tb_fail($sformatf("test %s is refused in ports-only mode, which has no view inside the design",
                      test_name));
    finish_test();
  end
end

`endif

function automatic logic [31:0] port_config_word();
  return {16'h0, CFG.ring_stages, CFG.spare_cols, CFG.spare_rows, CFG.collars_per_ctrl, CFG.num_ctrl};
endfunction

// One controller's collars in order, each released before the next is granted
task automatic port_check_order(session_cfg session);
  int unsigned previous;
  bit          seen;
  seen = 1'b0;
  for (int k = 0; k < PER_CTRL; k++) begin
    int unsigned gidx;
    if (!session.mask[k]) continue;
    gidx = session.ctrl * PER_CTRL + k;
    if (seen) begin
      tb_check(grant_cycle[gidx] > result_cycle[previous],
               $sformatf("collar %0d granted at cycle %0d, before collar %0d was released at %0d",
                         gidx, grant_cycle[gidx], previous, result_cycle[previous]));
    end
    previous = gidx;
    seen     = 1'b1;
  end
endtask

// A short session on every collar of controller 0: MATS+ started over JTAG
// and March C- over APB, each with one more stuck-at cell per collar
task automatic test_gate_session();
  session_cfg  session;
  logic [31:0] idcode;
  logic [15:0] every;
  int unsigned rows;

  jtag_port.read_idcode(idcode);
  tb_check(idcode == IDCODE_VALUE, $sformatf("IDCODE %h", idcode));
  jtag_regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID over JTAG");
  apb_regs.read_check(hub(HUB_ID), HUB_ID_VALUE, "ID over APB");
  apb_regs.read_check(hub(HUB_CONFIG), port_config_word(), "CONFIG of the build");
  every = 16'((1 << PER_CTRL) - 1);

  // MATS+ over JTAG
  for (int k = 0; k < PER_CTRL; k++) begin
    rows = sb.collars[k].geo.rows;
    sb.collars[k].mem.add_fault(fault_at(k % 2 == 1 ? FAULT_SA1 : FAULT_SA0, rows / 3 + k, 5 + 7 * k));
  end
  jtag_regs.lock(8'h01);
  session       = new(0);
  session.mask  = every;
  session.pairs = '{make_pair(ALG_MATS_PLUS)};
  run_and_check(jtag_regs, session, 1000000);
  port_check_order(session);
  for (int k = 0; k < PER_CTRL; k++) begin
    tb_check(sb.collars[k].fails.size() != 0, $sformatf("MATS+: no fail predicted on collar 0.%0d",
                                                        k));
  end

  // March C- over APB
  for (int k = 0; k < PER_CTRL; k++) begin
    rows = sb.collars[k].geo.rows;
    sb.collars[k].mem.add_fault(fault_at(k % 2 == 1 ? FAULT_SA0 : FAULT_SA1, 2 * rows / 3 + k,
                                         40 + 3 * k));
  end
  jtag_regs.lock(8'h00, 8'h01);
  apb_regs.lock(8'h01);
  session       = new(0);
  session.mask  = every;
  session.pairs = '{make_pair(ALG_MARCH_CM, BG_CHECKER)};
  run_and_check(apb_regs, session, 2000000);
  port_check_order(session);
  for (int k = 0; k < PER_CTRL; k++) begin
    tb_check(sb.collars[k].fails.size() != 0, $sformatf(
             "March C-: no fail predicted on collar 0.%0d", k));
  end

  port_check_outputs("after the sessions");
endtask

`TB_TEST(gate_session)
