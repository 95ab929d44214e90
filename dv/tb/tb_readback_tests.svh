// ============================================================================
// tb_readback_tests.svh : repair readback, reload and recovery tests
// ============================================================================

// ============================================================================
// Update stage faults
// ============================================================================

// The whole update stage is forced to the word the chain load writes, with
// one bit flipped, because not every simulator forces a bit of a variable.
// The force is held from before the load, so the readback captures it
// whenever the update happens.
bit                 update_flip       [N];
logic [CHAIN_W-1:0] update_flip_value [N];
event               update_flip_change;

for (genvar g = 0; g < N; g++) begin : g_update_force
  always @(update_flip_change) begin
    if (update_flip[g]) force dut.g_collar[g].u_collar.u_repair.update_q = update_flip_value[g];
    else release dut.g_collar[g].u_collar.u_repair.update_q;
  end
end

initial begin
  foreach (update_flip[g]) update_flip[g] = 1'b0;
end

typedef enum {
  CHAIN_INTACT,
  CHAIN_OUT_LOW,
  CHAIN_OUT_HIGH,
  CHAIN_LINK_BROKEN
} chain_fault_e;

localparam int unsigned BROKEN_LINK = N / 2;

task automatic chain_fault(chain_fault_e fault);
  case (fault)
    CHAIN_OUT_LOW:     force dut.chain[N] = 1'b0;
    CHAIN_OUT_HIGH:    force dut.chain[N] = 1'b1;
    CHAIN_LINK_BROKEN: force dut.chain[BROKEN_LINK] = 1'b1;
    default: begin
      release dut.chain[N];
      release dut.chain[BROKEN_LINK];
    end
  endcase
endtask

// Chain data word of a collar, {applied, columns, rows} of its table entry
function automatic logic [CHAIN_W-1:0] chain_word(fuse_model model, int unsigned gidx);
  sno_repair_t entry;
  entry         = model.table_entries[gidx];
  entry.applied = model.used[gidx];
  return entry[CHAIN_W-1:0];
endfunction

function automatic void flip_update(fuse_model model, int unsigned gidx, int unsigned position);
  update_flip[gidx]       = 1'b1;
  update_flip_value[gidx] = chain_word(model, gidx) ^ (CHAIN_W'(1) << position);
  ->update_flip_change;
endfunction

function automatic void release_updates();
  foreach (update_flip[g]) update_flip[g] = 1'b0;
  ->update_flip_change;
endfunction

// ============================================================================
// Records and expected state
// ============================================================================

localparam int unsigned RECOVER_GIDX = 3;
localparam int unsigned RECOVER_ROW = 9;

typedef logic [N-1:0] collar_set_t;

// Five collars with fused spares, the first and last among them
task automatic plant_records(output fuse_model model);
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

function automatic collar_set_t no_collars();
  return '0;
endfunction

typedef logic [31:0] table_words_t[4];

task automatic read_entry(reg_layer regs, int unsigned gidx, output table_words_t words);
  for (int w = 0; w < 4; w++) regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 4 * w)), words[w]);
endtask

function automatic sno_repair_t entry_from_words(table_words_t words);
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

