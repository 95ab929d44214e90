// ============================================================================
// tb_robust_tests.svh : ring corruption and fuse damage over many sessions
// ============================================================================

localparam longint ERROR_BOUND = 666000;

int unsigned robust_sessions;
int unsigned robust_correct;
int unsigned robust_reported;
longint      robust_worst;
bit          session_reported;
int unsigned fuse_damaged;

// One access. A corruption during it must be answered, by data or by a
// reported error, within the bound.
task automatic robust_access(reg_layer regs, bit write, logic [15:0] addr, logic [31:0] wdata,
                             output sno_status_e status, output logic [31:0] rdata);
  int unsigned logged;
  longint      latency;
  logged = corrupt_log.size();
  regs.port.access(write, addr, wdata, status, rdata);
  if (corrupt_log.size() > logged) begin
    latency = cycle - corrupt_log[logged];
    if (latency > robust_worst) robust_worst = latency;
    tb_check(latency <= ERROR_BOUND, $sformatf("access to %h ended %0d cycles after a corrupted flit",
                                               addr, latency));
  end
  if (status != ST_OK) begin
    session_reported = 1'b1;
    tb_check(!regs.port.exact_status || status == ST_LINK || status == ST_NOT_READY,
             $sformatf("%s access to %h under corruption ended with %s", regs.source_name(), addr,
                       status.name()));
    tb_check(rdata == 0, $sformatf("access to %h refused with data %h", addr, rdata));
  end
endtask

// Writes and plain reads are safe to repeat
task automatic robust_write(reg_layer regs, logic [15:0] addr, logic [31:0] data, output bit ok);
  sno_status_e status;
  logic [31:0] rdata;
  ok = 1'b0;
  for (int attempt = 0; attempt < 4 && !ok; attempt++) begin
    robust_access(regs, 1'b1, addr, data, status, rdata);
    ok = status == ST_OK;
  end
endtask

task automatic robust_read(reg_layer regs, logic [15:0] addr, output logic [31:0] data,
                           output bit ok);
  sno_status_e status;
  ok = 1'b0;
  for (int attempt = 0; attempt < 4 && !ok; attempt++) begin
    robust_access(regs, 1'b0, addr, '0, status, data);
    ok = status == ST_OK;
  end
endtask

// Unused pair entries written and read back, so the ring carries more packets
task automatic register_traffic(reg_layer regs, int unsigned ctrl, int unsigned count);
  logic [31:0] shadow[3];
  bit          known[3];
  logic [31:0] value;
  logic [31:0] data;
  sno_status_e status;
  int unsigned index;
  known = '{default: 1'b0};
  for (int i = 0; i < int'(count); i++) begin
    index = $urandom_range(2);
    value = pair_word(make_pair(sno_alg_e'($urandom_range(3)), sno_bg_e'($urandom_range(5)),
                                1'($urandom_range(1)), 1'($urandom_range(1)), $urandom_range(8)));
    if ($urandom_range(1)) begin
      robust_access(regs, 1'b1, ctrl_reg(ctrl, CTRL_PAIR_BASE + 12'(4 * (index + 1))), value, status,
                    data);
      shadow[index] = value;
      known[index]  = status == ST_OK;
    end else begin
      robust_access(regs, 1'b0, ctrl_reg(ctrl, CTRL_PAIR_BASE + 12'(4 * (index + 1))), '0, status,
                    data);
      if (status == ST_OK) begin
        tb_check(!known[index] || data == shadow[index],
                 $sformatf("controller %0d PAIR[%0d] read %h, wrote %h", ctrl, index + 1, data,
                           shadow[index]));
        shadow[index] = data;
        known[index]  = 1'b1;
      end
    end
  end
endtask

// ============================================================================
// Power-up with damaged fuse copies
// ============================================================================

