// ============================================================================
// tb_fuse_steps.svh : fuse test steps, checks and models
// ============================================================================

// ============================================================================
// OTP damage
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
// Readback and reload
// ============================================================================

logic [CHAIN_W-1:0] stage_snapshot[TB_COLLARS];
sno_red_t           red_snapshot  [TB_COLLARS];
bit                 red_watch;
bit                 red_skip      [TB_COLLARS];
logic [CHAIN_W-1:0] force_value;

// Redundancy pins of every collar must hold while a readback runs, and
// while a reload rewrites entries the collars already hold
always @(negedge clk) begin
  if (rst_n && red_watch) begin
    foreach (stage_red[i]) begin
      if (!red_skip[i] && stage_red[i] !== red_snapshot[i]) begin
        fail($sformatf("redundancy pins of collar %0d changed at cycle %0d", i, cycle));
        red_watch = 0;
      end
    end
  end
end

task automatic snapshot_stages();
  foreach (stage_update[i]) begin
    stage_snapshot[i] = stage_update[i];
    red_snapshot[i]   = stage_red[i];
  end
endtask

task automatic check_stages_kept(string name);
  foreach (stage_update[i]) begin
    if (stage_update[i] !== stage_snapshot[i]) begin
      fail($sformatf("%s: update stage %0d changed from %h to %h", name, i, stage_snapshot[i],
                     stage_update[i]));
    end
  end
endtask

// Held bits and FUSE_CHAIN of a readback, worked out from the update stages
// and the table entries. The testbench knows when it has broken the chain.
// A ROM or CAM collar has no stage and counts as matching.
task automatic readback_model(bit broken, output logic [TB_COLLARS-1:0] expected,
                              output logic [31:0] chain_reg);
  sno_repair_t entry;
  int          first;
  expected  = '0;
  chain_reg = 32'h200;
  if (broken) return;
  first = -1;
  for (int i = int'(TB_COLLARS) - 1; i >= 0; i--) begin
    read_entry(i, entry);
    expected[i] = no_repair(i) || (stage_update[i] === entry[CHAIN_W-1:0]);
    if (!expected[i]) first = i;
  end
  chain_reg = (first < 0) ? 32'h0 : (32'h100 | 32'(first));
endtask

// FUSE_CTRL readback (2) or reload (4), then wait until the unit is idle.
// RUN_START and a second command are BUSY meanwhile.
task automatic chain_command(string name, logic [31:0] command, output int unsigned cycles);
  longint start;
  update_pulses  = 0;
  capture_pulses = 0;
  chain_events   = 0;
  returned.delete();
  reg_check(name, 1'b1, HUB_FUSE_CTRL, command, ST_OK);
  start = cycle;
  reg_check(name, 1'b1, HUB_RUN_START, 32'h1, ST_BUSY);
  reg_check(name, 1'b1, HUB_FUSE_CTRL, 32'h2, ST_BUSY);
  reg_check(name, 1'b1, HUB_FUSE_CTRL, 32'h4, ST_BUSY);
  reg_check(name, 1'b1, HUB_FUSE_CTRL, 32'h1, ST_BUSY);
  while (fuse_busy && cycle - start < LOAD_TIMEOUT) @(posedge clk);
  cycles = int'(cycle - start);
  if (fuse_busy) fail($sformatf("%s: unit still busy", name));
  @(negedge clk);
endtask

// A readback with the expected outcome, the stages and pins left alone
task automatic readback_and_check(string name, bit broken, sno_err_e code,
                                  output int unsigned cycles);
  logic [TB_COLLARS-1:0] expected;
  logic [          31:0] chain_reg;
  bit                    failed;
  readback_model(broken, expected, chain_reg);
  failed = broken || (chain_reg != 0);
  snapshot_stages();
  red_watch = 1;
  chain_command(name, 32'h2, cycles);
  red_watch = 0;
  check_stages_kept(name);
  check_held(name, expected, chain_reg);
  if (update_pulses != 0 || capture_pulses != 1) begin
    fail($sformatf("%s: %0d updates and %0d captures", name, update_pulses, capture_pulses));
  end
  if (chain_events != (failed ? 1 : 0)) fail($sformatf("%s: %0d chain events", name, chain_events));
  if (fuse_error != code) fail($sformatf("%s: error %s, expected %s", name, fuse_error.name(),
                                          code.name()));
  reg_check(name, 1'b0, HUB_INT_STATUS, '0, ST_OK, 32'(failed << INT_CHAIN));
  reg_check(name, 1'b1, HUB_INT_STATUS, '1, ST_OK);
  if (repair_ready !== (expected == '1)) fail($sformatf("%s: repair_ready %b", name, repair_ready));
endtask

// A reload whose check passes runs a readback of its own. Collars that
// already hold their entry keep their pins, the skipped ones may change.
// A reload whose check fails changes no stage and keeps the held bits.
task automatic reload_and_check(string name, bit check_ok, sno_err_e code, bit all_held,
                                int skip_a = -1, int skip_b = -1);
  logic [TB_COLLARS-1:0] expected;
  logic [TB_COLLARS-1:0] held_before;
  logic [          31:0] chain_reg;
  int unsigned           reads;
  int unsigned           cycles;
  sno_repair_t           entry;
  reads       = u_otp.reads;
  held_before = held;
  snapshot_stages();
  for (int i = 0; i < int'(TB_COLLARS); i++) begin
    read_entry(i, entry);
    red_skip[i] = (stage_update[i] !== entry[CHAIN_W-1:0]) || (i == skip_a) || (i == skip_b);
  end
  red_watch = 1;
  chain_command(name, 32'h4, cycles);
  red_watch = 0;
  foreach (red_skip[i]) red_skip[i] = 0;
  if (u_otp.reads != reads) fail($sformatf("%s: reload read the OTP", name));
  if (!check_ok) check_stages_kept(name);
  readback_model(!check_ok, expected, chain_reg);
  if (!check_ok) expected = held_before;
  if (all_held && expected != '1) fail($sformatf("%s: stages differ from the table", name));
  check_held(name, expected, chain_reg);
  if (update_pulses != (check_ok ? 1 : 0) || capture_pulses != (check_ok ? 1 : 0)) begin
    fail($sformatf("%s: %0d updates and %0d captures", name, update_pulses, capture_pulses));
  end
  if (fuse_error != code) fail($sformatf("%s: error %s, expected %s", name, fuse_error.name(),
                                          code.name()));
  if (chain_events != ((chain_reg != 0) ? 1 : 0)) begin
    fail($sformatf("%s: %0d chain events", name, chain_events));
  end
  reg_check(name, 1'b1, HUB_INT_STATUS, '1, ST_OK);
  $display("%s: %0d cycles", name, cycles);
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
    if (no_repair(collar) || entry.status != BIRA_REPAIRABLE || !any) continue;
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