task automatic read_held(reg_layer regs, output logic [N-1:0] held);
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
task automatic check_chain_state(reg_layer regs, fuse_model model, bit broken,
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
    tb_check(error === 1'b1, $sformatf("%s: error_o %b with INT_CHAIN set", what, error));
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
  tb_check(repair_ready === (held === '1), $sformatf("%s: repair_ready_o %b with REPAIR_HELD %h", what,
                                               repair_ready, held));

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
    if (held[g] && !pins_match(mem_req[g].red, entry_pins(entry, CFG))) begin
      wrong++;
      tb_fail($sformatf("%s: collar %0d held, pins %h, REPAIR[%0d] gives %h", what, g,
                        mem_req[g].red, g, entry_pins(entry, CFG)));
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
task automatic power_up_load(bit busy_checks, bit strap = 1'b0);
  logic [31:0] data;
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
    if (cycle - release_cycle > 700000) begin
      tb_fail($sformatf("FUSE_STATUS %h, load not ended after 700,000 cycles", data));
      break;
    end
    wait_cycles(32);
  end
  load_cycles = cycle - release_cycle;
  $display("INFO: power-up load ended within %0d cycles", load_cycles);
  tb_check(load_cycles <= 666000, $sformatf("power-up load took %0d cycles, over 2 ms", load_cycles));
endtask

// A readback or reload from APB, until busy clears. A command that never
// shows busy has done no shifting.
task automatic fuse_command(int unsigned command, string what);
  bit seen_busy;
  apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << command));
  wait_fuse_done(what, seen_busy);
  tb_check(seen_busy, $sformatf("%s: FUSE_STATUS never showed busy", what));
endtask

task automatic wait_fuse_done(string what, output bit seen_busy);
  logic [31:0] data;
  longint      start;
  start     = cycle;
  seen_busy = 1'b0;
  forever begin
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    if (data[4]) seen_busy = 1'b1;
    else break;
    if (cycle - start > 200000) begin
      tb_fail($sformatf("%s: FUSE_STATUS %h, still busy after 200,000 cycles", what, data));
      break;
    end
    wait_cycles(32);
  end
  $display("INFO: %s ended within %0d cycles", what, cycle - start);
endtask

// Pins of every collar, and the collars whose pins moved since the snapshot
sno_red_t pin_snapshot [N];
bit       pin_moved    [N];
bit       pin_watch;

task automatic watch_pins();
  for (int g = 0; g < N; g++) begin
    pin_snapshot[g] = mem_req[g].red;
    pin_moved[g]    = 1'b0;
  end
  pin_watch = 1'b1;
  fork
    while (pin_watch) begin
      @(posedge clk);
      for (int g = 0; g < N; g++) if (mem_req[g].red != pin_snapshot[g]) pin_moved[g] = 1'b1;
    end
  join_none
endtask

task automatic stop_watch();
  pin_watch = 1'b0;
  wait_cycles(2);
endtask

// ============================================================================
// Readback after a clean load
// ============================================================================

task automatic test_readback_clean();
  fuse_model    model;
  table_words_t words;
  logic [31:0]  data;
  plant_records(model);
  power_up_load(1'b1);
  tb_check(repair_ready === 1'b1, "repair_ready_o low after a clean load");
  check_chain_state(apb_regs, model, 1'b0, no_collars(), "clean load");
  for (int g = 0; g < N; g++) begin
    read_entry(apb_regs, g, words);
    tb_check(words[3][0] == model.used[g], $sformatf("REPAIR[%0d] applied %b after a clean load", g,
                                                     words[3][0]));
  end

  // A readback moves no pin
  watch_pins();
  fuse_command(FUSE_CMD_READBACK, "readback after a clean load");
  stop_watch();
  foreach (pin_moved[g]) begin
    tb_check(!pin_moved[g], $sformatf("collar %0d pins moved during a readback", g));
  end
  check_chain_state(apb_regs, model, 1'b0, no_collars(), "readback after a clean load");
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(!data[INT_CHAIN] && error === 1'b0,
           $sformatf("INT_STATUS %h, error_o %b after a clean readback", data, error));
endtask

// ============================================================================
// Chain faults at power-up
// ============================================================================

task automatic test_readback_chain_faults();
  fuse_model    model;
  collar_set_t  mismatch;
  chain_fault_e faults[3];
  string        name;
  faults = '{CHAIN_OUT_LOW, CHAIN_OUT_HIGH, CHAIN_LINK_BROKEN};
  plant_records(model);

  // No collar holds after a stuck output or a broken link, nor in a readback
  foreach (faults[i]) begin
    name = faults[i].name();
    chain_fault(faults[i]);
    power_up_load(i == 0);
    check_chain_state(apb_regs, model, 1'b1, no_collars(), {name, " load"});
    watch_pins();
    fuse_command(FUSE_CMD_READBACK, {name, " readback"});
    stop_watch();
    foreach (pin_moved[g]) begin
      tb_check(!pin_moved[g], $sformatf("%s: collar %0d pins moved during a readback", name, g));
    end
    check_chain_state(apb_regs, model, 1'b1, no_collars(), {name, " readback"});
    chain_fault(CHAIN_INTACT);
  end

  // Row address bit flipped in collar 40
  mismatch     = no_collars();
  mismatch[40] = 1'b1;
  flip_update(model, 40, 0);
  power_up_load(1'b0);
  check_chain_state(apb_regs, model, 1'b0, mismatch, "collar 40 row bit flipped");
  fuse_command(FUSE_CMD_READBACK, "readback with collar 40 flipped");
  check_chain_state(apb_regs, model, 1'b0, mismatch, "readback with collar 40 flipped");
  release_updates();

  // Flips in two collars, one without a record, name the lower
  mismatch     = no_collars();
  mismatch[17] = 1'b1;
  mismatch[50] = 1'b1;
  flip_update(model, 50, CHAIN_W - 1);
  flip_update(model, 17, MAX_SPARE_ROWS * (ROW_W + 2) + BIT_W);
  power_up_load(1'b0);
  check_chain_state(apb_regs, model, 1'b0, mismatch, "collars 17 and 50 flipped");
  release_updates();
endtask

// ============================================================================
// Recovery by reload
// ============================================================================

// Every collar whose pins already gave its entry must see them unchanged
// through the reload
task automatic reload_and_check(fuse_model model, string what);
  logic [31:0] data;
  bit          holding [N];
  int unsigned holders;
  int unsigned applied;
  holders = 0;
  for (int g = 0; g < N; g++) begin
    holding[g] = mem_req[g].red == entry_pins(model.table_entries[g], CFG);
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
    tb_check(pins_match(mem_req[g].red, entry_pins(model.table_entries[g], CFG)),
             $sformatf("%s: collar %0d pins %h, record gives %h", what, g, mem_req[g].red,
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

task automatic test_readback_reload();
  fuse_model   model;
  collar_set_t mismatch;
  plant_records(model);

  // Stuck chain output, repaired before the reload
  chain_fault(CHAIN_OUT_LOW);
  power_up_load(1'b0);
  check_chain_state(apb_regs, model, 1'b1, no_collars(), "stuck output");

  // A reload over the stuck chain fails its check and updates nothing
  watch_pins();
  fuse_command(FUSE_CMD_RELOAD, "reload over a stuck output");
  stop_watch();
  foreach (pin_moved[g]) begin
    tb_check(!pin_moved[g], $sformatf("collar %0d pins moved in a failed reload", g));
  end
  check_chain_state(apb_regs, model, 1'b1, no_collars(), "reload over a stuck output");
  chain_fault(CHAIN_INTACT);
  reload_and_check(model, "reload after a stuck output");

  // Update bit dropped in collar 0, the rest hold their fused spares
  mismatch    = no_collars();
  mismatch[0] = 1'b1;
  flip_update(model, 0, 12);
  power_up_load(1'b0);
  check_chain_state(apb_regs, model, 1'b0, mismatch, "collar 0 state bit flipped");
  release_updates();
  reload_and_check(model, "reload after a flipped update bit");

  // A reload with every collar held changes no pin
  reload_and_check(model, "reload with every collar held");
endtask

// ============================================================================
// Recovery by a test run
// ============================================================================

// One word of the repaired row, with a stuck-at-1 and a stuck-at-0 cell
task automatic recover_word(output int unsigned addr, output int unsigned bit_high,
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

task automatic test_readback_test_run();
  fuse_model    model;
  session_cfg   session;
  logic [N-1:0] held;
  logic [N-1:0] only_recovered;
  int unsigned  aborted;
  logic [31:0]  data;
  word_t        pattern;
  word_t        seen;
  int unsigned  addr;
  int unsigned  bit_high;
  int unsigned  bit_low;
  plant_records(model);
  recover_word(addr, bit_high, bit_low);
  pattern           = word_t'(16'h5A3C);
  pattern[bit_high] = 1'b0;
  pattern[bit_low]  = 1'b1;

  // The chain stays stuck, so the load applies no spare
  chain_fault(CHAIN_OUT_HIGH);
  power_up_load(1'b1);
  check_chain_state(apb_regs, model, 1'b1, no_collars(), "stuck output before the test run");
  tb_check(!pins_replace_row(mem_req[RECOVER_GIDX].red, RECOVER_ROW),
           "spare row applied although the chain load failed");

  // The faulty row reads wrong through the functional port
  client_access(RECOVER_GIDX, 1'b1, addr, pattern, seen);
  client_access(RECOVER_GIDX, 1'b0, addr, '0, seen);
  tb_check(seen == ((pattern | (word_t'(1) << bit_high)) & ~(word_t'(1) << bit_low)),
           $sformatf("row %0d without its spare read %h after writing %h", RECOVER_ROW, seen, pattern));

  // The run is allowed after a failed load and applies the fused spare
  apb_regs.lock(8'h01);
  session = one_collar(0, RECOVER_GIDX, '{make_pair(ALG_MATS_PLUS)});
  run_and_check(apb_regs, session, 200000);
  tb_check(sb.collars[RECOVER_GIDX].result.verdict == VERDICT_PASS &&
           sb.collars[RECOVER_GIDX].result.held,
           $sformatf("collar 0.%0d: verdict %s held %b after the test run", RECOVER_GIDX,
                     sb.collars[RECOVER_GIDX].result.verdict.name(),
                     sb.collars[RECOVER_GIDX].result.held));
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * RECOVER_GIDX)), data);
  tb_check(data[12], $sformatf("collar 0.%0d: RESULT %h, held clear", RECOVER_GIDX, data));
  for (int w = 0; w < 4; w++) begin
    sno_repair_t entry;
    entry         = model.table_entries[RECOVER_GIDX];
    entry.applied = 1'b1;
    apb_regs.read_check(hub(HUB_REPAIR_BASE + 12'(16 * RECOVER_GIDX + 4 * w)), repair_word(entry, 2'(w)),
                        $sformatf("REPAIR[%0d] word %0d after the test run", RECOVER_GIDX, w));
  end

  // An aborted run of collar 1.1 holds its entry too, and sets only applied
  aborted = sb.gidx_of(1, 1);
  apb_regs.lock(8'h02);
  start_session(apb_regs, one_collar(1, 1, '{make_pair(ALG_MATS_PLUS)}));
  wait (grant_open[1] === 1'b1);
  wait_cycles(2000);
  apb_regs.write(hub(HUB_RUN_ABORT), 32'h2);
  wait_done(apb_regs, 8'h02, 40000, 200);
  apb_regs.read(ctrl_reg(1, CTRL_RESULT_BASE + 12'h4), data);
  $display("INFO: collar 1.1 RESULT %h after an abort %0d cycles into its grant", data,
           cycle - grant_cycle[aborted]);
  tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == ERR_ABORTED && data[12],
           $sformatf("collar 1.1: RESULT %h after an abort in mid-run, expected ABORTED with held", data));
  for (int w = 0; w < 4; w++) begin
    sno_repair_t entry;
    entry         = model.table_entries[aborted];
    entry.applied = 1'b1;
    apb_regs.read_check(hub(HUB_REPAIR_BASE + 12'(16 * aborted + 4 * w)), repair_word(entry, 2'(w)),
                        $sformatf("REPAIR[%0d] word %0d after an aborted run", aborted, w));
  end
  tb_check(pins_match(mem_req[aborted].red, entry_pins(model.table_entries[aborted], CFG)),
           $sformatf("collar 1.1 pins %h after an aborted run, record gives %h", mem_req[aborted].red,
                     entry_pins(model.table_entries[aborted], CFG)));

  read_held(apb_regs, held);
  only_recovered               = '0;
  only_recovered[RECOVER_GIDX] = 1'b1;
  only_recovered[aborted]      = 1'b1;
  tb_check(held == only_recovered, $sformatf("REPAIR_HELD %h after the test runs", held));
  tb_check(repair_ready === 1'b0, "repair_ready_o high with two collars held");

  // A reload over the stuck chain fails and keeps both held bits
  watch_pins();
  fuse_command(FUSE_CMD_RELOAD, "reload over a stuck output after the test runs");
  stop_watch();
  foreach (pin_moved[g]) begin
    tb_check(!pin_moved[g], $sformatf("collar %0d pins moved in a failed reload", g));
  end
  check_chain_state(apb_regs, model, 1'b1, no_collars(), "reload over a stuck output after the test runs",
                    1'b0, only_recovered);
  tb_check(pins_match(mem_req[RECOVER_GIDX].red, entry_pins(model.table_entries[RECOVER_GIDX], CFG)),
           $sformatf("collar 0.%0d pins %h after the test run, record gives %h", RECOVER_GIDX,
                     mem_req[RECOVER_GIDX].red, entry_pins(model.table_entries[RECOVER_GIDX], CFG)));

  // The spare row now serves the functional port
  client_access(RECOVER_GIDX, 1'b1, addr, pattern, seen);
  client_access(RECOVER_GIDX, 1'b0, addr, '0, seen);
  tb_check(seen == pattern, $sformatf("row %0d on its spare read %h after writing %h", RECOVER_ROW, seen,
                                      pattern));
  pattern = ~pattern & sb.collars[RECOVER_GIDX].geo.width_mask;
  client_access(RECOVER_GIDX, 1'b1, addr, pattern, seen);
  client_access(RECOVER_GIDX, 1'b0, addr, '0, seen);
  tb_check(seen == pattern, $sformatf("row %0d on its spare read %h after writing %h", RECOVER_ROW, seen,
                                      pattern));

  // With the chain repaired a reload brings the rest
  chain_fault(CHAIN_INTACT);
  reload_and_check(model, "reload after the test runs");
  sb.collars[RECOVER_GIDX].mem.clear_faults();
endtask

// ============================================================================
// FUSE_CTRL rules
// ============================================================================

task automatic test_readback_fuse_ctrl();
  fuse_model   model;
  logic [31:0] data;
  logic [31:0] illegal[8];
  int unsigned programs;
  bit          busy_seen;
  illegal = '{32'h3, 32'h5, 32'h6, 32'h7, 32'h8, 32'h10, 32'h8000_0002, 32'hFFFF_FFFF};
  plant_records(model);
  power_up_load(1'b1);
  check_chain_state(apb_regs, model, 1'b0, no_collars(), "clean load");

  // Reserved values, zero and the read-only registers
  programs = u_otp.programs;
  foreach (illegal[i]) begin
    jtag_regs.write(hub(HUB_FUSE_CTRL), illegal[i], ST_ILLEGAL);
    jtag_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[5:4] == 2'b10, $sformatf("FUSE_STATUS %h after FUSE_CTRL %h", data, illegal[i]));
  end
  jtag_regs.write(hub(HUB_FUSE_CTRL), 32'h0);
  jtag_regs.read(hub(HUB_FUSE_STATUS), data);
  tb_check(data[5:4] == 2'b10, $sformatf("FUSE_STATUS %h after FUSE_CTRL 0", data));
  jtag_regs.read_check(hub(HUB_FUSE_CTRL), 32'h0, "FUSE_CTRL read");
  jtag_regs.write(hub(HUB_FUSE_CHAIN), 32'h0, ST_ILLEGAL);
  jtag_regs.write(hub(HUB_REPAIR_HELD_BASE), 32'h0, ST_ILLEGAL);
  tb_check(u_otp.programs == programs, "a refused FUSE_CTRL write programmed the OTP");
  check_chain_state(apb_regs, model, 1'b0, no_collars(), "after refused commands");

  // Commands and runs while a readback or a reload is busy. APB reports a
  // refusal only as an error, so one exact status per command comes from
  // JTAG. JTAG is too slow for more within a readback.
  apb_regs.lock(8'h01);
  jtag_regs.lock(8'h02);
  for (int command = FUSE_CMD_READBACK; command <= FUSE_CMD_RELOAD; command++) begin
    apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << command));
    jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << (FUSE_CMD_READBACK + FUSE_CMD_RELOAD - command)),
                    ST_BUSY);
    apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_READBACK), ST_BUSY);
    apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_RELOAD), ST_BUSY);
    apb_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_PROGRAM), ST_BUSY);
    apb_regs.write(hub(HUB_RUN_START), 32'h1, ST_BUSY);
    apb_regs.read(hub(HUB_FUSE_STATUS), data);
    tb_check(data[4], $sformatf("FUSE_STATUS %h, command %0d ended before the BUSY checks", data,
                                command));
    if (command == FUSE_CMD_RELOAD) begin
      jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_RELOAD), ST_BUSY);
      jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_PROGRAM), ST_BUSY);
      jtag_regs.write(hub(HUB_RUN_START), 32'h2, ST_BUSY);
      apb_regs.read(hub(HUB_FUSE_STATUS), data);
      tb_check(data[4], $sformatf("FUSE_STATUS %h, reload ended before the BUSY checks", data));
    end
    wait_fuse_done($sformatf("command %0d", command), busy_seen);
    check_chain_state(apb_regs, model, 1'b0, no_collars(), $sformatf("after command %0d", command));
  end
  tb_check(u_otp.programs == programs, "a refused program command wrote the OTP");

  // Readback and reload while a controller runs
  start_session(apb_regs, one_collar(0, 11, '{make_pair(ALG_MARCH_CM)}));
  jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_READBACK), ST_BUSY);
  jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_RELOAD), ST_BUSY);
  jtag_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(data[0], $sformatf("RUN_STATUS %h, the run ended before the BUSY checks", data));
  jtag_regs.read(hub(HUB_FUSE_STATUS), data);
  tb_check(data[4] == 1'b0, $sformatf("FUSE_STATUS %h, a command refused during the run started", data));
  wait_done(apb_regs, 8'h01, 200000, 500);
  check_results(apb_regs, sb.sessions[0]);
  model.table_entries[11].status  = BIRA_REPAIRABLE;
  model.table_entries[11].applied = 1'b1;

  // The run wrote the entry at grant, so a readback still passes
  fuse_command(FUSE_CMD_READBACK, "readback after a test run");
  check_chain_state(apb_regs, model, 1'b0, no_collars(), "readback after a test run");
endtask

// ============================================================================
// Recovery by the power-on run
// ============================================================================

// The strap run starts when the failed load ends, and its grants write every
// collar's entry, so repair_ready_o rises at its end without a reload
task automatic test_readback_power_on_run();
  fuse_model    model;
  session_cfg   sessions[NUM_CTRL];
  logic [31:0]  data;
  logic [N-1:0] held;
  bit           ok;
  word_t        pattern;
  word_t        seen;
  int unsigned  addr;
  int unsigned  bit_high;
  int unsigned  bit_low;
  plant_records(model);
  recover_word(addr, bit_high, bit_low);
  for (int c = 0; c < NUM_CTRL; c++) begin
    sessions[c]      = new(c);
    sessions[c].mask = 16'((1 << PER_CTRL) - 1);
    sessions[c].pairs.push_back(make_pair(ALG_MATS_PLUS));
  end

  // Failed load with the strap set
  chain_fault(CHAIN_OUT_LOW);
  fork
    power_up_load(1'b0, 1'b1);
    begin
      @(posedge rst_n);
      foreach (sessions[c]) sb.expect_session(sessions[c]);
    end
  join
  jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_READBACK), ST_BUSY);
  jtag_regs.write(hub(HUB_FUSE_CTRL), 32'(1 << FUSE_CMD_RELOAD), ST_BUSY);
  apb_regs.read(hub(HUB_RUN_STATUS), data);
  tb_check(data[7:0] == 8'h0F, $sformatf("RUN_STATUS %h after a failed load with the strap set", data));
  apb_regs.read(hub(HUB_FUSE_STATUS), data);
  tb_check(data[3:0] == ERR_CHAIN, $sformatf("FUSE_STATUS %h after a failed load", data));
  apb_regs.read_check(hub(HUB_FUSE_CHAIN), 32'h200, "FUSE_CHAIN after a failed load");
  tb_check(repair_ready === 1'b0, "repair_ready_o high after a failed load");

  // Every collar tested and held
  apb_regs.poll(hub(HUB_RUN_STATUS), 32'h0000_FFFF, 32'h0000_0F00, 40000, ok, data);
  tb_check(ok, $sformatf("RUN_STATUS %h, power-on run not done", data));
  for (int c = 0; c < NUM_CTRL; c++) check_results(apb_regs, sessions[c]);
  read_held(apb_regs, held);
  tb_check(held == '1, $sformatf("REPAIR_HELD %h after the power-on run", held));
  tb_check(repair_ready === 1'b1, "repair_ready_o low with every collar held");
  for (int g = 0; g < N; g++) begin
    tb_check(pins_match(mem_req[g].red, entry_pins(model.table_entries[g], CFG)),
             $sformatf("collar %0d pins %h after the power-on run, record gives %h", g,
                       mem_req[g].red, entry_pins(model.table_entries[g], CFG)));
    model.table_entries[g].status  = BIRA_REPAIRABLE;
    model.table_entries[g].applied = 1'b1;
  end
  pattern = word_t'(16'hC3A5);
  client_access(RECOVER_GIDX, 1'b1, addr, pattern, seen);
  client_access(RECOVER_GIDX, 1'b0, addr, '0, seen);
  tb_check(seen == pattern, $sformatf("row %0d on its spare read %h after writing %h", RECOVER_ROW, seen,
                                      pattern));

  // With the chain repaired a readback agrees, and the CHAIN error stays
  chain_fault(CHAIN_INTACT);
  fuse_command(FUSE_CMD_READBACK, "readback after the power-on run");
  check_chain_state(apb_regs, model, 1'b0, no_collars(), "readback after the power-on run", 1'b1);
  sb.collars[RECOVER_GIDX].mem.clear_faults();
  por_run = 1'b0;
endtask
