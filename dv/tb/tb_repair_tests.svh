// ============================================================================
// tb_repair_tests.svh : power-up, fuse and power-on run tests
// ============================================================================

// ============================================================================
// Power-up
// ============================================================================

longint ready_cycle;
longint release_cycle;

// Core and TAP reset with the OTP as the test left it. With busy_checks set,
// the run and fuse commands are tried over JTAG while the load is still on.
task automatic power_up(bit strap, bit busy_checks = 1'b0);
  logic [31:0] data;
  int unsigned waited;
  rst_n       = 1'b0;
  por_run     = strap;
  jtag.trst_n = 1'b0;
  jtag.tms    = 1'b1;
  apb.req     = '0;
  wait_cycles(20);
  @(negedge clk);
  rst_n         = 1'b1;
  release_cycle = cycle;
  jtag_port.reset();

  if (busy_checks) begin
    jtag_regs.lock(8'h01);
    jtag_regs.write(hub(HUB_RUN_START), 32'h1, ST_BUSY);
    jtag_regs.write(hub(HUB_FUSE_CTRL), 32'h1, ST_BUSY);
    jtag_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[5:4] == 2'b01, $sformatf("FUSE_STATUS %h during the load", data));
    jtag_regs.read_check(hub(HUB_RUN_STATUS), 32'h0, "RUN_STATUS during the load");
    tb_check(repair_ready === 1'b0, "the load ended before the checks made during it");
    jtag_regs.lock(8'h00, 8'h01);
  end

  waited = 0;
  while (repair_ready !== 1'b1 && waited < 700000) begin
    tb_check(busy !== 1'b1, "busy_o high before repair_ready_o");
    @(posedge clk);
    waited++;
  end
  ready_cycle = cycle;
  if (repair_ready !== 1'b1) tb_fail("repair_ready_o not raised after reset");
  $display("INFO: power-up load took %0d cycles", ready_cycle - release_cycle);
  tb_check(ready_cycle - release_cycle <= 666000,
           $sformatf("power-up load took %0d cycles, over 2 ms", ready_cycle - release_cycle));
endtask

function automatic void otp_clear();
  foreach (u_otp.words[i]) u_otp.words[i] = '0;
endfunction

function automatic void otp_put(int unsigned slot, otp_copy_t copy_a, otp_copy_t copy_b);
  for (int w = 0; w < 4; w++) begin
    u_otp.words[4*slot+w]            = copy_a[w];
    u_otp.words[OTP_COPY_B+4*slot+w] = copy_b[w];
  end
endfunction

function automatic void otp_image(ref logic [31:0] image[]);
  image = new[1 << OTP_ADDR_W];
  foreach (image[i]) image[i] = u_otp.words[i];
endfunction

function automatic otp_copy_t flip_bit(otp_copy_t copy, int unsigned position);
  copy[position/32][position%32] = ~copy[position/32][position%32];
  return copy;
endfunction

function automatic bit pins_match(sno_red_t seen, sno_red_t expected);
  for (int s = 0; s < MAX_SPARE_ROWS; s++) begin
    if (seen.row_en[s] !== expected.row_en[s]) return 1'b0;
    if (expected.row_en[s] && seen.row_addr[s] !== expected.row_addr[s]) return 1'b0;
  end
  for (int s = 0; s < MAX_SPARE_COLS; s++) begin
    if (seen.col_en[s] !== expected.col_en[s]) return 1'b0;
    if (expected.col_en[s] && seen.col_io[s] !== expected.col_io[s]) return 1'b0;
  end
  return 1'b1;
endfunction

// Registers, table and redundancy pins after a load, against the fuse model
task automatic check_fuse_load(reg_layer regs, fuse_model model, string what);
  logic [31:0] data;
  int unsigned wrong;
  regs.read(hub(HUB_FUSE_STATUS), data);
  tb_check(data[3:0] == (model.fuse_error ? ERR_FUSE : ERR_NONE) && data[5:4] == 2'b10,
           $sformatf("%s: FUSE_STATUS %h, model error %0d", what, data, model.fuse_error));
  regs.read_check(hub(HUB_FUSE_WARN), model.warnings, {what, ": FUSE_WARN"});
  regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_FUSE] == model.fuse_error && !data[INT_CHAIN],
           $sformatf("%s: INT_STATUS %h, model FUSE error %0d", what, data, model.fuse_error));
  tb_check(error === model.fuse_error, $sformatf("%s: error_o %b", what, error));
  wrong = 0;
  for (int g = 0; g < N; g++) begin
    for (int w = 0; w < 4; w++) begin
      regs.read(hub(HUB_REPAIR_BASE + 12'(16 * g + 4 * w)), data);
      if (data !== repair_word(model.table_entries[g], 2'(w))) begin
        wrong++;
        tb_fail($sformatf("%s: REPAIR[%0d] word %0d is %h, model %h", what, g, w, data,
                          repair_word(model.table_entries[g], 2'(w))));
      end
    end
    if (!pins_match(mem_req[g].red, entry_pins(model.table_entries[g], CFG))) begin
      wrong++;
      tb_fail($sformatf("%s: collar %0d redundancy pins %h, model %h", what, g, mem_req[g].red,
                        entry_pins(model.table_entries[g], CFG)));
    end
  end
  $display("INFO: %s: FUSE_WARN %0d, FUSE error %0d, %0d collars repaired, %0d differences",
           what, model.warnings, model.fuse_error, count_used(model), wrong);
endtask

function automatic int unsigned count_used(fuse_model model);
  int unsigned total;
  total = 0;
  foreach (model.used[g]) total += model.used[g];
  return total;
endfunction

function automatic sno_repair_t spare_rows_entry(int unsigned row0, int unsigned row1 = 0,
                                                 bit use_row1 = 1'b0);
  sno_repair_t entry;
  entry              = '0;
  entry.rows[0].row  = ROW_W'(row0);
  entry.rows[0].state = SPARE_USED;
  if (use_row1) begin
    entry.rows[1].row   = ROW_W'(row1);
    entry.rows[1].state = SPARE_USED;
  end
  return entry;
endfunction

function automatic sno_repair_t spare_col_entry(int unsigned io);
  sno_repair_t entry;
  entry               = '0;
  entry.cols[0].io    = BIT_W'(io);
  entry.cols[0].state = SPARE_USED;
  return entry;
endfunction

// ============================================================================
// Fuse load and programming
// ============================================================================

task automatic test_fuse_load();
  fuse_model     model;
  logic [31:0]   image[];
  logic [31:0]   data;
  otp_copy_t     copy;
  otp_copy_t     blank_copy;
  sno_repair_t   entry;
  macro_geometry geo;
  int unsigned   programs;
  int unsigned   slot;
  model      = new(CFG);
  blank_copy = '{default: '0};

  // Records: plain, one bad copy, both bad, blank copy B, a superseding record
  otp_clear();
  copy = record_copy(spare_rows_entry(17), 2);
  otp_put(0, copy, copy);
  copy = record_copy(spare_col_entry(5), 20);
  otp_put(1, copy, copy);
  entry = spare_rows_entry(3, 9, 1'b1);
  entry.rows[0].state = SPARE_BAD;
  copy = record_copy(entry, 35);
  otp_put(2, flip_bit(copy, 70), copy);
  copy = record_copy(spare_rows_entry(2), 50);
  otp_put(3, flip_bit(copy, 5), flip_bit(copy, 100));
  copy = record_copy(spare_col_entry(7), 63);
  otp_put(4, copy, blank_copy);
  copy = record_copy(spare_rows_entry(17, 40, 1'b1), 2);
  otp_put(5, copy, copy);
  otp_image(image);
  model.load(image);
  tb_check(model.warnings == 4 && model.fuse_error && model.first_blank == 6 &&
           model.used[2] && !model.used[50], "fuse model disagrees with the planted records");

  power_up(1'b0, 1'b1);
  check_fuse_load(apb_regs, model, "first load");
  apb_regs.write(hub(HUB_FUSE_CTRL), 32'h3, ST_ILLEGAL);
  apb_regs.write(hub(HUB_FUSE_CTRL), 32'h0);
  apb_regs.read(hub(HUB_FUSE_STATUS), data);
  tb_check(data[4] == 1'b0, "FUSE_CTRL 0 started programming");

  // The fused spare rows cover two faulty rows of collar 0.2
  apb_regs.lock(8'h01);
  geo = sb.collars[2].geo;
  sb.collars[2].mem.add_fault(fault_at(FAULT_SA1, geo.physical_row(17), 9));
  sb.collars[2].mem.add_fault(fault_at(FAULT_SA0, geo.physical_row(40), 100));
  run_and_check(apb_regs, one_collar(0, 2, '{make_pair(ALG_MARCH_CM)}), 200000);
  tb_check(sb.fail_total(0) == 0, "the model saw fails in rows the fuses replace");
  tb_check(sb.collars[2].result.verdict == VERDICT_PASS, "fused collar did not pass");
  for (int w = 0; w < 3; w++) begin
    apb_regs.read_check(hub(HUB_REPAIR_BASE + 12'(16 * 2 + 4 * w)),
                        repair_word(model.table_entries[2], 2'(w)),
                        "fused spares after the run");
  end

  // A BIRA allocation is programmed into the next slot
  geo = sb.collars[3].geo;
  sb.collars[3].mem.add_fault(fault_at(FAULT_SA1, 5, 20));
  run_and_check(apb_regs, one_collar(0, 3, '{make_pair(ALG_MATS_PLUS)}), 200000);
  tb_check(sb.collars[3].result.verdict == VERDICT_FAIL &&
           sb.collars[3].result.bira == BIRA_REPAIRABLE && sb.collars[3].passes == 1,
           $sformatf("collar 0.3: verdict %0d BIRA %0d after %0d verify passes",
                     sb.collars[3].result.verdict, sb.collars[3].result.bira, sb.collars[3].passes));
  entry    = sb.collars[3].result.repair;
  programs = u_otp.programs;
  apb_regs.write(hub(HUB_FUSE_CTRL), 32'h1);
  wait_fuse_idle(apb_regs);
  apb_regs.read(hub(HUB_FUSE_STATUS), data);
  tb_check(data[3:0] == ERR_NONE && data[5:4] == 2'b10, $sformatf("FUSE_STATUS %h after programming", data));
  tb_check(u_otp.programs - programs == 8, $sformatf("%0d OTP program requests for one record",
                                                     u_otp.programs - programs));
  slot = model.first_blank;
  copy = record_copy(entry, 3);
  for (int w = 0; w < 4; w++) begin
    tb_check(u_otp.words[4*slot+w] == copy[w] && u_otp.words[OTP_COPY_B+4*slot+w] == copy[w],
             $sformatf("slot %0d word %0d: copies %h %h, record %h", slot, w, u_otp.words[4*slot+w],
                       u_otp.words[OTP_COPY_B+4*slot+w], copy[w]));
    tb_check(u_otp.words[4*(slot+1)+w] == 0 && u_otp.words[OTP_COPY_B+4*(slot+1)+w] == 0,
             $sformatf("slot %0d written", slot + 1));
  end
  programs = u_otp.programs;
  apb_regs.write(hub(HUB_FUSE_CTRL), 32'h1);
  wait_fuse_idle(apb_regs);
  tb_check(u_otp.programs == programs, "a second program command wrote the OTP again");

  // Second power-up loads the new record, and the collar passes on its spare
  otp_image(image);
  model.load(image);
  tb_check(model.used[3], "fuse model did not take the programmed record");
  power_up(1'b0);
  check_fuse_load(apb_regs, model, "second load");
  apb_regs.lock(8'h01);
  run_and_check(apb_regs, one_collar(0, 3, '{make_pair(ALG_MATS_PLUS)}), 200000);
  tb_check(sb.collars[3].result.verdict == VERDICT_PASS, "collar 0.3 failed on its fused spare");
  sb.collars[2].mem.clear_faults();
  sb.collars[3].mem.clear_faults();
endtask

task automatic wait_fuse_idle(reg_layer regs);
  bit          ok;
  logic [31:0] data;
  regs.poll(hub(HUB_FUSE_STATUS), 32'h10, 32'h0, 2000, ok, data);
  tb_check(ok, $sformatf("FUSE_STATUS %h, still busy", data));
endtask

// ============================================================================
// Power-on run
// ============================================================================

// The strap starts every controller with the reset values of its registers,
// which test every collar with MATS+
task automatic test_power_on_run();
  logic [31:0] data;
  bit          ok;
  int unsigned admits_before;
  int unsigned starts_before [NUM_CTRL];
  int unsigned dones_before  [NUM_CTRL];
  int unsigned aborts_before [NUM_CTRL];
  session_cfg  sessions      [NUM_CTRL];
  foreach (starts_before[c]) begin
    starts_before[c] = starts[c];
    dones_before[c]  = dones[c];
  end
  admits_before = admits;

  // Reset values: every collar, PAIR[0] = MATS+ solid row-fast port A, scrambling on
  for (int c = 0; c < NUM_CTRL; c++) begin
    session_cfg session;
    session      = new(c);
    session.mask = 16'((1 << PER_CTRL) - 1);
    session.pairs.push_back(make_pair(ALG_MATS_PLUS));
    sessions[c]  = session;
  end

  // The scoreboard is cleared by the core reset, so the sessions are expected
  // from its release on
  fork
    power_up(1'b1);
    begin
      @(posedge rst_n);
      foreach (sessions[c]) sb.expect_session(sessions[c]);
    end
  join
  apb_regs.poll(hub(HUB_RUN_STATUS), 32'h0000_FFFF, 32'h0000_0F00, 40000, ok, data);
  tb_check(data[15:0] == 16'h0F00, $sformatf("RUN_STATUS %h after the power-on run", data));
  tb_check(data[23:16] == 0, $sformatf("RUN_STATUS %h has error bits", data));
  for (int c = 0; c < NUM_CTRL; c++) begin
    tb_check(starts[c] == starts_before[c] + 1 && dones[c] == dones_before[c] + 1,
             $sformatf("controller %0d: %0d START and %0d DONE in the power-on run", c,
                       starts[c] - starts_before[c], dones[c] - dones_before[c]));
    tb_check(start_cycle[c] >= ready_cycle,
             $sformatf("controller %0d started %0d cycles before repair_ready_o", c,
                       ready_cycle - start_cycle[c]));
    check_results(apb_regs, sessions[c]);
  end
  apb_regs.lock(8'h0F);
  for (int c = 0; c < NUM_CTRL; c++) begin
    check_fifo(apb_regs, c);
  end
  tb_check(admits == admits_before + NUM_CTRL * PER_CTRL,
           $sformatf("%0d admissions in the power-on run, expected one per collar",
                     admits - admits_before));
  apb_regs.read_check(hub(HUB_INT_STATUS), 32'(1 << INT_RUN_DONE), "INT_STATUS after the power-on run",
                      32'(1 << INT_RUN_DONE) | 32'(1 << INT_RUN_ERROR));

  // ABORT to idle controllers is not sent and changes nothing
  apb_regs.lock(8'h0F);
  foreach (aborts_before[c]) begin
    aborts_before[c] = aborts[c];
    dones_before[c]  = dones[c];
  end
  apb_regs.write(hub(HUB_RUN_ABORT), 32'h0F);
  wait_cycles(200);
  foreach (aborts_before[c]) begin
    tb_check(aborts[c] == aborts_before[c] && dones[c] == dones_before[c],
             $sformatf("controller %0d: RUN_ABORT while idle gave %0d ABORT and %0d DONE", c,
                       aborts[c] - aborts_before[c], dones[c] - dones_before[c]));
  end
  apb_regs.read_check(hub(HUB_RUN_STATUS), 32'h0000_0F00, "RUN_STATUS after RUN_ABORT while idle");

  // A configured run after the power-on run
  run_and_check(apb_regs, one_collar(0, 0, '{make_pair(ALG_MATS_PLUS)}), 200000);
  por_run = 1'b0;
endtask

// ============================================================================
// Intermittent cell
// ============================================================================

// Every run reads the cell at least three times, so each one sees a fail,
// and the core reset between rounds clears the repair the first round made
task automatic test_fail_one_in_three();
  session_cfg    list[$];
  session_cfg    session;
  collar_track   track;
  macro_geometry geo;
  int unsigned   picks[4];
  int unsigned   runs;
  pair_cfg_t     pairs[4];
  picks = '{2, 4, 9, 12};
  pairs = '{make_pair(ALG_MARCH_CM), make_pair(ALG_MARCH_SS, BG_CHECKER),
            make_pair(ALG_MARCH_CM, BG_ROW_STRIPE, 1'b1), make_pair(ALG_MARCH_CM, BG_INV_CHECKER)};
  expect_bira = 1'b1;
  runs        = 0;
  for (int round = 0; round < 3; round++) begin
    if (round != 0) power_up(1'b0);
    apb_regs.lock(8'h0F);
    list.delete();
    for (int c = 0; c < NUM_CTRL; c++) begin
      geo = sb.collars[sb.gidx_of(c, picks[c])].geo;
      sb.collars[sb.gidx_of(c, picks[c])].mem.clear_faults();
      sb.collars[sb.gidx_of(c, picks[c])].mem.add_fault(
          fault_at(FAULT_INTERMITTENT, $urandom_range(geo.rows - 1),
                   $urandom_range(geo.width * geo.mux - 1)));
      list.push_back(one_collar(c, picks[c], '{pairs[(c + round) % 4]}));
    end
    run_sessions(apb_regs, list, 800000);
    foreach (list[i]) begin
      check_results(apb_regs, list[i]);
      check_fifo(apb_regs, list[i].ctrl);
      track = sb.collars[sb.gidx_of(list[i].ctrl, picks[list[i].ctrl])];
      runs++;
      tb_check(track.fails.size() > 0, $sformatf("collar %0d.%0d: the model saw no fail of the intermittent cell",
                                                 track.ctrl, track.local_index));
      tb_check(track.result.verdict == VERDICT_FAIL && track.result.bira == BIRA_REPAIRABLE,
               $sformatf("collar %0d.%0d round %0d: intermittent cell gave verdict %s BIRA %s",
                         track.ctrl, track.local_index, round, track.result.verdict.name(),
                         track.result.bira.name()));
    end
  end
  $display("MEASURE: %0d runs with a cell failing one read in three", runs);
  foreach (picks[c]) sb.collars[sb.gidx_of(c, picks[c])].mem.clear_faults();
endtask
