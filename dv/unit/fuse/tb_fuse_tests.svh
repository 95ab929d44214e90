// ============================================================================
// tb_fuse_tests.svh : directed and random fuse tests
// ============================================================================

// ============================================================================
// Power-up load
// ============================================================================

task automatic test_empty();
  fuse_image image;
  image = new();
  load_and_check("empty", image);
  if (u_otp.reads != 8) fail($sformatf("empty: %0d OTP reads, expected 8", u_otp.reads));
  $display("test empty: done");
endtask

task automatic test_records();
  fuse_image image;
  int collars[5] = '{0, 5, 17, 40, int'(TB_COLLARS) - 1};
  image = new();
  foreach (collars[i]) image.put(i, collars[i], random_entry());
  load_and_check("records", image);
  $display("test records: done");
endtask

task automatic test_supersede();
  fuse_image   image;
  fuse_expect  expect_load;
  sno_repair_t later;
  image = new();
  later = random_entry();
  image.put(0, 9, random_entry());
  image.put(1, 2, random_entry());
  image.put(2, 9, later);
  expect_load = new();
  expect_load.load(image);
  if (expect_load.table_entry[9] != later) fail("supersede: model keeps the earlier record");
  load_and_check("supersede", image);
  $display("test supersede: done");
endtask

task automatic test_one_bad_copy();
  fuse_image  image;
  fuse_expect expect_load;
  image = new();
  image.put(0, 4, random_entry());
  image.put(1, 8, random_entry());
  flip_bit(image, 0, 0);
  flip_bit(image, 1, 1);
  expect_load = new();
  expect_load.load(image);
  if (expect_load.warnings != 2 || expect_load.errors != 0 || expect_load.records != 2) begin
    fail("one bad copy: model outcome");
  end
  load_and_check("one bad copy", image);
  $display("test one bad copy: done");
endtask

task automatic test_both_bad();
  fuse_image   image;
  fuse_expect  expect_load;
  sno_repair_t earlier;
  image   = new();
  earlier = random_entry();
  image.put(0, 3, earlier);
  image.put(1, 3, random_entry());
  image.put(2, 7, random_entry());
  flip_bit(image, 1, 0);
  flip_bit(image, 1, 1);
  expect_load = new();
  expect_load.load(image);
  if (expect_load.errors != 1 || expect_load.table_entry[3] != earlier) begin
    fail("both bad: model outcome");
  end
  load_and_check("both bad", image);
  $display("test both copies bad: done");
endtask

task automatic test_copies_differ();
  fuse_image   image;
  fuse_expect  expect_load;
  sno_repair_t first;
  sno_repair_t second;
  image = new();
  first = random_entry();
  do second = random_entry(); while (second == first);
  image.put_copy(0, 0, encode(11, first));
  image.put_copy(0, 1, encode(11, second));
  image.put(1, 12, random_entry());
  expect_load = new();
  expect_load.load(image);
  if (expect_load.errors != 1 || expect_load.fused[11]) fail("copies differ: model outcome");
  load_and_check("copies differ", image);
  $display("test copies differ: done");
endtask

// A blank copy A with a good copy B is a record, not the end of the records
task automatic test_copy_a_blank();
  fuse_image  image;
  fuse_expect expect_load;
  image = new();
  image.put(0, 1, random_entry());
  image.put(1, 20, random_entry());
  image.put(2, 30, random_entry());
  blank_copy(image, 1, 0);
  expect_load = new();
  expect_load.load(image);
  if (expect_load.records != 3 || expect_load.warnings != 1) fail("copy A blank: model outcome");
  load_and_check("copy A blank", image);
  $display("test copy A blank: done");
endtask

