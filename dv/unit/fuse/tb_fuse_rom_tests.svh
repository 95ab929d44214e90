// ============================================================================
// tb_fuse_rom_tests.svh : fuse tests of builds with ROM or CAM collars
// ============================================================================

localparam int STAGE_FIRST = 0;
localparam int STAGE_LAST = int'(TB_STAGES) - 1;
localparam int COLLAR_FIRST = TB_STAGE_COLLAR[STAGE_FIRST];
localparam int COLLAR_LAST = TB_STAGE_COLLAR[STAGE_LAST];
localparam logic [15:0] MARKER = 16'hA5C3;
localparam int unsigned ROM_RANDOM_RUNS = 40;

// ============================================================================
// Helpers
// ============================================================================

function automatic logic [TB_COLLARS-1:0] rom_bits();
  logic [TB_COLLARS-1:0] bits;
  for (int i = 0; i < int'(TB_COLLARS); i++) bits[i] = no_repair(i);
  return bits;
endfunction

function automatic int first_rom();
  for (int i = 0; i < int'(TB_COLLARS); i++) if (no_repair(i)) return i;
  return -1;
endfunction

function automatic int last_rom();
  for (int i = int'(TB_COLLARS) - 1; i >= 0; i--) if (no_repair(i)) return i;
  return -1;
endfunction

// One record for every collar with a stage
function automatic fuse_image staged_image();
  fuse_image image;
  image = new();
  for (int p = 0; p < int'(TB_STAGES); p++) image.put(p, TB_STAGE_COLLAR[p], random_entry());
  return image;
endfunction

// The bits that came back since the last reset or command. A readback
// returns L + 16 bits with the marker after exactly L shifts. A load or
// reload returns 2L + 32 bits, the marker again after L, and then the
// readback that follows it.
task automatic check_stream(string name, bit with_load);
  int unsigned length;
  int unsigned readback_start;
  logic [15:0] marker;
  readback_start = with_load ? 2 * TB_CHAIN_LEN + 32 : 0;
  length = readback_start + TB_CHAIN_LEN + 16;
  if (returned.size() != length) begin
    fail($sformatf("%s: %0d bits returned, expected %0d for %0d stages", name, returned.size(),
                   length, TB_CHAIN_LEN));
    return;
  end
  for (int i = 0; i < 16; i++) marker[i] = returned[readback_start+TB_CHAIN_LEN+i];
  if (marker != MARKER) fail($sformatf("%s: readback marker after L shifts is %h", name, marker));
  if (with_load) begin
    for (int i = 0; i < 16; i++) marker[i] = returned[TB_CHAIN_LEN+i];
    if (marker != MARKER) fail($sformatf("%s: load marker after L shifts is %h", name, marker));
  end
endtask

// A ROM or CAM entry keeps every spare FREE and status NONE, with the applied flag
// given
task automatic check_rom_entries(string name, bit applied);
  sno_repair_t entry;
  sno_repair_t expected;
  for (int i = 0; i < int'(TB_COLLARS); i++) begin
    if (!no_repair(i)) continue;
    read_entry(i, entry);
    expected         = '0;
    expected.applied = applied;
    if (entry !== expected) fail($sformatf("%s: entry %0d without repair is %h", name, i, entry));
  end
endtask

task automatic check_rom_held(string name, bit value);
  logic [TB_COLLARS-1:0] roms;
  roms = rom_bits();
  if ((held & roms) !== (value ? roms : '0)) begin
    fail($sformatf("%s: held %h, bits without repair expected %b", name, held, value));
  end
endtask

// ============================================================================
// Power-up load
// ============================================================================

task automatic test_rom_load();
  fuse_image image;
  image = staged_image();
  load_and_check("rom load", image);
  check_stream("rom load", 1);
  check_rom_held("rom load", 1);
  check_rom_entries("rom load", 0);

  image = new();
  load_and_check("rom load blank", image);
  check_stream("rom load blank", 1);
  check_rom_held("rom load blank", 1);
  $display("test rom load: done, %0d collars, %0d ROM, %0d CAM, %0d chain stages", TB_COLLARS,
           TB_ROMS, TB_CAMS, TB_CHAIN_LEN);
endtask

// A copy naming a ROM or CAM collar is bad, whatever its CRC and mark, and the
// slots behind it are still read
task automatic test_rom_records();
  fuse_image   image;
  fuse_expect  expect_load;
  sno_repair_t used_first;
  sno_repair_t used_last;
  sno_repair_t later;
  int          rom_a;
  int          rom_b;
  rom_a      = first_rom();
  rom_b      = last_rom();
  image      = new();
  used_first = random_entry();
  used_last  = random_entry();
  later      = random_entry();
  image.put_copy(0, 0, encode(rom_a, random_entry()));
  image.put_copy(0, 1, encode(COLLAR_FIRST, used_first));
  image.put_copy(1, 0, encode(COLLAR_LAST, used_last));
  image.put_copy(1, 1, encode(rom_b, used_last));
  image.put(2, rom_a, random_entry());
  image.put_copy(3, 0, encode(rom_b, random_entry()));
  image.put(4, COLLAR_FIRST, later);
  expect_load = new();
  expect_load.load(image);
  if (expect_load.warnings != 6 || expect_load.errors != 2 || expect_load.records != 3 ||
      expect_load.table_entry[COLLAR_FIRST] != later ||
      expect_load.table_entry[COLLAR_LAST] != used_last) begin
    fail("rom records: model outcome");
  end
  load_and_check("rom records", image);
  check_rom_entries("rom records", 0);
  $display("test rom records: done");
endtask

task automatic test_rom_chain_faults();
  fuse_image image;
  chain_mode_e modes[4] = '{CHAIN_STUCK0, CHAIN_STUCK1, CHAIN_LONG, CHAIN_SHORT};
  image = staged_image();
  foreach (modes[i]) begin
    load_and_check($sformatf("rom chain %s", modes[i].name()), image, modes[i]);
    check_rom_held($sformatf("rom chain %s", modes[i].name()), 0);
  end
  load_and_check("rom chain good after faults", image);
  check_rom_held("rom chain good after faults", 1);
  $display("test rom chain faults: done");
endtask

// ============================================================================
// Readback and reload
// ============================================================================

task automatic test_rom_readback();
  int unsigned cycles;
  load_and_check("rom readback: load", staged_image());
  readback_and_check("rom readback", 0, ERR_NONE, cycles);
  check_stream("rom readback", 0);
  check_rom_held("rom readback", 1);
  if (cycles > READBACK_BUDGET) fail($sformatf("rom readback takes %0d cycles", cycles));

  // Mismatches are named by the collars of their stages only
  force_value = stage_update[COLLAR_LAST] ^ (CHAIN_W'(1) << ($urandom % CHAIN_W));
  force g_stage[STAGE_LAST].u_repair.update_q = force_value;
  release g_stage[STAGE_LAST].u_repair.update_q;
  readback_and_check("rom readback: last stage flipped", 0, ERR_CHAIN, cycles);
  if (chain_first != GCOLLAR_W'(COLLAR_LAST) || !chain_mismatch) fail("rom readback: last stage");
  check_rom_held("rom readback: last stage flipped", 1);

  force_value = stage_update[COLLAR_FIRST] ^ (CHAIN_W'(1) << ($urandom % CHAIN_W));
  force g_stage[STAGE_FIRST].u_repair.update_q = force_value;
  release g_stage[STAGE_FIRST].u_repair.update_q;
  readback_and_check("rom readback: first stage flipped", 0, ERR_CHAIN, cycles);
  if (chain_first != GCOLLAR_W'(COLLAR_FIRST)) fail("rom readback: first stage not named");
  check_rom_held("rom readback: first stage flipped", 1);

  // A marker that does not return clears every held bit, ROM and CAM included
  chain_mode = CHAIN_STUCK1;
  readback_and_check("rom readback: stuck at 1", 1, ERR_CHAIN, cycles);
  check_rom_held("rom readback: stuck at 1", 0);
  chain_mode = CHAIN_GOOD;

  // A failed reload keeps them clear, a good one sets them and the applied
  // flag of every entry, ROM and CAM entries included
  broken_link  = STAGE_LAST;
  broken_value = 1'b0;
  reload_and_check("rom reload: broken link", 0, ERR_CHAIN, 0);
  check_rom_held("rom reload: broken link", 0);
  broken_link = -1;
  reload_and_check("rom reload", 1, ERR_NONE, 1, COLLAR_FIRST, COLLAR_LAST);
  check_stream("rom reload", 1);
  check_rom_held("rom reload", 1);
  check_rom_entries("rom reload", 1);

  // A failed reload after a good one keeps them set
  broken_link  = STAGE_FIRST;
  broken_value = 1'b1;
  reload_and_check("rom reload: broken first link", 0, ERR_CHAIN, 0);
  check_rom_held("rom reload: broken first link", 1);
  if (repair_ready !== 1'b1) fail("rom reload: repair_ready fell after a failed reload");
  broken_link = -1;
  $display("test rom readback: done");
endtask

// Results naming a ROM or CAM collar move neither its held bit nor its entry
task automatic test_rom_results();
  int unsigned           cycles;
  logic [TB_COLLARS-1:0] roms;
  sno_repair_t           entry;
  roms = rom_bits();
  load_and_check("rom results: load", staged_image());

  @(negedge clk);
  held_clear = roms;
  @(negedge clk);
  held_clear = '0;
  @(negedge clk);
  if (held !== '1 || repair_ready !== 1'b1) fail("rom results: lost result cleared the bit of a collar without repair");

  chain_mode = CHAIN_STUCK0;
  readback_and_check("rom results: broken", 1, ERR_CHAIN, cycles);
  chain_mode = CHAIN_GOOD;
  @(negedge clk);
  held_set = '1;
  @(negedge clk);
  held_set = '0;
  @(negedge clk);
  if (held !== ~roms || repair_ready !== 1'b0) begin
    fail($sformatf("rom results: held %h after held results on every collar", held));
  end
  readback_and_check("rom results: readback", 0, ERR_CHAIN, cycles);
  check_rom_held("rom results: readback", 1);

  for (int i = 0; i < int'(TB_COLLARS); i++) begin
    if (!no_repair(i)) continue;
    entry = random_entry();
    write_entry(i, entry);
  end
  check_rom_entries("rom results: table write", 0);
  $display("test rom results: done");
endtask

// ============================================================================
// Programming
// ============================================================================

task automatic test_rom_program();
  fuse_image   image;
  fuse_image   expected;
  fuse_expect  fused;
  sno_repair_t table_now[];
  int unsigned next_slot;
  sno_err_e    code;

  image = new();
  image.put(0, COLLAR_LAST, random_entry());
  load_and_check("rom program: load", image);
  fused = new();
  fused.load(image);
  table_now = new[TB_COLLARS];
  foreach (table_now[i]) begin
    table_now[i] = random_entry();
    write_entry(i, table_now[i]);
    if (no_repair(i)) table_now[i] = '0;
  end
  check_rom_entries("rom program: table", 0);

  expected = new();
  expected.words = image.words;
  next_slot = fused.next_slot;
  code = program_model(expected, fused, table_now, next_slot);
  if (next_slot != TB_STAGES + 1) fail($sformatf("rom program: model owes %0d records", next_slot - 1));
  program_otp();
  if (fuse_error != code) fail($sformatf("rom program: error %s", fuse_error.name()));
  check_image("rom program", expected);

  otp_read_image(image);
  load_and_check("rom program: power-up", image);
  check_rom_held("rom program: power-up", 1);
  $display("test rom program: done, %0d records appended", next_slot - 1);
endtask

// ============================================================================
// Random records over every collar
// ============================================================================

task automatic test_rom_random();
  int unsigned errors;
  int unsigned warnings;
  int unsigned records;
  errors   = 0;
  warnings = 0;
  records  = 0;
  for (int run = 0; run < int'(ROM_RANDOM_RUNS); run++) begin
    fuse_image  image;
    fuse_expect expect_load;
    int         count;
    int         damage;
    image = new();
    count = 1 + int'($urandom % 12);
    u_otp.random_latency = run[0];
    for (int slot = 0; slot < count; slot++) begin
      image.put(slot, int'($urandom % TB_COLLARS), random_entry());
      damage = $urandom % 6;
      unique case (damage)
        0: flip_bit(image, slot, 0);
        1: blank_copy(image, slot, 1);
        2: image.put_copy(slot, 1, encode(int'($urandom % TB_COLLARS), random_entry()));
        default: ;
      endcase
    end
    expect_load = new();
    expect_load.load(image);
    errors += expect_load.errors;
    warnings += expect_load.warnings;
    records += expect_load.records;
    load_and_check($sformatf("rom random run %0d", run), image);
    check_stream($sformatf("rom random run %0d", run), 1);
  end
  u_otp.random_latency = 1'b0;
  u_otp.latency = 4;
  $display("test rom random: %0d power-ups, %0d records used, %0d FUSE errors, %0d warnings",
           ROM_RANDOM_RUNS, records, errors, warnings);
endtask

// ============================================================================
// Test list
// ============================================================================

task automatic run_tests();
  test_rom_load();
  test_rom_records();
  test_rom_chain_faults();
  test_rom_readback();
  test_rom_results();
  test_rom_program();
  test_rom_random();
endtask
