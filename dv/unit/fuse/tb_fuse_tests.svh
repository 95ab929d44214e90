// ============================================================================
// tb_fuse_tests.svh : directed and random fuse tests
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

function automatic void flip_bit(fuse_image image, int slot, bit copy_b);
  int index;
  index = (copy_b ? int'(COPY_B) : 0) + 4 * slot + int'($urandom % 4);
  image.words[index] = image.words[index] ^ (32'h1 << ($urandom % 32));
endfunction

function automatic void blank_copy(fuse_image image, int slot, bit copy_b);
  for (int i = 0; i < 4; i++) image.words[(copy_b ? int'(COPY_B) : 0)+4*slot+i] = '0;
endfunction

function automatic int unsigned otp_programs();
  int unsigned total;
  total = 0;
  foreach (u_otp.programs[i]) total += u_otp.programs[i];
  return total;
endfunction

function automatic sno_repair_t unrepairable_entry();
  sno_repair_t entry;
  entry        = random_entry();
  entry.status = BIRA_UNREPAIRABLE;
  return entry;
endfunction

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
// Programming
// ============================================================================

// Records owed in collar order, as the datasheet defines them
function automatic sno_err_e program_model(fuse_image image, fuse_expect fused, sno_repair_t table_now[],
                                     ref int unsigned next_slot);
  for (int collar = 0; collar < int'(TB_COLLARS); collar++) begin
    sno_repair_t entry;
    bit          any;
    entry = table_now[collar];
    any   = 0;
    for (int s = 0; s < int'(TB_CFG.spare_rows); s++) any |= (entry.rows[s].state != SPARE_FREE);
    for (int s = 0; s < int'(TB_CFG.spare_cols); s++) any |= (entry.cols[s].state != SPARE_FREE);
    if (entry.status != BIRA_REPAIRABLE || !any) continue;
    if (fused.fused[collar] && {entry.cols, entry.rows} ==
        {fused.table_entry[collar].cols, fused.table_entry[collar].rows}) begin
      continue;
    end
    if (next_slot == SLOTS) return ERR_OTP_FULL;
    image.put(int'(next_slot), collar, entry);
    next_slot++;
    fused.fused[collar]       = 1;
    fused.table_entry[collar] = entry;
  end
  return ERR_NONE;
endfunction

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