task automatic test_chain_faults();
  fuse_image image;
  chain_mode_e modes[4] = '{CHAIN_STUCK0, CHAIN_STUCK1, CHAIN_LONG, CHAIN_SHORT};
  image = new();
  for (int i = 0; i < 6; i++) image.put(i, int'($urandom % TB_COLLARS), random_entry());
  foreach (modes[i]) load_and_check($sformatf("chain %s", modes[i].name()), image, modes[i]);
  load_and_check("chain good after faults", image);
  $display("test chain faults: done");
endtask

// ============================================================================
// Readback and reload
// ============================================================================

localparam int FLIP_A = 5;
localparam int FLIP_B = 37;
localparam int FLIP_C = 50;

function automatic fuse_image record_image();
  fuse_image image;
  image = new();
  image.put(0, FLIP_A, random_entry());
  image.put(1, FLIP_B, random_entry());
  image.put(2, 12, random_entry());
  image.put(3, int'(TB_COLLARS) - 1, random_entry());
  return image;
endfunction

task automatic test_readback_pass();
  int unsigned cycles;
  load_and_check("readback pass: load", record_image());
  readback_and_check("readback pass", 0, ERR_NONE, cycles);
  $display("test readback pass: done, %0d cycles", cycles);
  if (cycles > READBACK_BUDGET) fail($sformatf("readback takes %0d cycles", cycles));
endtask

task automatic test_readback_stuck();
  int unsigned cycles;
  load_and_check("readback stuck: load", record_image());
  chain_mode = CHAIN_STUCK0;
  readback_and_check("readback stuck at 0", 1, ERR_CHAIN, cycles);
  chain_mode = CHAIN_STUCK1;
  readback_and_check("readback stuck at 1", 1, ERR_CHAIN, cycles);

  // A readback that passes again does not clear CHAIN, a reload does
  chain_mode = CHAIN_GOOD;
  readback_and_check("readback after repair", 0, ERR_CHAIN, cycles);
  reload_and_check("reload after stuck", 1, ERR_NONE, 1);
  $display("test readback stuck: done");
endtask

task automatic test_readback_broken_link();
  int unsigned cycles;
  load_and_check("broken link: load", record_image());
  broken_link  = 20;
  broken_value = 1'b0;
  readback_and_check("broken link at 0", 1, ERR_CHAIN, cycles);
  broken_value = 1'b1;
  reload_and_check("reload with broken link", 0, ERR_CHAIN, 0);

  // The same link broken at power-up fails the load check
  load_and_check("broken link at power-up", record_image(), CHAIN_GOOD, 0);
  broken_link = -1;
  reload_and_check("reload after broken link", 1, ERR_NONE, 1);
  $display("test readback broken link: done");
endtask

// Update stage bits are flipped by forcing the stage, as a dropped bit would
task automatic test_readback_flipped_bit();
  int unsigned        cycles;
  load_and_check("flipped bit: load", record_image());

  force_value = stage_update[FLIP_B] ^ (CHAIN_W'(1) << ($urandom % CHAIN_W));
  force g_stage[FLIP_B].u_repair.update_q = force_value;
  release g_stage[FLIP_B].u_repair.update_q;
  readback_and_check("one flipped bit", 0, ERR_CHAIN, cycles);
  if (held[FLIP_B] !== 1'b0 || chain_first != GCOLLAR_W'(FLIP_B)) fail("one flipped bit: collar");

  force_value = stage_update[FLIP_A] ^ (CHAIN_W'(1) << ($urandom % CHAIN_W));
  force g_stage[FLIP_A].u_repair.update_q = force_value;
  release g_stage[FLIP_A].u_repair.update_q;
  force_value = stage_update[FLIP_C] ^ (CHAIN_W'(1) << ($urandom % CHAIN_W));
  force g_stage[FLIP_C].u_repair.update_q = force_value;
  release g_stage[FLIP_C].u_repair.update_q;
  readback_and_check("three flipped collars", 0, ERR_CHAIN, cycles);
  if (chain_first != GCOLLAR_W'(FLIP_A)) fail("three flipped collars: not the lowest first");
  $display("test readback flipped bit: done");
endtask

// A stage that keeps a wrong bit through the power-up load, then a reload
// once it is released
task automatic test_reload_after_failure();
  fuse_image             image;
  fuse_expect            expect_load;
  int unsigned           cycles;
  logic [TB_COLLARS-1:0] expected;
  sno_repair_t           entry;

  image = record_image();
  expect_load = new();
  expect_load.load(image);
  force_value = expect_load.table_entry[FLIP_B][CHAIN_W-1:0] ^
      (CHAIN_W'(1) << ($urandom % CHAIN_W));
  force g_stage[FLIP_B].u_repair.update_q = force_value;
  power_up(image, CHAIN_GOOD, cycles);
  expected = '1;
  expected[FLIP_B] = 1'b0;
  check_held("dropped bit at power-up", expected, 32'h100 | FLIP_B);
  if (fuse_error != ERR_CHAIN || chain_events != 1 || update_pulses != 1) begin
    fail($sformatf("dropped bit at power-up: error %s, %0d chain events", fuse_error.name(),
                   chain_events));
  end
  reg_check("dropped bit at power-up", 1'b0, HUB_FUSE_STATUS, '0, ST_OK, {26'h0, 1'b1, 1'b0,
                                                                         ERR_CHAIN});
  reg_check("dropped bit at power-up", 1'b1, HUB_RUN_START, 32'h1, ST_OK);
  if (repair_ready !== 1'b0) fail("dropped bit at power-up: repair_ready high");

  // Still stuck: the reload cannot fix it
  reload_and_check("reload with stuck stage", 1, ERR_CHAIN, 0);
  release g_stage[FLIP_B].u_repair.update_q;

  // A changed table entry goes to its collar, and the other collars keep
  // their pins
  entry = random_entry();
  write_entry(12, entry);
  reload_and_check("reload after release", 1, ERR_NONE, 1, 12, FLIP_B);
  entry.applied = 1'b1;
  if (stage_update[12] !== entry[CHAIN_W-1:0]) fail("reload: collar 12 misses its new entry");
  if (repair_ready !== 1'b1) fail("reload: repair_ready low");
  $display("test reload after failure: done, load with readback %0d cycles", cycles);
endtask

// A reload whose check fails leaves the held bits of collars that were
// restored, whole or partial, and repair_ready_o with them
task automatic test_failed_reload_keeps_held();
  int unsigned           cycles;
  logic [TB_COLLARS-1:0] expected;
  load_and_check("failed reload: load", record_image());
  broken_link  = 33;
  broken_value = 1'b1;
  reload_and_check("failed reload, all held", 0, ERR_CHAIN, 0);
  if (held !== '1 || repair_ready !== 1'b1) fail("failed reload, all held: held bits lost");
  broken_link = -1;

  force_value = stage_update[FLIP_B] ^ (CHAIN_W'(1) << ($urandom % CHAIN_W));
  force g_stage[FLIP_B].u_repair.update_q = force_value;
  release g_stage[FLIP_B].u_repair.update_q;
  readback_and_check("failed reload: mismatch", 0, ERR_CHAIN, cycles);
  expected = '1;
  expected[FLIP_B] = 1'b0;
  if (held !== expected) fail("failed reload: mismatch did not clear one bit");
  broken_link  = 7;
  broken_value = 1'b0;
  reload_and_check("failed reload, one not held", 0, ERR_CHAIN, 0);
  if (held !== expected || repair_ready !== 1'b0) fail("failed reload, one not held: held bits");
  broken_link = -1;
  reload_and_check("failed reload: reload", 1, ERR_NONE, 1, FLIP_B);
  $display("test failed reload keeps held: done");
endtask

// Every entry is shifted with applied set and its table flag rises in the
// cycle its update lands, so no active spare shows applied clear
task automatic test_reload_sets_applied();
  sno_repair_t           entry;
  sno_repair_t           changed;
  logic [TB_COLLARS-1:0] applied_at_update;
  int unsigned           updates_seen;
  load_and_check("applied: load", record_image());
  changed         = random_entry();
  changed.applied = 1'b0;
  write_entry(FLIP_C, changed);
  read_entry(FLIP_C, entry);
  if (entry.applied !== 1'b0) fail("applied: table write did not clear the flag");
  updates_seen = 0;
  fork
    reload_and_check("applied: reload", 1, ERR_NONE, 1, FLIP_C);
    begin
      @(posedge clk iff (rst_n && chain_update));
      updates_seen++;
      @(negedge clk);
      applied_at_update = u_table.applied_q[TB_COLLARS-1:0];
    end
  join
  if (updates_seen != 1) fail("applied: reload update not seen");
  else if (applied_at_update !== '1) begin
    fail($sformatf("applied: flags %h in the cycle after the update", applied_at_update));
  end
  for (int i = 0; i < int'(TB_COLLARS); i++) begin
    read_entry(i, entry);
    if (entry.applied !== 1'b1) fail($sformatf("applied: entry %0d applied clear", i));
    if (stage_update[i] !== entry[CHAIN_W-1:0]) begin
      fail($sformatf("applied: stage %0d is %h, table %h", i, stage_update[i], entry));
    end
    if (stage_update[i][CHAIN_W-1] !== 1'b1) fail($sformatf("applied: stage %0d applied clear", i));
  end
  changed.applied = 1'b1;
  if (stage_update[FLIP_C] !== changed[CHAIN_W-1:0]) fail("applied: changed entry not in stage");
  $display("test reload sets applied: done");
endtask

task automatic test_readback_rules();
  fuse_image image;
  image = record_image();
  load_and_check("rules: load", image);
  running = 1;
  reg_check("rules: running", 1'b1, HUB_FUSE_CTRL, 32'h2, ST_BUSY);
  reg_check("rules: running", 1'b1, HUB_FUSE_CTRL, 32'h4, ST_BUSY);
  running = 0;
  reg_check("rules", 1'b1, HUB_FUSE_CTRL, 32'h6, ST_ILLEGAL);
  reg_check("rules", 1'b1, HUB_FUSE_CTRL, 32'h5, ST_ILLEGAL);
  reg_check("rules", 1'b1, HUB_FUSE_CTRL, 32'h10, ST_ILLEGAL);
  reg_check("rules", 1'b1, HUB_FUSE_CTRL, 32'h8000_0000, ST_ILLEGAL);
  reg_check("rules", 1'b1, HUB_REPAIR_HELD_BASE, 32'h1, ST_ILLEGAL);

  // A run may start after a failed load
  load_and_check("rules: stuck load", image, CHAIN_STUCK1);
  reg_check("rules: after failed load", 1'b1, HUB_RUN_START, 32'h1, ST_OK);
  $display("test readback rules: done");
endtask

// A held result sets its bit, a result that lost its repair clears it, and
// an applied flag can be set alone
task automatic test_held_results();
  sno_repair_t        entry;
  sno_repair_t        after;
  int unsigned        cycles;
  load_and_check("held: load", record_image());
  force_value = stage_update[FLIP_A] ^ CHAIN_W'(1);
  force g_stage[FLIP_A].u_repair.update_q = force_value;
  release g_stage[FLIP_A].u_repair.update_q;
  readback_and_check("held: mismatch", 0, ERR_CHAIN, cycles);
  @(negedge clk);
  held_set[FLIP_A] = 1'b1;
  @(negedge clk);
  held_set = '0;
  if (held !== '1 || repair_ready !== 1'b1) fail("held: result did not set the held bit");

  // A PASS or FAIL result with held clear drops the bit
  @(negedge clk);
  held_clear[FLIP_B] = 1'b1;
  @(negedge clk);
  held_clear = '0;
  @(negedge clk);
  if (held[FLIP_B] !== 1'b0 || repair_ready !== 1'b0) fail("held: lost result kept the held bit");
  if ((held | (TB_COLLARS'(1) << FLIP_B)) !== '1) fail("held: lost result cleared other bits");
  held_set[FLIP_B] = 1'b1;
  @(negedge clk);
  held_set = '0;
  @(negedge clk);
  if (held !== '1) fail("held: held result did not restore the bit");

  entry = random_entry();
  entry.applied = 1'b0;
  write_entry(9, entry);
  @(negedge clk);
  applied_set[9] = 1'b1;
  @(negedge clk);
  applied_set = '0;
  read_entry(9, after);
  entry.applied = 1'b1;
  if (after != entry) fail($sformatf("held: entry %h after applied set, expected %h", after, entry));
  $display("test held results: done");
endtask

// ============================================================================
// Programming
// ============================================================================

task automatic test_program();
  fuse_image   image;
  fuse_image   expected;
  fuse_expect  fused;
  sno_repair_t table_now   [];
  sno_repair_t entry;
  int unsigned next_slot;
  int unsigned cycles;
  sno_err_e    code;
  int          changed[4] = '{6, 10, 33, int'(TB_COLLARS) - 1};

  image = new();
  image.put(0, 2, random_entry());
  image.put(1, 6, random_entry());
  load_and_check("program: first load", image);
  fused = new();
  fused.load(image);
  table_now = new[TB_COLLARS];
  foreach (table_now[i]) table_now[i] = fused.table_entry[i];

  // Unchanged, changed, new, unrepairable and spare-free entries
  foreach (changed[i]) begin
    table_now[changed[i]] = random_entry();
    write_entry(changed[i], table_now[changed[i]]);
  end
  table_now[12] = unrepairable_entry();
  write_entry(12, table_now[12]);
  entry = '0;
  entry.status = BIRA_REPAIRABLE;
  table_now[14] = entry;
  write_entry(14, entry);
  write_entry(2, table_now[2]);

  expected = new();
  expected.words = image.words;
  next_slot = fused.next_slot;
  code = program_model(expected, fused, table_now, next_slot);
  program_otp();
  if (fuse_error != code) fail($sformatf("program: error %s", fuse_error.name()));
  check_image("program", expected);
  foreach (u_otp.programs[i]) begin
    if (expected.words[i] != image.words[i] && u_otp.programs[i] != 1) begin
      fail($sformatf("program: word %0d programmed %0d times", i, u_otp.programs[i]));
    end
  end

  // Nothing is owed the second time
  foreach (u_otp.programs[i]) u_otp.programs[i] = 0;
  program_otp();
  if (otp_programs() != 0) fail($sformatf("program again: %0d words written", otp_programs()));
  if (fuse_error != ERR_NONE) fail($sformatf("program again: error %s", fuse_error.name()));

  // The next power-up loads what was written
  otp_read_image(image);
  load_and_check("program: reload", image);
  for (int i = 0; i < int'(TB_COLLARS); i++) begin
    read_entry(i, entry);
    if ((table_now[i].status == BIRA_REPAIRABLE && i != 14) &&
        {entry.cols, entry.rows} != {table_now[i].cols, table_now[i].rows}) begin
      fail($sformatf("program: collar %0d not loaded after programming", i));
    end
  end
  $display("test program: done, %0d records appended", next_slot - 2);
endtask

task automatic test_program_verify();
  fuse_image   image;
  fuse_image   expected;
  sno_repair_t first;
  sno_repair_t second;
  int unsigned retried;

  image = new();
  load_and_check("verify: empty", image);
  first = random_entry();
  write_entry(5, first);
  u_otp.stuck[3] = '1;
  program_otp();
  retried = u_otp.programs[3];
  if (fuse_error != ERR_PROGRAM_VERIFY) fail($sformatf("verify: error %s", fuse_error.name()));
  if (retried != 3) fail($sformatf("verify: failing word programmed %0d times", retried));
  for (int i = 0; i < 4; i++) begin
    if (u_otp.programs[COPY_B+i] != 1) fail("verify: copy B not written once per word");
  end

  // The used slot is skipped, and the record goes into the next one
  u_otp.stuck[3] = '0;
  program_otp();
  if (fuse_error != ERR_NONE) fail($sformatf("verify retry: error %s", fuse_error.name()));
  expected = new();
  expected.put(0, 5, first);
  expected.words[3] = '0;
  expected.put(1, 5, first);
  check_image("verify retry", expected);

  // A slot that stays blank is used again
  second = random_entry();
  write_entry(7, second);
  for (int i = 0; i < 4; i++) begin
    u_otp.stuck[8+i]        = '1;
    u_otp.stuck[COPY_B+8+i] = '1;
  end
  program_otp();
  if (fuse_error != ERR_PROGRAM_VERIFY) fail("verify blank slot: no PROGRAM_VERIFY");
  for (int i = 0; i < 4; i++) begin
    u_otp.stuck[8+i]        = '0;
    u_otp.stuck[COPY_B+8+i] = '0;
  end
  program_otp();
  expected.put(2, 7, second);
  check_image("verify blank slot", expected);

  otp_read_image(image);
  load_and_check("verify: reload", image);
  $display("test program verify: done, failing word programmed %0d times", retried);
endtask

task automatic test_otp_full();
  fuse_image   image;
  fuse_image   expected;
  fuse_expect  fused;
  sno_repair_t table_now[];
  int unsigned next_slot;
  sno_err_e    code;

  image = new();
  for (int slot = 0; slot < int'(SLOTS) - 1; slot++) begin
    image.put(slot, slot % int'(TB_COLLARS), random_entry());
  end
  load_and_check("full: load", image);
  fused = new();
  fused.load(image);
  table_now = new[TB_COLLARS];
  foreach (table_now[i]) table_now[i] = fused.table_entry[i];
  table_now[3] = random_entry();
  table_now[9] = random_entry();
  write_entry(3, table_now[3]);
  write_entry(9, table_now[9]);

  expected = new();
  expected.words = image.words;
  next_slot = fused.next_slot;
  code = program_model(expected, fused, table_now, next_slot);
  if (code != ERR_OTP_FULL) fail("full: model does not run out of slots");
  program_otp();
  if (fuse_error != ERR_OTP_FULL) fail($sformatf("full: error %s", fuse_error.name()));
  check_image("full", expected);
  $display("test OTP full: done");
endtask

// ============================================================================
// Random fuse damage over many power-ups
// ============================================================================

task automatic test_random_damage();
  int unsigned errors;
  int unsigned warnings;
  int unsigned records;
  errors   = 0;
  warnings = 0;
  records  = 0;
  for (int run = 0; run < int'(RANDOM_RUNS); run++) begin
    fuse_image  image;
    fuse_expect expect_load;
    int         count;
    int         damage;
    image = new();
    count = 1 + int'($urandom % 24);
    u_otp.random_latency = run[0];
    for (int slot = 0; slot < count; slot++) begin
      image.put(slot, int'($urandom % TB_COLLARS), random_entry());
      damage = $urandom % 10;
      unique case (damage)
        0: flip_bit(image, slot, 0);
        1: flip_bit(image, slot, 1);
        2: begin
          flip_bit(image, slot, 0);
          flip_bit(image, slot, 1);
        end
        3: blank_copy(image, slot, 0);
        4: blank_copy(image, slot, 1);
        5: image.put_copy(slot, 1, encode(int'($urandom % TB_COLLARS), random_entry()));
        6: image.words[4*slot+int'($urandom%4)] = '0;
        default: ;
      endcase
    end
    expect_load = new();
    expect_load.load(image);
    errors += expect_load.errors;
    warnings += expect_load.warnings;
    records += expect_load.records;
    load_and_check($sformatf("random run %0d", run), image);
  end
  u_otp.random_latency = 1'b0;
  u_otp.latency = 4;
  $display("test random damage: %0d power-ups, %0d records used, %0d FUSE errors, %0d warnings",
           RANDOM_RUNS, records, errors, warnings);
endtask

// ============================================================================
// Load time
// ============================================================================

task automatic test_load_time();
  fuse_image   image;
  int unsigned empty_cycles;
  int unsigned full_cycles;
  image = new();
  power_up(image, CHAIN_GOOD, empty_cycles);
  for (int slot = 0; slot < int'(SLOTS); slot++) begin
    image.put(slot, slot % int'(TB_COLLARS), random_entry());
  end
  power_up(image, CHAIN_GOOD, full_cycles);
  $display("load time, %0d collars, OTP latency %0d: %0d cycles blank, %0d cycles with all %0d slots",
           TB_COLLARS, u_otp.latency, empty_cycles, full_cycles, SLOTS);
  if (full_cycles >= LOAD_BUDGET || empty_cycles >= LOAD_BUDGET) begin
    fail($sformatf("load takes %0d cycles, budget %0d", full_cycles, LOAD_BUDGET));
  end
endtask

// ============================================================================
// Test list
// ============================================================================

task automatic run_tests();
  test_empty();
  test_records();
  test_supersede();
  test_one_bad_copy();
  test_both_bad();
  test_copies_differ();
  test_copy_a_blank();
  test_chain_faults();
  test_readback_pass();
  test_readback_stuck();
  test_readback_broken_link();
  test_readback_flipped_bit();
  test_reload_after_failure();
  test_failed_reload_keeps_held();
  test_reload_sets_applied();
  test_readback_rules();
  test_held_results();
  test_program();
  test_program_verify();
  test_otp_full();
  test_random_damage();
  test_load_time();
endtask
