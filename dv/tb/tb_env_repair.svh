// ============================================================================
// tb_env_repair.svh : fuse, OTP, repair chain and readback helpers
// ============================================================================

// ============================================================================
// Power-up
// ============================================================================

longint ready_cycle;
longint release_cycle;

// Core and TAP reset with the OTP as the test left it. With busy_checks set,
// the run and fuse commands are tried over JTAG while the load is still on.
task power_up(bit strap, bit busy_checks = 1'b0);
  logic [31:0] data;
  int unsigned waited;
  vif.rst_n       = 1'b0;
  vif.por_run     = strap;
  jtag.trst_n = 1'b0;
  jtag.tms    = 1'b1;
  apb.req     = '0;
  wait_cycles(20);
  @(negedge vif.clk);
  vif.rst_n         = 1'b1;
  release_cycle = vif.cycle;
  jtag_port.reset();

  if (busy_checks) begin
    jtag_regs.lock(8'h01);
    jtag_regs.write(hub(HUB_RUN_START), 32'h1, ST_BUSY);
    jtag_regs.write(hub(HUB_FUSE_CTRL), 32'h1, ST_BUSY);
    jtag_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[5:4] == 2'b01, $sformatf("FUSE_STATUS %h during the load", data));
    jtag_regs.read_check(hub(HUB_RUN_STATUS), 32'h0, "RUN_STATUS during the load");
    tb_check(vif.repair_ready === 1'b0, "the load ended before the checks made during it");
    jtag_regs.lock(8'h00, 8'h01);
  end

  waited = 0;
  while (vif.repair_ready !== 1'b1 && waited < 700000) begin
    tb_check(vif.busy !== 1'b1, "busy_o high before repair_ready_o");
    @(posedge vif.clk);
    waited++;
  end
  ready_cycle = vif.cycle;
  if (vif.repair_ready !== 1'b1) tb_fail("repair_ready_o not raised after reset");
  $display("INFO: power-up load took %0d cycles", ready_cycle - release_cycle);
  tb_check(ready_cycle - release_cycle <= 666000,
           $sformatf("power-up load took %0d cycles, over 2 ms", ready_cycle - release_cycle));
endtask

function void otp_clear();
  foreach (otp.words[i]) otp.words[i] = '0;
endfunction

function void otp_put(int unsigned slot, otp_copy_t copy_a, otp_copy_t copy_b);
  for (int w = 0; w < 4; w++) begin
    otp.words[4*slot+w]            = copy_a[w];
    otp.words[OTP_COPY_B+4*slot+w] = copy_b[w];
  end
endfunction

function void otp_image(ref logic [31:0] image[]);
  image = new[1 << OTP_ADDR_W];
  foreach (image[i]) image[i] = otp.words[i];
endfunction

function otp_copy_t flip_bit(otp_copy_t copy, int unsigned position);
  copy[position/32][position%32] = ~copy[position/32][position%32];
  return copy;
endfunction

function bit pins_match(sno_red_t seen, sno_red_t expected);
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
task check_fuse_load(reg_layer regs, fuse_model model, string what);
  logic [31:0] data;
  int unsigned wrong;
  regs.read(hub(HUB_FUSE_STATUS), data);
  tb_check(data[3:0] == (model.fuse_error ? ERR_FUSE : ERR_NONE) && data[5:4] == 2'b10,
           $sformatf("%s: FUSE_STATUS %h, model error %0d", what, data, model.fuse_error));
  regs.read_check(hub(HUB_FUSE_WARN), model.warnings, {what, ": FUSE_WARN"});
  regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_FUSE] == model.fuse_error && !data[INT_CHAIN],
           $sformatf("%s: INT_STATUS %h, model FUSE error %0d", what, data, model.fuse_error));
  tb_check(vif.error === model.fuse_error, $sformatf("%s: error_o %b", what, vif.error));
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
    if (!pins_match(vif.mem_req[g].red, entry_pins(model.table_entries[g], CFG))) begin
      wrong++;
      tb_fail($sformatf("%s: collar %0d redundancy pins %h, model %h", what, g, vif.mem_req[g].red,
                        entry_pins(model.table_entries[g], CFG)));
    end
  end
  $display("INFO: %s: FUSE_WARN %0d, FUSE error %0d, %0d collars repaired, %0d differences",
           what, model.warnings, model.fuse_error, count_used(model), wrong);
endtask

function int unsigned count_used(fuse_model model);
  int unsigned total;
  total = 0;
  foreach (model.used[g]) total += model.used[g];
  return total;
endfunction

function sno_repair_t spare_rows_entry(int unsigned row0, int unsigned row1 = 0,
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

function sno_repair_t spare_col_entry(int unsigned io);
  sno_repair_t entry;
  entry               = '0;
  entry.cols[0].io    = BIT_W'(io);
  entry.cols[0].state = SPARE_USED;
  return entry;
endfunction

task wait_fuse_idle(reg_layer regs);
  bit          ok;
  logic [31:0] data;
  regs.poll(hub(HUB_FUSE_STATUS), 32'h10, 32'h0, 2000, ok, data);
  tb_check(ok, $sformatf("FUSE_STATUS %h, still busy", data));
endtask

// ============================================================================
// Update stage faults
// ============================================================================

// The whole update stage is forced to the word the chain load writes, with
// one bit flipped, because not every simulator forces a bit of a variable.
// The force is held from before the load, so the readback captures it
// whenever the update happens.

task chain_fault(chain_fault_e fault);
  vif.chain_fault_kind = int'(fault);
  vif.chain_fault_count++;
endtask

// Chain data word of a collar, {applied, columns, rows} of its table entry
function logic [CHAIN_W-1:0] chain_word(fuse_model model, int unsigned gidx);
  sno_repair_t entry;
  entry         = model.table_entries[gidx];
  entry.applied = model.used[gidx];
  return entry[CHAIN_W-1:0];
endfunction

function void flip_update(fuse_model model, int unsigned gidx, int unsigned position);
  vif.update_flip[gidx]       = 1'b1;
  vif.update_flip_value[gidx] = chain_word(model, gidx) ^ (CHAIN_W'(1) << position);
  vif.update_flip_count++;
endfunction

function void release_updates();
  foreach (vif.update_flip[g]) vif.update_flip[g] = 1'b0;
  vif.update_flip_count++;
endfunction

// Five collars with fused spares, the first and last among them
task plant_records(output fuse_model model);
  logic [31:0] image[];
  sno_repair_t entry;
  otp_copy_t   copy;
  model = new(CFG);
  otp_clear();
  copy = record_copy(spare_rows_entry(5), 0);
  otp_put(0, copy, copy);
  copy = record_copy(spare_rows_entry(RECOVER_ROW), RECOVER_GIDX);
  otp_put(1, copy, copy);
  copy = record_copy(spare_col_entry(4), 17);
  otp_put(2, copy, copy);
  entry = spare_rows_entry(2);
  entry.cols[0].io    = BIT_W'(3);
  entry.cols[0].state = SPARE_USED;
  copy = record_copy(entry, 40);
  otp_put(3, copy, copy);
  copy = record_copy(spare_rows_entry(1, 3, 1'b1), N - 1);
  otp_put(4, copy, copy);
  otp_image(image);
  model.load(image);
  tb_check(!model.fuse_error && model.warnings == 0 && count_used(model) == 5,
           "fuse model disagrees with the planted records");
endtask

function collar_set_t no_collars();
  return '0;
endfunction

task read_entry(reg_layer regs, int unsigned gidx, output table_words_t words);
  for (int w = 0; w < 4; w++) regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 4 * w)), words[w]);
endtask

function sno_repair_t entry_from_words(table_words_t words);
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

task read_held(reg_layer regs, output logic [N-1:0] held);
  logic [31:0] data;
  for (int j = 0; j < 4; j++) begin
    regs.read(hub(HUB_REPAIR_HELD_BASE + 12'(4 * j)), data);
    for (int b = 0; b < 32; b++) begin
      if (32 * j + b < N) held[32*j+b] = data[b];
      else tb_check(!data[b], $sformatf("REPAIR_HELD[%0d] bit %0d set, beyond the last collar", j, b));
    end
  end
endtask

// Status, chain result, held bits, table and pins after a load, readback or
// reload. Every collar outside the mismatch set holds its entry. A broken
// chain leaves only the kept collars held, which are those a failed check
// found held. Only a reload clears an earlier CHAIN error, so a passing
// readback may still show one.
task check_chain_state(reg_layer regs, fuse_model model, bit broken,
                                 collar_set_t mismatch, string what, bit chain_error = 1'b0,
                                 collar_set_t kept = '0);
  logic [31:0]  data;
  logic [N-1:0] held;
  table_words_t words;
  sno_repair_t  entry;
  bit           failed;
  int           first;
  int unsigned  wrong;

  first = -1;
  for (int g = N - 1; g >= 0; g--) if (mismatch[g]) first = g;
  failed = broken || first >= 0;

  // Status and chain result
  regs.read(hub(HUB_FUSE_STATUS), data);
  tb_check(data[3:0] == (failed || chain_error ? ERR_CHAIN : ERR_NONE) && data[5:4] == 2'b10,
           $sformatf("%s: FUSE_STATUS %h", what, data));
  regs.read(hub(HUB_FUSE_CHAIN), data);
  if (broken) begin
    tb_check(data == 32'h200, $sformatf("%s: FUSE_CHAIN %h, expected broken alone", what, data));
  end else if (first >= 0) begin
    tb_check(data == (32'h100 | 32'(first)),
             $sformatf("%s: FUSE_CHAIN %h, expected mismatch at collar %0d", what, data, first));
  end else begin
    tb_check(data == 32'h0, $sformatf("%s: FUSE_CHAIN %h after a clean check", what, data));
  end
  regs.read(hub(HUB_INT_STATUS), data);
  if (failed) begin
    tb_check(data[INT_CHAIN], $sformatf("%s: INT_STATUS %h, CHAIN clear", what, data));
    tb_check(vif.error === 1'b1, $sformatf("%s: error_o %b with INT_CHAIN set", what, vif.error));
  end

  // Held bits and repair_ready_o
  read_held(regs, held);
  wrong = 0;
  for (int g = 0; g < N; g++) begin
    if (held[g] !== (broken ? kept[g] : !mismatch[g])) begin
      wrong++;
      tb_fail($sformatf("%s: REPAIR_HELD bit %0d is %b", what, g, held[g]));
    end
  end
  tb_check(vif.repair_ready === (held === '1), $sformatf("%s: repair_ready_o %b with REPAIR_HELD %h", what,
                                               vif.repair_ready, held));

  // Table entries, and pins of the held collars
  for (int g = 0; g < N; g++) begin
    read_entry(regs, g, words);
    entry = entry_from_words(words);
    for (int w = 0; w < 3; w++) begin
      if (words[w] !== repair_word(model.table_entries[g], 2'(w))) begin
        wrong++;
        tb_fail($sformatf("%s: REPAIR[%0d] word %0d is %h, record gives %h", what, g, w, words[w],
                          repair_word(model.table_entries[g], 2'(w))));
      end
    end
    if (entry.status != model.table_entries[g].status) begin
      wrong++;
      tb_fail($sformatf("%s: REPAIR[%0d] status %0d, record gives %0d", what, g, entry.status,
                        model.table_entries[g].status));
    end
    if (held[g] && !pins_match(vif.mem_req[g].red, entry_pins(entry, CFG))) begin
      wrong++;
      tb_fail($sformatf("%s: collar %0d held, pins %h, REPAIR[%0d] gives %h", what, g,
                        vif.mem_req[g].red, g, entry_pins(entry, CFG)));
    end
  end
  $display("INFO: %s: REPAIR_HELD %h, %0d differences", what, held, wrong);
endtask

// ============================================================================
// Power-up and commands
// ============================================================================

longint load_cycles;

// Core and TAP reset with the OTP and the faults as the test left them,
// until FUSE_STATUS shows the load has ended, whatever its outcome
task power_up_load(bit busy_checks, bit strap = 1'b0);
  logic [31:0] data;
  vif.rst_n       = 1'b0;
  vif.por_run     = strap;
  jtag.trst_n = 1'b0;
  jtag.tms    = 1'b1;
  apb.req     = '0;
  wait_cycles(20);
  @(negedge vif.clk);
  vif.rst_n         = 1'b1;
  release_cycle = vif.cycle;
  jtag_port.reset();

  if (busy_checks) begin
    jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_READBACK), ST_BUSY);
    jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_RELOAD), ST_BUSY);
    jtag_regs.lock(8'h01);
    jtag_regs.write(hub(HUB_RUN_START), 32'h1, ST_BUSY);
    jtag_regs.lock(8'h00, 8'h01);
    jtag_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[5:4] == 2'b01, $sformatf("FUSE_STATUS %h, the load ended before the checks made during it",
                                           data));
    jtag_regs.read_check(hub(HUB_RUN_STATUS), 32'h0, "RUN_STATUS during the load");
  end

  forever begin
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    if (data[5]) break;
    if (vif.cycle - release_cycle > 700000) begin
      tb_fail($sformatf("FUSE_STATUS %h, load not ended after 700,000 cycles", data));
      break;
    end
    wait_cycles(32);
  end
  load_cycles = vif.cycle - release_cycle;
  $display("INFO: power-up load ended within %0d cycles", load_cycles);
  tb_check(load_cycles <= 666000, $sformatf("power-up load took %0d cycles, over 2 ms", load_cycles));
endtask

// A readback or reload from APB, until busy clears. A command that never
// shows busy has done no shifting.
task fuse_command(int unsigned command, string what);
  bit seen_busy;
  apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << command));
  wait_fuse_done(what, seen_busy);
  tb_check(seen_busy, $sformatf("%s: FUSE_STATUS never showed busy", what));
endtask

task wait_fuse_done(string what, output bit seen_busy);
  logic [31:0] data;
  longint      start;
  start     = vif.cycle;
  seen_busy = 1'b0;
  forever begin
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    if (data[4]) seen_busy = 1'b1;
    else break;
    if (vif.cycle - start > 200000) begin
      tb_fail($sformatf("%s: FUSE_STATUS %h, still busy after 200,000 cycles", what, data));
      break;
    end
    wait_cycles(32);
  end
  $display("INFO: %s ended within %0d cycles", what, vif.cycle - start);
endtask

// Pins of every collar, and the collars whose pins moved since the snapshot
sno_red_t pin_snapshot [N];
bit       pin_moved    [N];
bit       pin_watch;

task watch_pins();
  for (int g = 0; g < N; g++) begin
    pin_snapshot[g] = vif.mem_req[g].red;
    pin_moved[g]    = 1'b0;
  end
  pin_watch = 1'b1;
  fork
    while (pin_watch) begin
      @(posedge vif.clk);
      for (int g = 0; g < N; g++) if (vif.mem_req[g].red != pin_snapshot[g]) pin_moved[g] = 1'b1;
    end
  join_none
endtask

task stop_watch();
  pin_watch = 1'b0;
  wait_cycles(2);
endtask

// ============================================================================
// Recovery by reload
// ============================================================================

// Every collar whose pins already gave its entry must see them unchanged
// through the reload
task reload_and_check(fuse_model model, string what);
  logic [31:0] data;
  bit          holding [N];
  int unsigned holders;
  int unsigned applied;
  holders = 0;
  for (int g = 0; g < N; g++) begin
    holding[g] = vif.mem_req[g].red == entry_pins(model.table_entries[g], CFG);
    holders += holding[g];
  end
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_CHAIN));
  watch_pins();
  fuse_command(FUSE_CMD_RELOAD, what);
  stop_watch();
  for (int g = 0; g < N; g++) begin
    if (holding[g]) begin
      tb_check(!pin_moved[g], $sformatf("%s: collar %0d held its entry, pins moved", what, g));
    end
  end
  check_chain_state(apb_regs, model, 1'b0, no_collars(), what);
  for (int g = 0; g < N; g++) begin
    tb_check(pins_match(vif.mem_req[g].red, entry_pins(model.table_entries[g], CFG)),
             $sformatf("%s: collar %0d pins %h, record gives %h", what, g, vif.mem_req[g].red,
                       entry_pins(model.table_entries[g], CFG)));
  end
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(!data[INT_CHAIN], $sformatf("%s: INT_STATUS %h, CHAIN set by a passing reload", what, data));
  applied = 0;
  for (int g = 0; g < N; g++) begin
    apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * g + 12)), data);
    applied += data[0];
  end
  tb_check(applied == N, $sformatf("%s: %0d table entries applied after a passing reload", what,
                                   applied));
  $display("INFO: %s: %0d collars held their entry before it", what, holders);
endtask

// ============================================================================
// Recovery by a test run
// ============================================================================

// One word of the repaired row, with a stuck-at-1 and a stuck-at-0 cell
task recover_word(output int unsigned addr, output int unsigned bit_high,
                            output int unsigned bit_low);
  macro_geometry geo;
  int unsigned   row;
  int unsigned   column;
  geo      = sb.collars[RECOVER_GIDX].geo;
  addr     = RECOVER_ROW * geo.mux + 5;
  bit_high = 2;
  bit_low  = 11;
  geo.locate(addr, bit_high, row, column);
  sb.collars[RECOVER_GIDX].mem.add_fault(fault_at(FAULT_SA1, row, column));
  geo.locate(addr, bit_low, row, column);
  sb.collars[RECOVER_GIDX].mem.add_fault(fault_at(FAULT_SA0, row, column));
endtask

task read_repair(reg_layer regs, int unsigned gidx, output entry_words_t words);
  for (int w = 0; w < 4; w++) regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 4 * w)), words[w]);
endtask

task read_alloc(reg_layer regs, int unsigned ctrl, int unsigned local_index,
                          output entry_words_t words);
  for (int w = 0; w < 4; w++) begin
    regs.read(ctrl_reg(ctrl, CTRL_ALLOC_BASE + 12'(16 * local_index + 4 * w)), words[w]);
  end
endtask

// Spare row of the build that replaces a macro row, or -1
function int spare_of_row(entry_words_t words, int unsigned row);
  for (int s = 0; s < int'(CFG.spare_rows); s++) begin
    if (words[s/2][16*(s%2)+12+:2] == SPARE_USED && int'(words[s/2][16*(s%2)+:12]) == int'(row))
      return s;
  end
  return -1;
endfunction

function int unsigned used_spares(entry_words_t words);
  int unsigned total;
  total = 0;
  for (int s = 0; s < int'(CFG.spare_rows); s++) total += words[s/2][16*(s%2)+12+:2] == SPARE_USED;
  for (int s = 0; s < int'(CFG.spare_cols); s++) total += words[2][16*s+8+:2] == SPARE_USED;
  return total;
endfunction

function bit pins_replace_row(sno_red_t red, int unsigned row);
  for (int s = 0; s < int'(CFG.spare_rows); s++) begin
    if (red.row_en[s] && int'(red.row_addr[s]) == int'(row)) return 1'b1;
  end
  return 1'b0;
endfunction

function string entry_string(entry_words_t words);
  return $sformatf("%h %h %h %h", words[3], words[2], words[1], words[0]);
endfunction

// The first session repairs a stuck cell with the given scrambling and the
// second runs with the other setting on the repaired memory
task scramble_repair(int unsigned ctrl, int unsigned local_index, bit scramble);
  session_cfg    session;
  macro_geometry geo;
  collar_track   track;
  entry_words_t  repaired;
  entry_words_t  current;
  entry_words_t  alloc;
  int unsigned   gidx;
  int unsigned   physical;
  int unsigned   macro_row;
  string         name;
  gidx        = sb.gidx_of(ctrl, local_index);
  track       = sb.collars[gidx];
  geo         = track.geo;
  name        = $sformatf("collar %0d.%0d", ctrl, local_index);
  expect_bira = 1'b1;
  apb_regs.lock(8'(1 << ctrl));

  physical = 0;
  while (physical < geo.rows && geo.logical_row(physical, 1'b1) == physical) physical++;
  macro_row = geo.logical_row(physical, 1'b1);
  tb_check(physical < geo.rows, $sformatf("%s: every row keeps its number under scrambling", name));
  $display("INFO: %s: physical row %0d is macro row %0d", name, physical, macro_row);

  // Repair
  track.mem.add_fault(fault_at(FAULT_SA1, physical, 3 * geo.mux + 1));
  session = one_collar(ctrl, local_index, '{make_pair(ALG_MARCH_CM)}, scramble);
  run_and_check(apb_regs, session, 200000);
  tb_check(track.result.verdict == VERDICT_FAIL && track.result.bira == BIRA_REPAIRABLE &&
           track.passes == 1,
           $sformatf("%s scramble %0d: verdict %s BIRA %s after %0d verify passes", name, scramble,
                     track.result.verdict.name(), track.result.bira.name(), track.passes));
  tb_check(sb.fail_total(ctrl) != 0 &&
           sb.ctrl_fails[ctrl][0].row == (scramble ? physical : macro_row),
           $sformatf("%s scramble %0d: first fail record at row %0d", name, scramble,
                     sb.fail_total(ctrl) != 0 ? sb.ctrl_fails[ctrl][0].row : 0));
  read_repair(apb_regs, gidx, repaired);
  tb_check(spare_of_row(repaired, macro_row) >= 0 && used_spares(repaired) == 1,
           $sformatf("%s scramble %0d: REPAIR %s, expected one spare row on row %0d", name,
                     scramble, entry_string(repaired), macro_row));

  // Other scrambling on the repaired memory
  session = one_collar(ctrl, local_index, '{make_pair(ALG_MARCH_CM)}, !scramble);
  run_and_check(apb_regs, session, 200000);
  tb_check(track.result.verdict == VERDICT_PASS && sb.fail_total(ctrl) == 0 && track.passes == 0,
           $sformatf("%s scramble %0d: verdict %s, %0d fails, %0d verify passes", name, !scramble,
                     track.result.verdict.name(), sb.fail_total(ctrl), track.passes));
  read_alloc(apb_regs, ctrl, local_index, alloc);
  read_repair(apb_regs, gidx, current);
  tb_check(spare_of_row(alloc, macro_row) == spare_of_row(repaired, macro_row) &&
           used_spares(alloc) == used_spares(repaired),
           $sformatf("%s scramble %0d: ALLOC %s, REPAIR was %s", name, !scramble,
                     entry_string(alloc), entry_string(repaired)));
  tb_check(spare_of_row(current, macro_row) == spare_of_row(repaired, macro_row) &&
           used_spares(current) == used_spares(repaired),
           $sformatf("%s scramble %0d: REPAIR %s, was %s", name, !scramble, entry_string(current),
                     entry_string(repaired)));
  track.mem.clear_faults();
endtask