task automatic robust_power_up(fuse_model model);
  logic [31:0]   image[];
  otp_copy_t     copy;
  otp_copy_t     other;
  sno_repair_t   entry;
  int unsigned   records;
  int unsigned   gidx;
  int unsigned   damage;
  macro_geometry geo;
  otp_clear();
  records = $urandom_range(6, 2);
  for (int slot = 0; slot < int'(records); slot++) begin
    gidx  = $urandom_range(N - 1);
    geo   = sb.collars[gidx].geo;
    entry = '0;
    if ($urandom_range(2) != 0) begin
      entry.rows[0].row   = ROW_W'($urandom_range(geo.rows - 1));
      entry.rows[0].state = SPARE_USED;
    end else begin
      entry.cols[0].io    = BIT_W'($urandom_range(geo.width - 1));
      entry.cols[0].state = SPARE_USED;
    end
    copy   = record_copy(entry, gidx);
    damage = $urandom_range(19);
    if (damage < 10) otp_put(slot, copy, copy);
    else if (damage < 14) begin
      if (damage[0]) otp_put(slot, flip_bit(copy, $urandom_range(127)), copy);
      else otp_put(slot, copy, flip_bit(copy, $urandom_range(127)));
    end else if (damage < 16) begin
      otp_put(slot, flip_bit(copy, $urandom_range(127)), flip_bit(copy, $urandom_range(127)));
    end else if (damage < 18) begin
      otp_put(slot, copy, '{default: '0});
    end else begin
      entry.rows[0].row = entry.rows[0].row ^ 12'h1;
      other             = record_copy(entry, gidx);
      otp_put(slot, copy, other);
    end
    if (damage >= 10) fuse_damaged++;
  end
  otp_image(image);
  model.load(image);

  power_up(1'b0);
  robust_sessions++;
  if (ready_cycle - release_cycle > robust_worst) robust_worst = ready_cycle - release_cycle;
  check_fuse_load(apb_regs, model, $sformatf("power-up %0d", robust_sessions));
  if (model.fuse_error) robust_reported++;
  else robust_correct++;
  apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);
  apb_regs.lock(8'h03);
  jtag_regs.lock(8'h0C);
endtask

// ============================================================================
// One March session
// ============================================================================

task automatic robust_session(int unsigned ctrl, int unsigned picks[$]);
  reg_layer    regs;
  session_cfg  session;
  pair_cfg_t   pair;
  collar_track track;
  fail_rec_t   expected_fails[$];
  logic [31:0] data;
  logic [31:0] high;
  logic [31:0] pops_before;
  bit          ok;
  bit          configured;
  int unsigned errors_before;
  int unsigned gidx;
  int unsigned stored;
  int unsigned next_record;
  regs             = ctrl < 2 ? apb_regs : jtag_regs;
  session_reported = 1'b0;
  errors_before    = tb_errors;

  // Collars, pair and planted faults
  session      = new(ctrl);
  session.mask = '0;
  for (int i = 0; i < 2; i++) session.mask[picks[$urandom_range(picks.size() - 1)]] = 1'b1;
  pair = make_pair($urandom_range(1) ? ALG_MATS_PLUS : ALG_MARCH_CM, sno_bg_e'($urandom_range(4)),
                   1'($urandom_range(1)));
  session.pairs    = '{pair};
  session.scramble = 1'($urandom_range(1));
  for (int k = 0; k < PER_CTRL; k++) begin
    if (!session.mask[k]) continue;
    gidx = sb.gidx_of(ctrl, k);
    sb.collars[gidx].mem.clear_faults();
    if ($urandom_range(1)) begin
      sb.collars[gidx].mem.add_fault(fault_at($urandom_range(1) ? FAULT_SA1 : FAULT_SA0,
                                              $urandom_range(sb.collars[gidx].geo.rows - 1),
                                              $urandom_range(sb.collars[gidx].geo.width *
                                                             sb.collars[gidx].geo.mux - 1)));
    end
  end

  // Configuration over the ring
  configured = 1'b1;
  robust_write(regs, ctrl_reg(ctrl, CTRL_MASK), 32'(session.mask), ok);
  configured &= ok;
  robust_write(regs, ctrl_reg(ctrl, CTRL_SESSION), 32'(session.scramble), ok);
  configured &= ok;
  robust_write(regs, ctrl_reg(ctrl, CTRL_PAIR_COUNT), 32'h1, ok);
  configured &= ok;
  robust_write(regs, ctrl_reg(ctrl, CTRL_PAIR_BASE), pair_word(pair), ok);
  configured &= ok;
  register_traffic(regs, ctrl, 40);
  robust_sessions++;
  if (!configured) begin
    robust_reported++;
    return;
  end

  // Run, then results and records against the model
  sb.expect_session(session);
  regs.write(hub(HUB_RUN_START), 32'(1 << ctrl));
  wait_done(regs, 8'(1 << ctrl), 400000, 500);
  for (int k = 0; k < PER_CTRL; k++) begin
    if (!session.mask[k]) continue;
    track = sb.collars[sb.gidx_of(ctrl, k)];
    robust_read(regs, ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * k)), data, ok);
    if (!ok) continue;
    if (!track.result_seen) begin
      tb_fail($sformatf("collar %0d.%0d: no RESULT on the sideband", ctrl, k));
      continue;
    end
    tb_check(data[11:0] == {track.result.diagnostic, track.result.interact_na,
                            track.result.pair_na, track.result.error, track.result.bira,
                            track.result.verdict},
             $sformatf("collar %0d.%0d: RESULT %h differs from the sideband result", ctrl, k, data));
    check_verdict(track, sno_verdict_e'(data[2:0]), sno_bira_e'(data[4:3]), sno_err_e'(data[8:5]));
  end

  expected_fails = sb.ctrl_fails[ctrl];
  stored         = expected_fails.size() < FIFO_DEPTH ? expected_fails.size() : FIFO_DEPTH;
  robust_read(regs, ctrl_reg(ctrl, CTRL_FAIL_COUNT), data, ok);
  if (ok) tb_check(data == expected_fails.size(), $sformatf("controller %0d FAIL_COUNT %0d, model %0d",
                                                            ctrl, data, expected_fails.size()));
  robust_read(regs, ctrl_reg(ctrl, CTRL_FIFO_COUNT), data, ok);
  if (ok) tb_check(data == stored, $sformatf("controller %0d FIFO_COUNT %0d, model %0d", ctrl, data,
                                             stored));

  // A pop that ends in an error may have executed; POP_COUNT tells
  next_record = 0;
  while (next_record < stored) begin
    sno_status_e status;
    robust_read(regs, ctrl_reg(ctrl, CTRL_POP_COUNT), pops_before, ok);
    if (!ok) break;
    robust_access(regs, 1'b0, ctrl_reg(ctrl, CTRL_FIFO_POP), '0, status, data);
    if (status == ST_OK) begin
      robust_read(regs, ctrl_reg(ctrl, CTRL_FIFO_HIGH), high, ok);
      if (ok && {high, data} !== fail_words(expected_fails[next_record])) begin
        tb_fail($sformatf("controller %0d record %0d:\n      seen     %s\n      expected %s", ctrl,
                          next_record, fail_string({high, data}),
                          fail_string(fail_words(expected_fails[next_record]))));
      end
      next_record++;
    end else begin
      robust_read(regs, ctrl_reg(ctrl, CTRL_POP_COUNT), data, ok);
      if (!ok) break;
      if (data != pops_before) next_record++;
    end
  end

  if (session_reported) robust_reported++;
  else if (tb_errors == errors_before) robust_correct++;
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_robustness();
  fuse_model   model;
  int unsigned picks[4][$];
  int unsigned power_ups;
  int unsigned per_power_up;
  picks[0] = '{2, 3, 5, 6, 8, 12, 15};
  picks[1] = '{4, 6, 8, 9, 11, 15};
  picks[2] = '{0, 1, 2, 5, 6, 9, 11, 12, 14};
  picks[3] = '{2, 3, 6, 7, 10, 11, 14};
  if (!$value$plusargs("power_ups=%d", power_ups)) power_ups = 4;
  if (!$value$plusargs("sessions=%d", per_power_up)) per_power_up = 10;
  model            = new(CFG);
  robust_sessions  = 0;
  robust_correct   = 0;
  robust_reported  = 0;
  robust_worst     = 0;
  fuse_damaged     = 0;
  ring_corrupt_rate = 500;

  for (int p = 0; p < int'(power_ups); p++) begin
    ring_corrupt_enable = 1'b0;
    robust_power_up(model);
    ring_corrupt_enable = 1'b1;
    for (int s = 0; s < int'(per_power_up); s++) begin
      int unsigned ctrl;
      ctrl = $urandom_range(NUM_CTRL - 1);
      robust_session(ctrl, picks[ctrl]);
    end
  end
  ring_corrupt_enable = 1'b0;
  foreach (sb.collars[g]) sb.collars[g].mem.clear_faults();

  $display("robustness: %0d sessions, %0d correct, %0d reported errors, worst latency %0d cycles",
           robust_sessions, robust_correct, robust_reported, robust_worst);
  $display("MEASURE: %0d flits corrupted, %0d damaged fuse records", ring_corrupted, fuse_damaged);
  tb_check(robust_correct + robust_reported == robust_sessions,
           "a session ended with a wrong result and no reported error");
  tb_check(robust_worst <= ERROR_BOUND, $sformatf("worst latency %0d cycles over 2 ms", robust_worst));
  tb_check(ring_corrupted > 0 && fuse_damaged > 0, "no fault was injected");
endtask
