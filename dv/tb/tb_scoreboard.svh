// ============================================================================
// tb_scoreboard.svh : macro port, fail record and result checks
// ============================================================================

// ============================================================================
// Repair check
// ============================================================================

typedef struct {
  int unsigned row;
  int unsigned io;
} cell_t;

// Exhaustive allocator over the failing cells of one collar
function automatic bit repairable(cell_t cells[$], int unsigned spare_rows, int unsigned spare_cols);
  int unsigned ios[$];
  int unsigned rows[$];
  int unsigned chosen;
  bit          found;
  foreach (cells[i]) begin
    found = 1'b0;
    foreach (ios[j]) if (ios[j] == cells[i].io) found = 1'b1;
    if (!found) ios.push_back(cells[i].io);
  end
  if (ios.size() > 16) return spare_cols >= ios.size() ? 1'b1 : 1'b0;
  for (int pick = 0; pick < (1 << ios.size()); pick++) begin
    chosen = $countones(pick);
    if (chosen > spare_cols) continue;
    rows.delete();
    foreach (cells[i]) begin
      found = 1'b0;
      foreach (ios[j]) if (ios[j] == cells[i].io && ((pick >> j) & 1)) found = 1'b1;
      if (found) continue;
      foreach (rows[k]) if (rows[k] == cells[i].row) found = 1'b1;
      if (!found) rows.push_back(cells[i].row);
    end
    if (rows.size() <= spare_rows) return 1'b1;
  end
  return 1'b0;
endfunction

// Redundancy pins a repair entry gives, spares of the build only
function automatic sno_red_t entry_pins(sno_repair_t entry, sno_cfg_t cfg);
  sno_red_t red;
  red = '0;
  for (int s = 0; s < int'(cfg.spare_rows); s++) begin
    red.row_en[s]   = entry.rows[s].state == SPARE_USED;
    red.row_addr[s] = entry.rows[s].row;
  end
  for (int s = 0; s < int'(cfg.spare_cols); s++) begin
    red.col_en[s] = entry.cols[s].state == SPARE_USED;
    red.col_io[s] = entry.cols[s].io;
  end
  return red;
endfunction

// Pins agree where they are enabled, and a disabled spare's address is free
function automatic bit pins_equal(sno_red_t seen, sno_red_t expected);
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

// Spares and applied flag, which the update stage holds without the status
function automatic bit same_spares(sno_repair_t seen, sno_repair_t expected);
  seen.status     = BIRA_NONE;
  expected.status = BIRA_NONE;
  return seen == expected;
endfunction

// ============================================================================
// Redundancy analysis model
// ============================================================================

// Intake with the must-repair rule and the fail list, then the final search,
// as the redundancy analysis datasheet gives them. Fails are fed in issue
// order with the macro row address and the failing bits.
function automatic bit holds(int unsigned values[$], int unsigned value);
  foreach (values[i]) if (values[i] == value) return 1'b1;
  return 1'b0;
endfunction

class bira_model;
  int unsigned spare_rows;
  int unsigned spare_cols;
  int unsigned list_size;
  sno_repair_t entry;
  bit          new_row [MAX_SPARE_ROWS];
  bit          new_col [MAX_SPARE_COLS];
  int unsigned rs0;
  int unsigned cs0;
  cell_t       list    [$];
  bit          unrepairable;
  bit          overflowed;
  sno_bira_e   status;

  function new(sno_cfg_t cfg);
    spare_rows = int'(cfg.spare_rows);
    spare_cols = int'(cfg.spare_cols);
    list_size  = int'(cfg.fail_list);
  endfunction

  // The analysis starts from the granted entry with applied set
  function void start(sno_repair_t granted);
    entry         = granted;
    entry.applied = 1'b1;
    rs0           = 0;
    cs0           = 0;
    for (int s = 0; s < MAX_SPARE_ROWS; s++) new_row[s] = 1'b0;
    for (int s = 0; s < MAX_SPARE_COLS; s++) new_col[s] = 1'b0;
    for (int s = 0; s < int'(spare_rows); s++) rs0 += entry.rows[s].state == SPARE_FREE;
    for (int s = 0; s < int'(spare_cols); s++) cs0 += entry.cols[s].state == SPARE_FREE;
    list.delete();
    unrepairable = 1'b0;
    overflowed   = 1'b0;
    status       = BIRA_NONE;
  endfunction

  function bit row_covered(int unsigned row);
    for (int s = 0; s < int'(spare_rows); s++) begin
      if (entry.rows[s].state == SPARE_USED && int'(entry.rows[s].row) == int'(row) &&
          (new_row[s] || !entry.applied))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit col_covered(int unsigned io);
    for (int s = 0; s < int'(spare_cols); s++) begin
      if (entry.cols[s].state == SPARE_USED && int'(entry.cols[s].io) == int'(io) &&
          (new_col[s] || !entry.applied))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function int unsigned free_rows();
    int unsigned total;
    total = 0;
    for (int s = 0; s < int'(spare_rows); s++) total += entry.rows[s].state == SPARE_FREE;
    return total;
  endfunction

  function int unsigned free_cols();
    int unsigned total;
    total = 0;
    for (int s = 0; s < int'(spare_cols); s++) total += entry.cols[s].state == SPARE_FREE;
    return total;
  endfunction

  // Lowest FREE spare, and an applied spare on the same line becomes BAD
  function void allocate_row(int unsigned row);
    for (int s = 0; s < int'(spare_rows); s++) begin
      if (entry.rows[s].state != SPARE_FREE) continue;
      for (int t = 0; t < int'(spare_rows); t++) begin
        if (entry.rows[t].state == SPARE_USED && !new_row[t] && int'(entry.rows[t].row) == int'(row))
          entry.rows[t].state = SPARE_BAD;
      end
      entry.rows[s].state = SPARE_USED;
      entry.rows[s].row   = ROW_W'(row);
      new_row[s]          = 1'b1;
      for (int i = list.size() - 1; i >= 0; i--) if (list[i].row == row) list.delete(i);
      return;
    end
    unrepairable = 1'b1;
  endfunction

  function void allocate_col(int unsigned io);
    for (int s = 0; s < int'(spare_cols); s++) begin
      if (entry.cols[s].state != SPARE_FREE) continue;
      for (int t = 0; t < int'(spare_cols); t++) begin
        if (entry.cols[t].state == SPARE_USED && !new_col[t] && int'(entry.cols[t].io) == int'(io))
          entry.cols[t].state = SPARE_BAD;
      end
      entry.cols[s].state = SPARE_USED;
      entry.cols[s].io    = BIT_W'(io);
      new_col[s]          = 1'b1;
      for (int i = list.size() - 1; i >= 0; i--) if (list[i].io == io) list.delete(i);
      return;
    end
    unrepairable = 1'b1;
  endfunction

  function bit listed(int unsigned row, int unsigned io);
    foreach (list[i]) if (list[i].row == row && list[i].io == io) return 1'b1;
    return 1'b0;
  endfunction

  function void fail(int unsigned row, word_t diff);
    int unsigned bits  [$];
    int unsigned open  [$];
    int unsigned ios   [$];
    int unsigned rows  [$];
    int unsigned count;
    cell_t       failing;
    if (unrepairable) return;
    count = $countones(diff);
    for (int b = 0; b < DATA_W; b++) if (diff[b]) bits.push_back(b);
    if (count >= 3) bits = '{bits[0], bits[bits.size()-1]};
    if (row_covered(row)) return;
    foreach (bits[i]) if (!col_covered(bits[i])) open.push_back(bits[i]);
    if (open.size() == 0) return;

    // Row rule over the list and the arriving bits
    ios = open;
    foreach (list[i]) begin
      if (list[i].row == row && !holds(ios, list[i].io)) ios.push_back(list[i].io);
    end
    if (count >= 3 || ios.size() > cs0) begin
      allocate_row(row);
      return;
    end

    // Column rule per bit
    foreach (open[b]) begin
      rows = '{row};
      foreach (list[i]) begin
        if (list[i].io == open[b] && !holds(rows, list[i].row)) rows.push_back(list[i].row);
      end
      if (rows.size() > rs0) allocate_col(open[b]);
      if (unrepairable) return;
    end

    foreach (open[b]) begin
      if (col_covered(open[b]) || listed(row, open[b])) continue;
      if (list.size() + 1 > 2 * rs0 * cs0) begin
        unrepairable = 1'b1;
        return;
      end
      if (list.size() + 1 > list_size) begin
        overflowed = 1'b1;
        continue;
      end
      failing.row = row;
      failing.io  = open[b];
      list.push_back(failing);
    end
  endfunction

  // Rows the open entries need when the IOs of pick are given columns
  function int unsigned rows_needed(int unsigned pick[$]);
    int unsigned rows [$];
    foreach (list[i]) begin
      if (holds(pick, list[i].io)) continue;
      if (!holds(rows, list[i].row)) rows.push_back(list[i].row);
    end
    return rows.size();
  endfunction

  function void finish();
    bit          found;
    int unsigned ios  [$];
    int unsigned pick [$];
    int unsigned count;
    bit          fitted;

    // Cascade
    found = 1'b1;
    while (found && !unrepairable) begin
      found = 1'b0;
      foreach (list[i]) begin
        count = 0;
        foreach (list[j]) count += list[j].row == list[i].row;
        if (count > free_cols()) begin
          allocate_row(list[i].row);
          found = 1'b1;
          break;
        end
      end
      if (unrepairable) break;
      foreach (list[i]) begin
        count = 0;
        foreach (list[j]) count += list[j].io == list[i].io;
        if (count > free_rows()) begin
          allocate_col(list[i].io);
          found = 1'b1;
          break;
        end
      end
    end

    // Column choice, fewest columns first, then the rows left open
    if (!unrepairable) begin
      foreach (list[i]) if (!holds(ios, list[i].io)) ios.push_back(list[i].io);
      fitted = rows_needed(pick) <= free_rows();
      if (!fitted && free_cols() >= 1) begin
        foreach (ios[a]) begin
          pick = '{ios[a]};
          if (rows_needed(pick) <= free_rows()) begin
            fitted = 1'b1;
            break;
          end
        end
      end
      if (!fitted && free_cols() >= 2) begin
        foreach (ios[a]) begin
          for (int b = a + 1; b < ios.size() && !fitted; b++) begin
            pick = '{ios[a], ios[b]};
            fitted = rows_needed(pick) <= free_rows();
          end
          if (fitted) break;
        end
      end
      if (!fitted) begin
        unrepairable = 1'b1;
      end else begin
        foreach (pick[i]) allocate_col(pick[i]);
        while (list.size() != 0 && !unrepairable) allocate_row(list[0].row);
      end
    end

    if (unrepairable) status = BIRA_UNREPAIRABLE;
    else if (overflowed) status = BIRA_OVERFLOWED;
    else status = BIRA_REPAIRABLE;
  endfunction

  function bit new_spares();
    foreach (new_row[s]) if (new_row[s]) return 1'b1;
    foreach (new_col[s]) if (new_col[s]) return 1'b1;
    return 1'b0;
  endfunction
endclass

// ============================================================================
// Transparent grant tracking
// ============================================================================

// Test bus cycles after a hub message in cycle m, and the macro port delay
localparam int unsigned PAUSE_HOLD_AFTER = 4;
localparam int unsigned RESUME_OP_AFTER  = 4;
localparam int unsigned ABORT_LAST_AFTER = 4;
localparam int unsigned BUS_TO_MACRO     = 1;
localparam longint      NEVER            = longint'(1) << 62;

typedef struct {
  bit          valid;
  int unsigned collar;
  int unsigned pair;
  int unsigned bg;
  sig_t        predicted;
  sig_t        seen;
} sig_record_t;

// Last signature pass compared since START (SIG_LAST and SIG_LAST_INFO)
typedef struct {
  bit          valid;
  bit          mismatch;
  int unsigned collar;
  int unsigned pair;
  sig_t        seen;
} sig_last_t;

class transp_track;
  transp_gen          hyps          [$];
  transp_gen          sweeps        [$];
  bit                 pair_na;
  bit                 pair_done     [MAX_PAIRS];
  bit                 mismatched    [MAX_PAIRS];
  sig_t               pred_sig      [MAX_PAIRS];
  sig_t               seen_sig      [MAX_PAIRS];
  fail_rec_t          records       [$];

  bit                 readback_seen;
  bit                 held_expected;
  logic [CHAIN_W-1:0] stage_at_grant;
  longint             own_cycle;
  sno_red_t           pins;
  bit                 pins_known;

  // PAUSE holds in macro port cycles, from the first held cycle up to the
  // cycle its RESUME gives, NEVER while none came
  longint             hold_from     [$];
  longint             hold_until    [$];
  bit                 paused;
  int unsigned        pause_gaps;

  // Abort and the cut it makes in the stream
  bit                 abort_seen;
  longint             abort_cycle;
  longint             abort_last;
  sno_err_e           abort_reason;
  bit                 cut_decided;
  bit                 cut_sweep;
  bit                 cut_whole;
  bit                 ended;

  int unsigned        ops_by_pass   [4];
  bit                 lost;

  longint             sweep_first_cycle;
  longint             sweep_last_cycle;
  int unsigned        sweep_element;
  int unsigned        sweep_done_addrs;
  int unsigned        sweep_addresses;
  bit                 swept;

  function new();
    foreach (pair_done[p]) begin
      pair_done[p]  = 1'b0;
      mismatched[p] = 1'b0;
      pred_sig[p]   = '0;
      seen_sig[p]   = '0;
    end
    readback_seen     = 1'b0;
    own_cycle         = -1;
    held_expected     = 1'b0;
    pins_known        = 1'b0;
    paused            = 1'b0;
    pause_gaps        = 0;
    abort_seen        = 1'b0;
    abort_reason      = ERR_NONE;
    cut_decided       = 1'b0;
    cut_sweep         = 1'b0;
    cut_whole         = 1'b0;
    ended             = 1'b0;
    lost              = 1'b0;
    sweep_first_cycle = -1;
    sweep_last_cycle  = -1;
    sweep_addresses   = 0;
    swept             = 1'b0;
    foreach (ops_by_pass[i]) ops_by_pass[i] = 0;
  endfunction

  // readback of the RESULT against the read-back at grant
  function bit readback_fits(bit readback);
    return readback == readback_seen;
  endfunction

  function sno_verdict_e verdict_expected();
    foreach (mismatched[p]) if (mismatched[p]) return VERDICT_FAIL;
    return VERDICT_PASS;
  endfunction

  // The reading that follows the pair list, while it still stands
  function transp_gen main_reading();
    foreach (hyps[i]) if (!hyps[i].restore_kind) return hyps[i];
    return null;
  endfunction
endclass
// ============================================================================
// Per-collar tracking
// ============================================================================

// Response word a CAM search must put on the test bus, and the edge it is due
typedef struct {
  longint      cycle;
  word_t       word;
  int unsigned element;
  int unsigned addr;
} cam_due_t;

class collar_track;
  int unsigned   gidx;
  int unsigned   ctrl;
  int unsigned   local_index;
  macro_geometry geo;
  macro_model    mem;
  macro_model    model_mem;
  macro_model    grant_mem;
  transp_track   tp;
  march_gen      gen;
  session_cfg    session;

  bit            expected;
  bit            granted;
  bit            stopped;
  bit            result_seen;
  bit            denied;
  sno_result_t   result;
  sno_err_e      deny_reason;

  longint        grant_cycle;
  longint        result_cycle;
  longint        first_op_cycle;
  longint        last_op_cycle;
  int unsigned   ops_seen;
  int unsigned   ops_expected;
  int unsigned   idle_cycles;
  int unsigned   idle_since_op;
  int unsigned   pause_cycles;
  int unsigned   passes;
  int unsigned   paired_writes;
  int unsigned   mismatches;
  bit            in_pass;
  sno_red_t      pass_red;

  // Repair entry of the grant and the table entry the hub should hold
  sno_repair_t   granted_entry;
  bit            grant_write;
  bit            stage_stuck;
  int unsigned   repair_writes;
  sno_repair_t   table_entry;
  bit            table_known;
  fail_rec_t     fails   [$];
  cell_t         cells   [$];
  int unsigned   previous_element;
  int unsigned   previous_addr;
  int unsigned   turn_from [$];
  int unsigned   turn_to   [$];

  // ROM collar: the image, its signature and the pass of the grant
  bit            rom;
  int unsigned   misr_w;
  word_t         rom_image [];
  sig_t          rom_good;
  sig_t          rom_misr;
  sig_t          rom_seen;
  int unsigned   rom_reads;
  bit            rom_compared;
  bit            rom_mismatch;
  bit            rom_held;
  longint        rom_hold_from;
  longint        rom_hold_until;
  bit            rom_abort_seen;
  longint        rom_abort_cycle;
  longint        rom_abort_last;
  sno_err_e      rom_abort_reason;
  int unsigned   rom_gaps;

  // CAM collar: the core model, CAM-ML and the progress of the grant
  bit            cam;
  cam_model      cam_mem;
  cam_gen        cam_ops;
  bit            cam_na;
  int unsigned   cam_searches;
  int unsigned   cam_runs_ended;
  bit            cam_held;
  longint        cam_hold_from;
  longint        cam_hold_until;
  bit            cam_abort_seen;
  longint        cam_abort_cycle;
  longint        cam_abort_last;
  sno_err_e      cam_abort_reason;
  longint        cam_last_ml_cycle;
  bit            cam_sweeping;
  int unsigned   cam_swept;
  longint        cam_sweep_first;
  longint        cam_sweep_last;
  int unsigned   cam_sweep_gaps;
  cam_due_t      cam_due [$];
  int unsigned   cam_raw_checked;
  int unsigned   cam_raw_wrong;

  function new(int unsigned gidx, sno_collar_cfg_t cfg, int unsigned collars_per_ctrl);
    this.gidx   = gidx;
    ctrl        = gidx / collars_per_ctrl;
    local_index = gidx % collars_per_ctrl;
    geo         = new(cfg);
    model_mem   = new(geo);
    grant_mem   = new(geo);
    rom         = cfg.port_type == PORT_ROM;
    rom_good    = '0;
    cam         = cfg.port_type == PORT_CAM;
    cam_runs_ended = 0;
    if (cam) begin
      cam_mem = new(int'(cfg.depth), int'(cfg.width));
      cam_ops = new(int'(cfg.depth), int'(cfg.width));
    end
  endfunction

  // The expected signature comes from the image file, never from the build
  function bit load_rom_image(output string error, input string path = "");
    if (path == "") path = rom_image_path(geo.depth, geo.width);
    if (!rom_image_read(path, geo.depth, geo.width, rom_image, error)) return 1'b0;
    rom_good = rom_image_signature(rom_image, misr_w);
    return 1'b1;
  endfunction
endclass

// ============================================================================
// Scoreboard
// ============================================================================

class scoreboard;
  sno_cfg_t    cfg;
  int unsigned num_collars;
  collar_track collars  [];
  session_cfg  sessions [MAX_CTRL];
  fail_rec_t   ctrl_fails[MAX_CTRL][$];
  sig_record_t sig_first [MAX_CTRL];
  sig_last_t   sig_last  [MAX_CTRL];
  bit          sig_tracked [MAX_CTRL];
  int unsigned misr_w;
  longint      cycle;
  int unsigned mismatch_limit = 8;
  bit          verbose;

  function new(sno_cfg_t cfg);
    this.cfg    = cfg;
    num_collars = int'(cfg.num_ctrl) * int'(cfg.collars_per_ctrl);
    collars     = new[num_collars];
    misr_w      = misr_width(cfg);
    foreach (collars[i]) begin
      collars[i]        = new(i, cfg.collar[i], int'(cfg.collars_per_ctrl));
      collars[i].misr_w = misr_w;
    end
    foreach (sig_first[c]) sig_first[c].valid = 1'b0;
    foreach (sig_last[c]) sig_last[c].valid = 1'b0;
    foreach (sig_tracked[c]) sig_tracked[c] = 1'b0;
  endfunction

  function int unsigned gidx_of(int unsigned ctrl, int unsigned local_index);
    return ctrl * int'(cfg.collars_per_ctrl) + local_index;
  endfunction

  function bit watching(int unsigned gidx);
    return collars[gidx].granted || collars[gidx].expected;
  endfunction

  // A core reset ends every session
  function void reset();
    foreach (collars[i]) begin
      collars[i].expected = 1'b0;
      collars[i].granted  = 1'b0;
      collars[i].in_pass  = 1'b0;
    end
  endfunction

  // Called before RUN_START: every collar of the mask is expected in order
  function void expect_session(session_cfg session);
    sessions[session.ctrl] = session;
    ctrl_fails[session.ctrl].delete();
    sig_first[session.ctrl].valid = 1'b0;
    sig_last[session.ctrl].valid  = 1'b0;
    sig_tracked[session.ctrl]     = 1'b0;
    for (int k = 0; k < int'(cfg.collars_per_ctrl); k++) begin
      if (session.mask[k] && collars[gidx_of(session.ctrl, k)].rom) sig_tracked[session.ctrl] = 1'b1;
    end
    for (int k = 0; k < int'(cfg.collars_per_ctrl); k++) begin
      collar_track track;
      track             = collars[gidx_of(session.ctrl, k)];
      track.expected    = session.mask[k];
      track.session     = session;
      track.granted     = 1'b0;
      track.result_seen = 1'b0;
      track.denied      = 1'b0;
      track.stopped     = 1'b0;
      track.passes      = 0;
      track.ops_seen    = 0;
      track.mismatches  = 0;
      track.fails.delete();
      track.cells.delete();
      track.turn_from.delete();
      track.turn_to.delete();
      track.tp          = null;
      if (track.rom) rom_grant(track);
      if (track.cam) cam_grant(track);
    end
  endfunction

  // A transparent session refused at START admits no collar
  function void expect_refusal(session_cfg session);
    expect_session(session);
    for (int k = 0; k < int'(cfg.collars_per_ctrl); k++) collars[gidx_of(session.ctrl, k)].expected = 1'b0;
  endfunction

  // ==========================================================================
  // Sideband events
  // ==========================================================================

  function void on_grant(int unsigned ctrl, int unsigned local_index, sno_repair_t entry);
    collar_track track;
    track = collars[gidx_of(ctrl, local_index)];
    track.granted_entry = entry;
    track.grant_write   = 1'b0;
    track.repair_writes = 0;
    track.table_entry   = entry;
    track.table_known   = 1'b1;
    if (!track.expected) begin
      tb_fail($sformatf("GRANT of collar %0d.%0d, which is not in the expected mask", ctrl,
                        local_index));
      return;
    end
    if (track.granted) tb_fail($sformatf("second GRANT of collar %0d.%0d", ctrl, local_index));
    track.granted        = 1'b1;
    track.grant_cycle    = cycle;
    track.ops_seen       = 0;
    track.turn_from.delete();
    track.turn_to.delete();
    track.idle_cycles    = 0;
    track.pause_cycles   = 0;
    track.in_pass        = 1'b0;
    track.passes         = 0;
    track.paired_writes  = 0;
    track.model_mem.copy_from(track.mem);
    track.gen            = new(track.geo, track.session, local_index);
    track.ops_expected   = ops_per_collar(track);
    track.pass_red       = entry_pins(entry, cfg);
    track.tp             = null;
    if (track.rom) begin
      rom_grant(track);
      return;
    end
    if (track.cam) begin
      cam_grant(track);
      return;
    end
    if (track.session.transparent) begin
      transp_gen reading;
      track.tp = new();
      reading  = new(track.geo, track.session, misr_w);
      track.tp.hyps.push_back(reading);
      track.tp.pair_na   = transparent_pair_na(track);
      track.ops_expected = transparent_ops(track.geo, track.session);
      track.grant_mem.copy_contents(track.mem);
    end
  endfunction

  function bit transparent_pair_na(collar_track track);
    pair_cfg_t pair;
    foreach (track.session.pairs[p]) begin
      pair = track.session.pairs[p];
      if (pair.main_b && track.geo.port_type == PORT_SP) return 1'b1;
      if (flip_mask(pair.bg, 4'(pair.intra_k), WIDTH_W'(track.geo.width)) == '0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A repair_we on the test bus for the owned collar. The first one of a
  // grant loads the granted entry with applied set, before any operation.
  function void on_repair_write(int unsigned gidx, sno_repair_t entry);
    collar_track track;
    sno_repair_t expected;
    track = collars[gidx];
    if (!track.granted) begin
      tb_fail($sformatf("collar %0d.%0d: repair write on the test bus without a GRANT", track.ctrl,
                        track.local_index));
      return;
    end
    track.repair_writes++;
    if (track.rom || track.cam) begin
      tb_fail($sformatf("collar %0d.%0d: repair write on the test bus to a %s collar", track.ctrl,
                        track.local_index, track.rom ? "ROM" : "CAM"));
      return;
    end
    if (track.session.transparent) begin
      tb_fail($sformatf("collar %0d.%0d: repair write on the test bus during a transparent grant",
                        track.ctrl, track.local_index));
      return;
    end
    if (track.repair_writes > 1) return;
    expected         = track.granted_entry;
    expected.applied = 1'b1;
    if (track.ops_seen != 0) begin
      tb_fail($sformatf("collar %0d.%0d: first repair write after %0d operations", track.ctrl,
                        track.local_index, track.ops_seen));
    end else if (!same_spares(entry, expected)) begin
      tb_fail($sformatf("collar %0d.%0d: repair write at grant %h, granted entry with applied set %h",
                        track.ctrl, track.local_index, entry, expected));
    end else begin
      track.grant_write = 1'b1;
    end
  endfunction

  function int unsigned ops_per_collar(collar_track track);
    int unsigned total;
    word_list_t  elements;
    total = 0;
    foreach (track.session.pairs[p]) begin
      if (track.session.pairs[p].main_b && track.geo.port_type == PORT_SP) continue;
      if (track.session.pairs[p].alg == ALG_USER) elements = track.session.user_program;
      else elements = builtin_elements(track.session.pairs[p].alg);
      total += ops_per_word(elements) * track.geo.depth;
    end
    return total;
  endfunction

  function void on_deny(int unsigned ctrl, int unsigned local_index, sno_err_e reason);
    collar_track track;
    track             = collars[gidx_of(ctrl, local_index)];
    track.denied      = 1'b1;
    track.deny_reason = reason;
    track.expected    = 1'b0;
  endfunction

  function void on_result(int unsigned ctrl, int unsigned local_index, sno_result_t result);
    collar_track track;
    track = collars[gidx_of(ctrl, local_index)];
    if (!track.granted) begin
      tb_fail($sformatf("RESULT of collar %0d.%0d without a GRANT", ctrl, local_index));
      return;
    end
    track.granted      = 1'b0;
    track.expected     = 1'b0;
    track.result_seen  = 1'b1;
    track.result       = result;
    track.result_cycle = cycle;
    if (track.rom) begin
      rom_result(track, result);
      return;
    end
    if (track.cam) begin
      cam_result(track, result);
      return;
    end
    if (track.tp != null) begin
      transparent_result(track, result);
      return;
    end

    // held tells whether the grant loaded the collar and the stage read back,
    // and a result that ran must have loaded it
    if (result.held !== (track.grant_write && !track.stage_stuck)) begin
      tb_fail($sformatf("collar %0d.%0d: result held %b, the grant %s the entry", ctrl, local_index,
                        result.held, track.grant_write ? "wrote" : "did not write"));
    end
    if ((track.ops_seen != 0 || result.verdict inside {VERDICT_PASS, VERDICT_FAIL}) &&
        !track.grant_write) begin
      tb_fail($sformatf("collar %0d.%0d: verdict %s after %0d operations without the write at grant",
                        ctrl, local_index, result.verdict.name(), track.ops_seen));
    end

    // Table entry the hub keeps
    if (result.verdict inside {VERDICT_PASS, VERDICT_FAIL} && !result.diagnostic) begin
      track.table_entry = result.repair;
      if (!result.repair.applied) begin
        tb_fail($sformatf("collar %0d.%0d: %s result entry without applied", ctrl, local_index,
                          result.verdict.name()));
      end
    end else if (result.held) begin
      track.table_entry.applied = 1'b1;
    end
    if (result.verdict == VERDICT_ABORTED) return;
    if (track.mismatches != 0) return;

    // A verify pass repeats every operation of the first pass
    if (!track.gen.done || track.ops_seen != track.ops_expected * (track.passes + 1)) begin
      tb_fail($sformatf("collar %0d.%0d: RESULT after %0d operations, expected %0d in %0d passes",
                        ctrl, local_index, track.ops_seen,
                        track.ops_expected * (track.passes + 1), track.passes + 1));
    end
    if (track.passes > int'(cfg.spare_rows) + int'(cfg.spare_cols)) begin
      tb_fail($sformatf("collar %0d.%0d: %0d verify passes, at most %0d", ctrl, local_index,
                        track.passes, int'(cfg.spare_rows) + int'(cfg.spare_cols)));
    end
    if (result.repair.status != result.bira) begin
      tb_fail($sformatf("collar %0d.%0d: result entry status %0d, BIRA status %0d", ctrl,
                        local_index, result.repair.status, result.bira));
    end
  endfunction

  // ==========================================================================
  // Macro port
  // ==========================================================================

  function void mismatch(collar_track track, string message);
    track.mismatches++;
    if (track.mismatches <= mismatch_limit) begin
      tb_fail($sformatf("collar %0d.%0d op %0d: %s", track.ctrl, track.local_index,
                        track.ops_seen, message));
    end
  endfunction

  function void check_port(collar_track track, string name, sno_mem_port_t port, bit we,
                           int unsigned addr, word_t data, word_t enables);
    word_t mask;
    mask = track.geo.width_mask;
    if (port.we !== we || int'(port.addr) != int'(addr)) begin
      mismatch(track, $sformatf("port %s %s %0d, expected %s %0d", name, port.we ? "write" : "read",
                                port.addr, we ? "write" : "read", addr));
      return;
    end
    if (we && ((port.wdata & mask) !== (data & mask))) begin
      mismatch(track, $sformatf("port %s write data %h at %0d, expected %h", name, port.wdata & mask,
                                addr, data & mask));
    end
    if (we && ((port.bwe & mask) !== enables)) begin
      mismatch(track, $sformatf("port %s test write with bit enables %h, expected %h", name,
                                port.bwe & mask, enables));
    end
  endfunction

  // Called at every clk edge for a watched collar, with the functional
  // grants of the cycle so that test operations can be told apart
  function void observe(int unsigned gidx, tb_mem_req_t req, bit fn_a, bit fn_b);
    collar_track track;
    exp_op_t     op;
    bit          test_a;
    bit          test_b;
    word_t       data;
    word_t       diff;
    fail_rec_t   rec;
    cell_t       failing;
    track  = collars[gidx];
    test_a = req.a.en && !fn_a;
    test_b = req.b.en && !fn_b;
    if (track.rom) begin
      observe_rom(track, req, test_a, test_b);
      return;
    end
    if (track.cam) begin
      observe_cam(track, req, req.cam.we && !fn_a, req.cam.se && !fn_b);
      return;
    end
    if (track.session != null && track.session.transparent) begin
      observe_transparent(track, req, test_a, test_b);
      return;
    end

    if (!test_a && !test_b) begin
      if (track.granted && track.in_pass && !track.stopped) begin
        track.idle_cycles++;
        track.idle_since_op++;
      end
      return;
    end
    if (!track.granted) begin
      tb_fail($sformatf("collar %0d.%0d: test operation on the macro port without a GRANT",
                        track.ctrl, track.local_index));
      return;
    end
    if (track.mismatches >= mismatch_limit) return;

    // Next expected operation, or a verify pass after a repair
    if (track.gen.done) begin
      if (req.red != track.pass_red) begin
        track.gen.restart();
        track.pass_red = req.red;
        track.passes++;
      end else begin
        mismatch(track, "operation after the last expected one, with no change of repair");
        return;
      end
    end
    void'(track.gen.next(op));
    track.model_mem.red = req.red;

    // The grant loaded the entry before the first operation
    if (track.ops_seen == 0 && track.passes == 0) begin
      if (!track.grant_write) mismatch(track, "first operation before the repair write at grant");
      if (!pins_equal(req.red, track.pass_red)) begin
        mismatch(track, $sformatf("redundancy pins %h at the first operation, granted entry gives %h",
                                  req.red, track.pass_red));
      end
      track.pass_red = req.red;
    end
    if (!track.in_pass) begin
      track.in_pass        = 1'b1;
      track.first_op_cycle = cycle;
      track.idle_cycles    = 0;
      track.pause_cycles   = 0;
    end
    track.pause_cycles += op.gap_before;
    if (track.ops_seen != 0 && op.element != track.previous_element) begin
      track.turn_from.push_back(track.previous_addr);
      track.turn_to.push_back(op.addr);
    end
    track.previous_element = op.element;
    track.previous_addr    = op.addr;
    track.ops_seen++;
    track.last_op_cycle = cycle;
    track.idle_since_op = 0;
    track.stopped       = 1'b0;

    if (op.port_b) begin
      if (!test_b) mismatch(track, "expected operation on port b, seen on port a");
      else check_port(track, "b", req.b, op.we, op.addr, op.data, op.enables);
    end else begin
      if (!test_a) mismatch(track, "expected operation on port a, seen on port b");
      else check_port(track, "a", req.a, op.we, op.addr, op.data, op.enables);
    end
    if (op.pair_en) begin
      track.paired_writes++;
      if (!(op.pair_port_b ? test_b : test_a)) begin
        mismatch(track, $sformatf("no paired write to %0d on port %s", op.pair_addr,
                                  op.pair_port_b ? "b" : "a"));
      end else begin
        check_port(track, op.pair_port_b ? "b" : "a", op.pair_port_b ? req.b : req.a, 1'b1,
                   op.pair_addr, op.pair_data, track.geo.width_mask);
      end
    end else if (op.port_b ? test_a : test_b) begin
      mismatch(track, $sformatf("unexpected operation on port %s", op.port_b ? "a" : "b"));
    end

    // Model memory, read before the paired write as in the macro
    if (op.we) begin
      track.model_mem.write(op.addr, op.data, op.enables, op.port_b);
    end else begin
      data = track.model_mem.read(op.addr, op.port_b);
      diff = (data ^ op.data) & track.geo.width_mask;
      if (diff != '0) begin
        rec.row          = op.row;
        rec.position     = op.position;
        rec.first_bit    = 0;
        rec.last_bit     = 0;
        rec.bit_count    = $countones(diff);
        for (int b = int'(track.geo.width) - 1; b >= 0; b--) if (diff[b]) rec.first_bit = b;
        for (int b = 0; b < int'(track.geo.width); b++) if (diff[b]) rec.last_bit = b;
        rec.collar       = track.local_index;
        rec.element      = op.element;
        rec.op_index     = op.op_index;
        rec.pair         = op.pair;
        rec.bg           = op.bg;
        rec.port_b       = op.port_b;
        rec.intermittent = 1'b0;
        track.fails.push_back(rec);
        ctrl_fails[track.ctrl].push_back(rec);
        for (int b = 0; b < int'(track.geo.width); b++) begin
          if (diff[b]) begin
            failing.row = op.addr >> track.geo.mux_bits;
            failing.io  = b;
            track.cells.push_back(failing);
          end
        end
      end
    end

    if (op.pair_en) begin
      track.model_mem.write(op.pair_addr, op.pair_data, track.geo.width_mask, op.pair_port_b);
    end

    if (track.gen.done) begin
      track.in_pass = 1'b0;
      if (track.idle_cycles != track.pause_cycles) begin
        tb_fail($sformatf("collar %0d.%0d pass %0d: %0d idle cycles between first and last operation, %0d from pauses",
                          track.ctrl, track.local_index, track.passes, track.idle_cycles,
                          track.pause_cycles));
      end
    end
  endfunction

  // A stop on the nth fail has halted issue. The gap since the last
  // operation, and until the next, counts as a pause.
  function void stop_gap(int unsigned gidx);
    collars[gidx].pause_cycles += collars[gidx].idle_since_op;
    collars[gidx].idle_since_op = 0;
    collars[gidx].stopped       = 1'b1;
  endfunction

  // ==========================================================================
  // Transparent grants
  // ==========================================================================

  function string collar_name(collar_track track);
    return $sformatf("collar %0d.%0d", track.ctrl, track.local_index);
  endfunction

  // Hub messages that name the granted collar of a controller. The first
  // abort is final, so later PAUSE and RESUME messages change nothing.
  function void on_down(int unsigned ctrl, sno_sb_down_e kind, int unsigned local_index,
                        sno_err_e reason, longint at);
    collar_track track;
    transp_track tp;
    track = null;
    if (kind == SB_ABORT) begin
      for (int k = 0; k < int'(cfg.collars_per_ctrl); k++) begin
        if (collars[gidx_of(ctrl, k)].granted) track = collars[gidx_of(ctrl, k)];
      end
    end else if (kind inside {SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR}) begin
      track = collars[gidx_of(ctrl, local_index)];
    end
    if (track != null && track.granted && track.rom) begin
      rom_down(track, kind, reason, at);
      return;
    end
    if (track != null && track.granted && track.cam) begin
      cam_down(track, kind, reason, at);
      return;
    end
    if (track == null || !track.granted || track.tp == null) return;
    tp = track.tp;
    if (tp.abort_seen) return;
    case (kind)
      SB_ABORT, SB_ABORT_COLLAR: begin
        tp.abort_seen   = 1'b1;
        tp.abort_cycle  = at;
        tp.abort_reason = reason;
        tp.abort_last   = at + ABORT_LAST_AFTER + BUS_TO_MACRO;
      end
      SB_PAUSE: begin
        if (tp.paused) return;
        tp.paused = 1'b1;
        tp.hold_from.push_back(at + PAUSE_HOLD_AFTER + BUS_TO_MACRO);
        tp.hold_until.push_back(NEVER);
      end
      SB_RESUME: begin
        if (!tp.paused) return;
        tp.paused = 1'b0;
        tp.hold_until[tp.hold_until.size()-1] = at + RESUME_OP_AFTER + BUS_TO_MACRO;
      end
      default: ;
    endcase
  endfunction

  // The read-back at grant compares with the entry as the table holds it,
  // applied flag included. Client writes may land until own_gnt, so the
  // model copies of the memory are taken again here.
  function void on_own_gnt(int unsigned ctrl, int unsigned local_index, logic [CHAIN_W-1:0] stage,
                           longint at);
    collar_track track;
    transp_track tp;
    track = collars[gidx_of(ctrl, local_index)];
    tp    = track.tp;
    if (!track.granted || tp == null || tp.own_cycle >= 0) return;
    tp.own_cycle      = at;
    tp.stage_at_grant = stage;
    tp.held_expected  = stage === CHAIN_W'(track.granted_entry);

    // Only an own_gnt that first rises after cycle m + 1 of an abort sent in
    // cycle m finds the collar aborted, so one in m + 1 still reads back
    tp.readback_seen = !tp.abort_seen || at <= tp.abort_cycle + 1;
    if (track.ops_seen == 0) begin
      track.model_mem.copy_from(track.mem);
      track.grant_mem.copy_contents(track.mem);
    end
  endfunction

  function string op_text(transp_op_t op);
    return $sformatf("%s %0d (pass %s pair %0d element %0d sweep %0d op %0d)",
                     op.we ? "write" : "read", op.addr, op.pass.name(), op.pair, op.element,
                     op.sweep, op.op_index);
  endfunction

  // Pause element in which issue stopped, or 0. It is the interrupted
  // element when one of its cycles is still due in the first cycle without
  // issue. A PAUSE whose cycle m + 4 finds the pause counting freezes the
  // count from that cycle up to cycle m' + 3 of its RESUME, so a hold still
  // in force at the stop names the element of the first cycle not counted.
  function int stop_pause(collar_track track, transp_gen reading, transp_op_t op);
    transp_track tp;
    longint      stop;
    longint      from;
    longint      frozen;
    longint      offset;
    longint      length;
    int          first;
    tp = track.tp;
    if (!op.address_first || op.step != 0 || op.gap_before == 0) return 0;
    stop   = tp.abort_last + 1;
    from   = track.last_op_cycle + 1;
    offset = 0;

    // Pause cycles counted before the stop
    foreach (tp.hold_from[i]) begin
      frozen = tp.hold_from[i];
      if (frozen >= stop || offset + frozen - from >= op.gap_before) break;
      if (frozen > from) offset += frozen - from;
      if (tp.hold_until[i] >= stop) begin
        from = stop;
        break;
      end
      from = tp.hold_until[i];
    end
    offset += stop - from;
    if (offset < 0 || offset >= op.gap_before) return 0;

    // Pauses just ahead of the element, in issue order
    first = int'(op.element);
    while (first > 1 && !is_march(reading.elements[first-1])) first--;
    for (int e = first; e < int'(op.element); e++) begin
      length = longint'(reading.elements[e][23:0]) + 1;
      if (offset < length) return e;
      offset -= length;
    end
    return 0;
  endfunction

  // The first operation not issued by the last cycle an abort allows names
  // the interrupted address. Inside a test pass the rest of that address and
  // the restore sweep follow, and the pass makes no signature compare.
  function void decide_cut(collar_track track);
    transp_track tp;
    transp_gen   reading;
    transp_gen   sweep;
    transp_op_t  op;
    int          pause;
    tp             = track.tp;
    tp.cut_decided = 1'b1;
    reading        = tp.main_reading();
    if (reading == null || reading.done) begin
      tp.ended = 1'b1;
      return;
    end
    reading.current(op);
    if (op.pass != PASS_TEST || reading.pass_ops == 0) begin
      tp.ended = 1'b1;
      return;
    end
    tp.cut_sweep = 1'b1;
    tp.cut_whole = op.address_first;
    reading.cut  = 1'b1;
    sweep        = reading.copy();
    pause        = stop_pause(track, reading, op);
    if (pause > 0) sweep.begin_restore(pause, 0);
    else sweep.begin_restore(op.element, op.address_first ? op.step : op.step + 1);
    tp.sweeps.push_back(sweep);
    if (tp.cut_whole) tp.hyps = tp.sweeps;
  endfunction

  // Empty when the operation comes in the exact cycle the schedule gives.
  // A PAUSE hold moves it to the cycle of its RESUME, after the abort the
  // cut decides, and an origin-relative write keeps its distance from the
  // origin read throughout.
  function string timing_error(collar_track track, transp_gen reading, transp_op_t op,
                               output longint natural);
    transp_track tp;
    longint      base;
    longint      spacing;
    longint      due;
    string       detail;
    tp      = track.tp;
    spacing = reading.origin_cycle + track.geo.latency + 1;
    natural = cycle;

    // First operation of the grant, whose start no rule fixes
    if (track.ops_seen == 0) begin
      while (tp.hold_from.size() != 0 && tp.hold_from[0] <= cycle) begin
        if (cycle < tp.hold_until[0]) begin
          return $sformatf("%s in cycle %0d, a PAUSE holds issue from cycle %0d", op_text(op),
                           cycle, tp.hold_from[0]);
        end
        void'(tp.hold_from.pop_front());
        void'(tp.hold_until.pop_front());
      end
      return "";
    end

    base = track.last_op_cycle + 1;
    if (tp.cut_decided && base <= tp.abort_last) base = tp.abort_last + 1;
    if (tp.cut_whole && op.pass == PASS_RESTORE && op.step == 0 && !op.we) base = tp.abort_last + 2;
    due     = op.we ? ((spacing > base) ? spacing : base) : base + op.gap_before;
    natural = due;
    detail  = "";

    // Holds of a PAUSE, which the abort overrides. A read behind a pause
    // element that still counts in cycle m + 4 keeps the rest of the count,
    // so it moves by the m' - m cycles the hold takes out. Otherwise the
    // pause counts in full from the RESUME.
    while (!tp.cut_decided && tp.hold_from.size() != 0 && due >= tp.hold_from[0]) begin
      if (tp.hold_until[0] == NEVER) begin
        return $sformatf("%s in cycle %0d, a PAUSE holds issue from cycle %0d", op_text(op),
                         cycle, tp.hold_from[0]);
      end
      if (!op.we && tp.hold_from[0] > base) due += tp.hold_until[0] - tp.hold_from[0];
      else if (op.we) due = (spacing > tp.hold_until[0]) ? spacing : tp.hold_until[0];
      else due = tp.hold_until[0] + op.gap_before;
      base    = tp.hold_until[0];
      detail  = $sformatf(", the RESUME allows cycle %0d", base);
      void'(tp.hold_from.pop_front());
      void'(tp.hold_until.pop_front());
    end
    if (tp.abort_seen) detail = {detail, $sformatf(", abort sent in cycle %0d", tp.abort_cycle)};
    if (cycle != due) begin
      return $sformatf("%s in cycle %0d, expected in cycle %0d%s", op_text(op), cycle, due, detail);
    end
    return "";
  endfunction

  // Empty when the reading expects the operation seen
  function string op_error(collar_track track, transp_gen reading, bit port_b, sno_mem_port_t port,
                           output transp_op_t op);
    word_t mask;
    word_t data;
    mask = track.geo.width_mask;
    if (!reading.restore_kind && reading.done) return "operation after the last one of the grant";
    if (reading.restore_kind && reading.sweep_complete) return "operation after the restore sweep";
    reading.current(op);
    if (op.port_b != port_b) begin
      return $sformatf("%s on port %s, expected port %s", port.we ? "write" : "read",
                       port_b ? "b" : "a", op.port_b ? "b" : "a");
    end
    if (port.we !== op.we || int'(port.addr) != int'(op.addr)) begin
      return $sformatf("%s %0d, expected %s", port.we ? "write" : "read", port.addr, op_text(op));
    end
    if (op.we) begin
      data = reading.write_data(op);
      if ((port.wdata & mask) !== data) begin
        return $sformatf("write data %h at %0d, expected %h (%s)", port.wdata & mask, op.addr, data,
                         op_text(op));
      end
      if ((port.bwe & mask) !== mask) begin
        return $sformatf("write at %0d with bit enables %h, expected every bit", op.addr,
                         port.bwe & mask);
      end
    end
    return "";
  endfunction

  function void observe_transparent(collar_track track, tb_mem_req_t req, bit test_a, bit test_b);
    transp_track   tp;
    sno_mem_port_t port;
    bit            port_b;
    bit            to_sweep;
    longint        gap;
    longint        natural;
    string         why;
    string         first_why;
    transp_op_t    op;
    transp_op_t    taken_ops [$];
    transp_gen     kept      [$];
    transp_gen     reading;
    word_t         data;
    word_t         mask;

    tp = track.tp;
    if (!test_a && !test_b) return;
    if (!track.granted || tp == null) begin
      tb_fail($sformatf("%s: test operation on the macro port without a GRANT", collar_name(track)));
      return;
    end
    if (tp.lost || track.mismatches >= mismatch_limit) return;
    if (test_a && test_b) begin
      mismatch(track, "test operations on both ports in one cycle of a transparent grant");
      tp.lost = 1'b1;
      return;
    end
    port_b = test_b;
    port   = port_b ? req.b : req.a;
    mask   = track.geo.width_mask;
    gap    = (track.ops_seen == 0) ? 0 : cycle - track.last_op_cycle - 1;

    if (!tp.pins_known) begin
      tp.pins       = req.red;
      tp.pins_known = 1'b1;
    end else if (req.red != tp.pins) begin
      mismatch(track, $sformatf("redundancy pins changed from %h to %h during a transparent grant",
                                tp.pins, req.red));
    end

    // The first operation past the abort's last cycle settles the cut
    if (tp.abort_seen && !tp.cut_decided && cycle > tp.abort_last) decide_cut(track);
    if (tp.ended) begin
      mismatch(track, $sformatf("%s %0d in cycle %0d, after an abort in cycle %0d that needs no restore sweep",
                                port.we ? "write" : "read", port.addr, cycle, tp.abort_cycle));
      tp.lost = 1'b1;
      return;
    end

    // Readings that expect this operation
    first_why = "";
    foreach (tp.hyps[i]) begin
      why = op_error(track, tp.hyps[i], port_b, port, op);
      if (why == "") begin
        kept.push_back(tp.hyps[i]);
        taken_ops.push_back(op);
      end else if (first_why == "") begin
        first_why = (tp.hyps.size() > 1) ? {tp.hyps[i].label, ": ", why} : why;
      end
    end
    if (kept.size() == 0) begin
      mismatch(track, first_why);
      tp.lost = 1'b1;
      return;
    end

    // Cycle, the same for every reading kept
    why = timing_error(track, kept[0], taken_ops[0], natural);
    if (why != "") begin
      mismatch(track, why);
      tp.lost = 1'b1;
      return;
    end

    // Macro model, once for every reading
    track.model_mem.red = req.red;
    data = '0;
    if (port.we) track.model_mem.write(int'(port.addr), port.wdata & mask, port.bwe & mask, port_b);
    else data = track.model_mem.read(int'(port.addr), port_b);

    tp.hyps.delete();
    to_sweep = 1'b0;
    foreach (kept[i]) begin
      reading = kept[i];
      op      = taken_ops[i];
      reading.take(op, data, cycle);
      if (!reading.restore_kind && reading.test_end) pair_end(track, reading);
      if (!reading.restore_kind && tp.cut_sweep && op.address_last) to_sweep = 1'b1;
      tp.hyps.push_back(reading);
    end

    // The interrupted address is complete, the restore sweep follows
    if (to_sweep) tp.hyps = tp.sweeps;

    op = taken_ops[0];
    if (track.ops_seen != 0 && cycle > natural) tp.pause_gaps += int'(cycle - natural);
    tp.ops_by_pass[op.pass]++;
    if (track.ops_seen == 0) track.first_op_cycle = cycle;
    track.idle_cycles  += int'(gap);
    track.ops_seen++;
    track.last_op_cycle = cycle;
  endfunction

  // Signatures of a finished test pass, and its record on a mismatch
  function void pair_end(collar_track track, transp_gen reading);
    transp_track tp;
    int unsigned pair;
    fail_rec_t   rec;
    sig_record_t sig;
    tp                  = track.tp;
    pair                = reading.end_pair;
    tp.pair_done[pair]  = 1'b1;
    tp.pred_sig[pair]   = reading.end_predicted;
    tp.seen_sig[pair]   = reading.end_seen;
    tp.mismatched[pair] = reading.end_predicted != reading.end_seen;
    if (!tp.mismatched[pair]) return;
    rec           = '{default: 0};
    rec.collar    = track.local_index;
    rec.pair      = pair;
    rec.bg        = track.session.pairs[pair].bg;
    rec.port_b    = track.geo.port_type == PORT_DP && track.session.pairs[pair].main_b;
    rec.signature = 1'b1;
    sig.valid     = 1'b1;
    sig.collar    = track.local_index;
    sig.pair      = pair;
    sig.bg        = rec.bg;
    sig.predicted = reading.end_predicted;
    sig.seen      = reading.end_seen;
    tp.records.push_back(rec);
    ctrl_fails[track.ctrl].push_back(rec);
    if (!sig_first[track.ctrl].valid) sig_first[track.ctrl] = sig;
  endfunction

  function void transparent_result(collar_track track, sno_result_t result);
    transp_track tp;
    transp_gen   reading;
    transp_gen   sweep;
    string       name;
    string       first;
    int unsigned diffs;
    longint      limit;
    tp   = track.tp;
    name = collar_name(track);

    if (!result.transparent) tb_fail($sformatf("%s: transparent RESULT without transparent set", name));
    if (!tp.readback_fits(result.readback)) begin
      tb_fail($sformatf("%s: RESULT readback %b, own_gnt %s", name, result.readback,
                        tp.own_cycle < 0 ? "not seen" :
                        tp.readback_seen ? "seen before the abort was taken" :
                                           "seen after the abort was taken"));
    end
    if (result.held !== (result.readback && tp.held_expected)) begin
      tb_fail($sformatf("%s: RESULT held %b, update stage %h at own_gnt, granted entry %h",
                        name, result.held, tp.stage_at_grant, CHAIN_W'(track.granted_entry)));
    end
    if (result.repair != track.granted_entry) begin
      tb_fail($sformatf("%s: RESULT entry %h, granted entry %h", name, result.repair,
                        track.granted_entry));
    end
    track.table_entry = track.granted_entry;

    // Where the grant ended
    if (!tp.lost) begin
      if (tp.abort_seen && !tp.cut_decided) decide_cut(track);
      reading = tp.main_reading();
      sweep   = null;
      foreach (tp.hyps[i]) if (tp.hyps[i].restore_kind && tp.hyps[i].sweep_complete) sweep = tp.hyps[i];
      if (result.verdict inside {VERDICT_PASS, VERDICT_FAIL}) begin
        if (reading == null || !reading.done) begin
          tb_fail($sformatf("%s: %s RESULT after %0d of %0d operations", name, result.verdict.name(),
                            track.ops_seen, track.ops_expected));
        end else if (result.verdict != tp.verdict_expected()) begin
          tb_fail($sformatf("%s: verdict %s, the signatures give %s", name, result.verdict.name(),
                            tp.verdict_expected().name()));
        end
      end else if (result.verdict == VERDICT_ABORTED) begin
        if (!tp.abort_seen) begin
          tb_fail($sformatf("%s: ABORTED RESULT without an ABORT or ABORT_COLLAR", name));
        end else if (result.error != tp.abort_reason) begin
          tb_fail($sformatf("%s: ABORTED RESULT with error %s, the first abort gave %s", name,
                            result.error.name(), tp.abort_reason.name()));
        end
        if (tp.abort_seen && tp.cut_sweep && sweep == null) begin
          tb_fail($sformatf("%s: ABORTED RESULT before the restore sweep completed (%0d operations, abort sent in cycle %0d)",
                            name, track.ops_seen, tp.abort_cycle));
        end else if (tp.abort_seen && tp.cut_sweep) begin
          tp.swept             = 1'b1;
          tp.sweep_first_cycle = sweep.sweep_first_cycle;
          tp.sweep_last_cycle  = sweep.sweep_last_cycle;
          tp.sweep_element     = sweep.sweep_element;
          tp.sweep_done_addrs  = sweep.sweep_done;
          tp.sweep_addresses   = track.geo.depth;
          $display("INFO: %s ABORTED, abort at cycle %0d, restore sweep of element %0d with %0d steps done from +%0d to +%0d, RESULT at +%0d",
                   name, tp.abort_cycle, tp.sweep_element, tp.sweep_done_addrs,
                   tp.sweep_first_cycle - tp.abort_cycle, tp.sweep_last_cycle - tp.abort_cycle,
                   cycle - tp.abort_cycle);
          limit = (track.geo.latency + 2) * track.geo.depth + 16;
          if (cycle - (tp.sweep_first_cycle - BUS_TO_MACRO) > limit) begin
            tb_fail($sformatf("%s: RESULT %0d cycles after the first sweep read on the test bus, at most (RL + 2)n + 16 = %0d",
                              name, cycle - (tp.sweep_first_cycle - BUS_TO_MACRO), limit));
          end
        end else if (tp.abort_seen && track.ops_seen == 0) begin
          $display("INFO: %s ABORTED without a sweep or an operation, abort at cycle %0d, RESULT at +%0d",
                   name, tp.abort_cycle, cycle - tp.abort_cycle);
        end else if (tp.abort_seen) begin
          $display("INFO: %s ABORTED without a sweep, abort at cycle %0d, last operation at +%0d, RESULT at +%0d",
                   name, tp.abort_cycle, track.last_op_cycle - tp.abort_cycle,
                   cycle - tp.abort_cycle);
        end
      end else begin
        tb_fail($sformatf("%s: RESULT verdict %s after a GRANT", name, result.verdict.name()));
      end
    end

    // A fault-free memory holds what it held at the grant
    if (!track.mem.faulty()) begin
      diffs = track.mem.content_diffs(track.grant_mem, first);
      if (diffs != 0) begin
        tb_fail($sformatf("%s: content changed in %0d places by a transparent %s grant, first %s",
                          name, diffs, result.verdict.name(), first));
      end
    end
  endfunction

  // ==========================================================================
  // ROM collars
  // ==========================================================================

  function void rom_grant(collar_track track);
    track.ops_expected     = 2 * track.geo.depth;
    track.rom_misr         = '0;
    track.rom_seen         = '0;
    track.rom_reads        = 0;
    track.rom_compared     = 1'b0;
    track.rom_mismatch     = 1'b0;
    track.rom_held         = 1'b0;
    track.rom_hold_from    = NEVER;
    track.rom_hold_until   = NEVER;
    track.rom_abort_seen   = 1'b0;
    track.rom_abort_reason = ERR_NONE;
    track.rom_gaps         = 0;
    track.table_entry      = track.granted_entry;
  endfunction

  // PAUSE holds issue from cycle m + 4 on the test bus, RESUME gives the
  // next read in cycle m' + 4, and an abort allows no read after m + 4
  function void rom_down(collar_track track, sno_sb_down_e kind, sno_err_e reason, longint at);
    if (track.rom_abort_seen) return;
    case (kind)
      SB_ABORT, SB_ABORT_COLLAR: begin
        track.rom_abort_seen   = 1'b1;
        track.rom_abort_cycle  = at;
        track.rom_abort_reason = reason;
        track.rom_abort_last   = at + ABORT_LAST_AFTER + BUS_TO_MACRO;
      end
      SB_PAUSE: begin
        if (track.rom_hold_from != NEVER && track.rom_hold_until == NEVER) return;
        track.rom_held       = 1'b1;
        track.rom_hold_from  = at + PAUSE_HOLD_AFTER + BUS_TO_MACRO;
        track.rom_hold_until = NEVER;
      end
      SB_RESUME: begin
        if (track.rom_hold_from == NEVER || track.rom_hold_until != NEVER) return;
        track.rom_hold_until = at + RESUME_OP_AFTER + BUS_TO_MACRO;
      end
      default: ;
    endcase
  endfunction

  // A signature pass reads 0 to n - 1 and n - 1 to 0 on port a, one read a
  // cycle, and never writes. The model reads its own copy of the macro, so
  // the seen signature includes every planted fault.
  function void observe_rom(collar_track track, tb_mem_req_t req, bit test_a, bit test_b);
    int unsigned n;
    int unsigned expected;
    word_t       data;
    n = track.geo.depth;
    if (req.b != '0 || req.red != '0) begin
      mismatch(track, $sformatf("ROM port b %h or redundancy pins %h not held at zero", req.b, req.red));
    end
    if (test_a && (req.a.we || req.a.wdata != '0 || req.a.bwe != '0)) begin
      mismatch(track, $sformatf("ROM port a with we %b wdata %h bwe %h", req.a.we, req.a.wdata,
                                req.a.bwe));
    end
    if (!test_a) begin
      if (track.granted && track.rom_reads > 0 && track.rom_reads < 2 * n) track.rom_gaps++;
      return;
    end
    if (!track.granted) begin
      tb_fail($sformatf("collar %0d.%0d: ROM read on the macro port without a GRANT", track.ctrl,
                        track.local_index));
      return;
    end
    if (track.mismatches >= mismatch_limit) return;
    if (track.rom_reads >= 2 * n) begin
      mismatch(track, $sformatf("ROM read of %0d after the %0d reads of the pass", req.a.addr, 2 * n));
      return;
    end
    if (track.rom_abort_seen && cycle > track.rom_abort_last) begin
      mismatch(track, $sformatf("ROM read in cycle %0d, the abort sent in cycle %0d allows none after cycle %0d",
                                cycle, track.rom_abort_cycle, track.rom_abort_last));
    end
    if (track.rom_hold_from != NEVER && cycle >= track.rom_hold_from &&
        cycle < track.rom_hold_until) begin
      mismatch(track, $sformatf("ROM read in cycle %0d, a PAUSE holds issue from cycle %0d to %0d",
                                cycle, track.rom_hold_from, track.rom_hold_until));
    end
    expected = (track.rom_reads < n) ? track.rom_reads : 2 * n - 1 - track.rom_reads;
    if (int'(req.a.addr) != int'(expected)) begin
      mismatch(track, $sformatf("ROM read %0d of the pass at address %0d, expected %0d",
                                track.rom_reads, req.a.addr, expected));
    end
    if (track.rom_reads == 0) begin
      track.model_mem.copy_from(track.mem);
      track.first_op_cycle = cycle;
      track.in_pass        = 1'b1;
    end
    data           = track.model_mem.read(expected);
    track.rom_misr = misr_step(track.rom_misr, data, misr_w, misr_poly(misr_w));
    track.rom_reads++;
    track.ops_seen++;
    track.last_op_cycle = cycle;
    if (track.rom_reads == 2 * n) begin
      track.in_pass  = 1'b0;
      track.rom_seen = track.rom_misr;
      rom_compare(track);
    end
  endfunction

  // The compare of a pass whose last read came in time
  function void rom_compare(collar_track track);
    fail_rec_t   rec;
    sig_record_t sig;
    track.rom_compared  = 1'b1;
    track.rom_mismatch  = track.rom_seen != track.rom_good;
    sig_last[track.ctrl].valid    = 1'b1;
    sig_last[track.ctrl].mismatch = track.rom_mismatch;
    sig_last[track.ctrl].collar   = track.local_index;
    sig_last[track.ctrl].pair     = 0;
    sig_last[track.ctrl].seen     = track.rom_seen;
    if (!track.rom_mismatch) return;
    rec           = '{default: 0};
    rec.collar    = track.local_index;
    rec.signature = 1'b1;
    track.fails.push_back(rec);
    ctrl_fails[track.ctrl].push_back(rec);
    sig.valid     = 1'b1;
    sig.collar    = track.local_index;
    sig.pair      = 0;
    sig.bg        = 0;
    sig.predicted = track.rom_good;
    sig.seen      = track.rom_seen;
    if (!sig_first[track.ctrl].valid) sig_first[track.ctrl] = sig;
  endfunction

  function sno_verdict_e rom_verdict_expected(collar_track track);
    return track.rom_mismatch ? VERDICT_FAIL : VERDICT_PASS;
  endfunction

  function void rom_result(collar_track track, sno_result_t result);
    string name;
    bit    decided;
    name = collar_name(track);
    if (result.bira != BIRA_NONE || result.pair_na || result.interact_na || result.diagnostic ||
        result.held || result.readback || result.transparent != track.session.transparent) begin
      tb_fail($sformatf("%s: ROM RESULT bira %s pair_na %b interact_na %b diagnostic %b held %b readback %b transparent %b, session transparent %b",
                        name, result.bira.name(), result.pair_na, result.interact_na,
                        result.diagnostic, result.held, result.readback, result.transparent,
                        track.session.transparent));
    end
    if (result.repair != track.granted_entry) begin
      tb_fail($sformatf("%s: ROM RESULT entry %h, granted entry %h", name, result.repair,
                        track.granted_entry));
    end
    track.table_entry = track.granted_entry;
    if (track.rom_compared && !track.rom_held && track.rom_gaps != 0) begin
      tb_fail($sformatf("%s: %0d idle cycles between the first and the last of %0d ROM reads",
                        name, track.rom_gaps, 2 * track.geo.depth));
    end

    // The RESULT is decided up to three cycles before it is sent, and an
    // abort taken after that leaves it standing
    decided = track.rom_compared && track.rom_abort_seen &&
              track.rom_abort_cycle + 1 >= cycle - 3;
    if (result.verdict == VERDICT_ABORTED) begin
      if (!track.rom_abort_seen) begin
        tb_fail($sformatf("%s: ABORTED ROM RESULT without an ABORT or ABORT_COLLAR", name));
      end else if (result.error != track.rom_abort_reason) begin
        tb_fail($sformatf("%s: ABORTED ROM RESULT with error %s, the first abort gave %s", name,
                          result.error.name(), track.rom_abort_reason.name()));
      end
      $display("INFO: %s ROM ABORTED, abort at cycle %0d, %0d of %0d reads, compared %0d, RESULT at +%0d",
               name, track.rom_abort_cycle, track.rom_reads, 2 * track.geo.depth,
               track.rom_compared, cycle - track.rom_abort_cycle);
    end else if (result.verdict inside {VERDICT_PASS, VERDICT_FAIL}) begin
      if (track.rom_abort_seen && !decided) begin
        tb_fail($sformatf("%s: ROM RESULT %s after an abort sent in cycle %0d, RESULT in cycle %0d",
                          name, result.verdict.name(), track.rom_abort_cycle, cycle));
      end
      if (!track.rom_compared) begin
        tb_fail($sformatf("%s: ROM RESULT %s after %0d of %0d reads", name, result.verdict.name(),
                          track.rom_reads, 2 * track.geo.depth));
      end else if (result.verdict != rom_verdict_expected(track)) begin
        tb_fail($sformatf("%s: ROM verdict %s, the model's signature %h against the image's %h gives %s",
                          name, result.verdict.name(), track.rom_seen, track.rom_good,
                          rom_verdict_expected(track).name()));
      end
      if (result.error != ERR_NONE) begin
        tb_fail($sformatf("%s: ROM RESULT %s with error %s", name, result.verdict.name(),
                          result.error.name()));
      end
    end else begin
      tb_fail($sformatf("%s: ROM RESULT verdict %s after a GRANT", name, result.verdict.name()));
    end
  endfunction


  // ==========================================================================
  // CAM collars
  // ==========================================================================

  function void cam_grant(collar_track track);
    track.cam_ops.restart();
    track.ops_expected      = track.cam_ops.list.size();
    track.ops_seen          = 0;
    track.cam_na            = track.session != null && track.session.transparent;
    track.cam_searches      = 0;
    track.cam_held          = 1'b0;
    track.cam_hold_from     = NEVER;
    track.cam_hold_until    = NEVER;
    track.cam_abort_seen    = 1'b0;
    track.cam_abort_reason  = ERR_NONE;
    track.cam_last_ml_cycle = -1;
    track.cam_sweeping      = 1'b0;
    track.cam_swept         = 0;
    track.cam_sweep_first   = -1;
    track.cam_sweep_last    = -1;
    track.cam_sweep_gaps    = 0;
    track.idle_cycles       = 0;
    track.idle_since_op     = 0;
    track.pause_cycles      = 0;
    track.in_pass           = 1'b0;
    track.stopped           = 1'b0;
    track.cam_due.delete();
    track.cam_raw_checked   = 0;
    track.cam_raw_wrong     = 0;
    track.table_entry       = track.granted_entry;
  endfunction

  // PAUSE holds issue from cycle m + 4 on the test bus and RESUME gives the
  // next operation in cycle m' + 4. After an abort CAM-ML issues nothing
  // past cycle m + 4 and the invalidate sweep follows.
  function void cam_down(collar_track track, sno_sb_down_e kind, sno_err_e reason, longint at);
    if (track.cam_abort_seen) return;
    case (kind)
      SB_ABORT, SB_ABORT_COLLAR: begin
        track.cam_abort_seen   = 1'b1;
        track.cam_abort_cycle  = at;
        track.cam_abort_reason = reason;
        track.cam_abort_last   = at + ABORT_LAST_AFTER + BUS_TO_MACRO;
      end
      SB_PAUSE: begin
        if (track.cam_hold_from != NEVER && track.cam_hold_until == NEVER) return;
        track.cam_held       = 1'b1;
        track.cam_hold_from  = at + PAUSE_HOLD_AFTER + BUS_TO_MACRO;
        track.cam_hold_until = NEVER;
      end
      SB_RESUME: begin
        if (track.cam_hold_from == NEVER || track.cam_hold_until != NEVER) return;
        track.cam_hold_until = at + RESUME_OP_AFTER + BUS_TO_MACRO;
      end
      default: ;
    endcase
  endfunction

  function string cam_op_text(cam_step_t op);
    if (op.we) return $sformatf("write %0d word %h valid %0d (run %0d M%0d op %0d)", op.addr, op.word,
                                op.valid, op.run, op.element + 1, op.op_index);
    return $sformatf("search %h for %s(%0d) (run %0d M%0d op %0d)", op.key, op.mode.name(), op.addr,
                     op.run, op.element + 1, op.op_index);
  endfunction

  function bit cam_op_fits(collar_track track, sno_cam_req_t port, cam_step_t op);
    word_t mask;
    mask = track.geo.width_mask;
    if (op.we) return port.we && !port.se && int'(port.entry) == int'(op.addr) &&
                      port.word == (op.word & mask) && port.valid == op.valid;
    return port.se && !port.we && port.key == (op.key & mask);
  endfunction

  // Response word of a fault-free CAM, built from the pattern on its own
  // so that it does not share the package function of the design
  function word_t cam_good_word(cam_step_t op, int unsigned entries);
    sno_cam_rsp_t rsp;
    int unsigned  count;
    rsp   = '0;
    count = 0;
    for (int e = int'(entries) - 1; e >= 0; e--) begin
      case (op.mode)
        CAM_ALL:  rsp.match[e] = 1'b1;
        CAM_LOW:  rsp.match[e] = e <= int'(op.addr);
        CAM_HIGH: rsp.match[e] = e >= int'(op.addr);
        default:  rsp.match[e] = 1'b0;
      endcase
      if (rsp.match[e]) begin
        rsp.addr = CAM_ADDR_W'(e);
        count++;
      end
    end
    rsp.hit   = count != 0;
    rsp.multi = count > 1;
    return cam_response(rsp, entries);
  endfunction

  // Test writes and searches of a CAM collar. Every operation of CAM-ML is
  // checked in order, each search gets its response word from the core
  // model, and a word that differs from the pattern makes one record.
  function void observe_cam(collar_track track, tb_mem_req_t req, bit test_w, bit test_s);
    cam_step_t     op;
    cam_step_t     ahead;
    word_t       seen;
    word_t       good;
    word_t       diff;
    fail_rec_t   rec;
    cam_due_t    due;
    int unsigned n;
    int unsigned width;
    n     = track.geo.depth;
    width = cam_rsp_width(n);
    if (!test_w && !test_s) begin
      if (track.granted && track.cam_sweeping && track.cam_swept < n) track.cam_sweep_gaps++;
      else if (track.granted && track.in_pass && !track.stopped) begin
        track.idle_cycles++;
        track.idle_since_op++;
      end
      return;
    end
    if (!track.granted) begin
      tb_fail($sformatf("collar %0d.%0d: CAM %s on the macro port without a GRANT", track.ctrl,
                        track.local_index, test_w ? "write" : "search"));
      return;
    end
    if (track.mismatches >= mismatch_limit) return;
    if (track.cam_na) begin
      mismatch(track, "operation on a CAM collar in a transparent session");
      return;
    end
    if (test_w && test_s) begin
      mismatch(track, "test write and search in one cycle");
      return;
    end

    // After the abort, an operation past cycle m + 4 or off CAM-ML is the sweep
    if (track.cam_abort_seen && !track.cam_sweeping) begin
      if (cycle > track.cam_abort_last || !track.cam_ops.peek_next(ahead) ||
          !cam_op_fits(track, req.cam, ahead)) begin
        track.cam_sweeping = 1'b1;

        // An M6 write of entry 0 is also the first sweep write, so a sweep
        // seen to start at entry 1 right after it has already begun
        if (track.cam_ops.issued != 0 && test_w && int'(req.cam.entry) == 1 &&
            track.cam_last_ml_cycle == cycle - 1) begin
          op = track.cam_ops.list[track.cam_ops.issued-1];
          if (op.we && !op.valid && op.addr == 0) begin
            track.cam_swept       = 1;
            track.cam_sweep_first = cycle - 1;
          end
        end
      end
    end
    if (track.cam_sweeping) begin
      cam_sweep_op(track, req.cam, test_w);
      return;
    end

    // Next CAM-ML operation
    if (!track.cam_ops.next(op)) begin
      mismatch(track, $sformatf("CAM %s after the %0d operations of CAM-ML", test_w ? "write" : "search",
                                track.ops_expected));
      return;
    end
    if (track.cam_hold_from != NEVER && cycle >= track.cam_hold_from && cycle < track.cam_hold_until) begin
      mismatch(track, $sformatf("%s in cycle %0d, a PAUSE holds issue from cycle %0d to %0d",
                                cam_op_text(op), cycle, track.cam_hold_from, track.cam_hold_until));
    end
    if (!cam_op_fits(track, req.cam, op)) begin
      mismatch(track, $sformatf("macro port we %0d entry %0d word %h valid %0d se %0d key %h, expected %s",
                                req.cam.we, req.cam.entry, req.cam.word, req.cam.valid, req.cam.se,
                                req.cam.key, cam_op_text(op)));
    end
    if (!track.in_pass) begin
      track.in_pass        = 1'b1;
      track.first_op_cycle = cycle;
      track.idle_cycles    = 0;
      track.pause_cycles   = 0;
    end
    track.ops_seen++;
    track.last_op_cycle     = cycle;
    track.cam_last_ml_cycle = cycle;
    track.idle_since_op     = 0;
    track.stopped           = 1'b0;
    if (track.cam_ops.done) track.in_pass = 1'b0;
    if (op.we) return;

    // Search: the core model answers before the writes of this edge land
    track.cam_searches++;
    seen = cam_response(track.cam_mem.search(op.key & track.geo.width_mask), n);
    good = cam_good_word(op, n);
    diff = seen ^ good;
    for (int b = width; b < DATA_W; b++) diff[b] = 1'b0;
    due.cycle   = cycle + track.geo.latency + 1;
    due.word    = seen;
    due.element = op.element;
    due.addr    = op.addr;
    track.cam_due.push_back(due);
    if (diff == '0) return;
    rec           = '{default: 0};
    rec.row       = op.addr;
    rec.position  = 0;
    rec.bit_count = $countones(diff);
    for (int b = width - 1; b >= 0; b--) if (diff[b]) rec.first_bit = b;
    for (int b = 0; b < int'(width); b++) if (diff[b]) rec.last_bit = b;
    rec.collar    = track.local_index;
    rec.element   = op.element;
    rec.op_index  = op.op_index;
    rec.pair      = op.run;
    rec.bg        = op.bg;
    rec.cam       = 1'b1;
    track.fails.push_back(rec);
    ctrl_fails[track.ctrl].push_back(rec);
    if (verbose) begin
      $display("INFO: collar %0d.%0d %s responds %h, pattern gives %h", track.ctrl,
               track.local_index, cam_op_text(op), seen & ~({DATA_W{1'b1}} << width), good);
    end
  endfunction

  // Invalidate sweep: entries 0 to n - 1, one write a cycle, the all-zero
  // word and the valid bit clear
  function void cam_sweep_op(collar_track track, sno_cam_req_t port, bit test_w);
    cam_op_t     expected;
    int unsigned run;
    int unsigned n;
    n = track.geo.depth;
    if (!test_w) begin
      mismatch(track, $sformatf("CAM search with key %h during the invalidate sweep", port.key));
      return;
    end
    if (track.cam_swept >= n) begin
      mismatch(track, $sformatf("CAM write of entry %0d after the %0d writes of the invalidate sweep",
                                port.entry, n));
      return;
    end
    run      = track.cam_ops.issued != 0 ? track.cam_ops.list[track.cam_ops.issued-1].run : 0;
    expected = cam_sweep_write(run, track.cam_swept, track.geo.width);
    if (int'(port.entry) != int'(expected.addr) || port.word !== word_t'(expected.word) ||
        port.valid !== expected.valid) begin
      mismatch(track, $sformatf("invalidate sweep write of entry %0d word %h valid %0d, expected entry %0d word %h valid %0d",
                                port.entry, port.word, port.valid, expected.addr, expected.word,
                                expected.valid));
    end
    if (track.cam_swept == 0) track.cam_sweep_first = cycle;
    track.cam_sweep_last = cycle;
    track.cam_swept++;
    track.ops_seen++;
  endfunction

  // Response word on the test bus, due at S4 + SL of its search
  function void cam_check_bus(collar_track track, logic rvalid, logic [DATA_W-1:0] rdata);
    word_t       mask;
    cam_due_t    due;
    mask = ~({DATA_W{1'b1}} << cam_rsp_width(track.geo.depth));
    while (track.cam_due.size() != 0 && track.cam_due[0].cycle < cycle) void'(track.cam_due.pop_front());
    if (track.cam_due.size() == 0 || track.cam_due[0].cycle != cycle) return;
    due = track.cam_due.pop_front();
    track.cam_raw_checked++;
    if (rvalid !== 1'b1 || (rdata & mask) !== due.word || (rdata & ~mask) !== '0) begin
      track.cam_raw_wrong++;
      mismatch(track, $sformatf("test bus response of the M%0d search (%0d) in cycle %0d: rvalid %b rdata %h, the macro answered %h",
                                due.element + 1, due.addr, cycle, rvalid, rdata, due.word));
    end
  endfunction

  function sno_verdict_e cam_verdict_expected(collar_track track);
    return track.fails.size() != 0 ? VERDICT_FAIL : VERDICT_PASS;
  endfunction

  function void cam_result(collar_track track, sno_result_t result);
    string name;
    int unsigned n;
    name = collar_name(track);
    n    = track.geo.depth;
    if (result.bira != BIRA_NONE || result.interact_na || result.diagnostic || result.held ||
        result.readback || result.pair_na != track.cam_na ||
        result.transparent != track.session.transparent) begin
      tb_fail($sformatf("%s: CAM RESULT bira %s pair_na %b interact_na %b diagnostic %b held %b readback %b transparent %b, expected NONE, pair_na %b and transparent %b",
                        name, result.bira.name(), result.pair_na, result.interact_na,
                        result.diagnostic, result.held, result.readback, result.transparent,
                        track.cam_na, track.session.transparent));
    end
    if (result.repair != track.granted_entry) begin
      tb_fail($sformatf("%s: CAM RESULT entry %h, granted entry %h", name, result.repair,
                        track.granted_entry));
    end
    track.table_entry = track.granted_entry;
    if (track.ops_seen != 0) track.cam_runs_ended++;

    if (track.cam_na) begin
      if (result.verdict != VERDICT_PASS || result.error != ERR_NONE || track.ops_seen != 0) begin
        tb_fail($sformatf("%s: CAM RESULT %s error %s after %0d operations in a transparent session, expected PASS with pair_na and none",
                          name, result.verdict.name(), result.error.name(), track.ops_seen));
      end
      return;
    end

    if (result.verdict == VERDICT_ABORTED) begin
      if (!track.cam_abort_seen) begin
        tb_fail($sformatf("%s: ABORTED CAM RESULT without an ABORT or ABORT_COLLAR", name));
      end else if (result.error != track.cam_abort_reason) begin
        tb_fail($sformatf("%s: ABORTED CAM RESULT with error %s, the first abort gave %s", name,
                          result.error.name(), track.cam_abort_reason.name()));
      end

      // Once CAM-ML has written an entry, every entry is invalidated before
      // the RESULT, one write a cycle
      if (track.cam_ops.issued != 0 && track.cam_swept != n) begin
        tb_fail($sformatf("%s: ABORTED CAM RESULT after %0d of %0d invalidate writes", name,
                          track.cam_swept, n));
      end
      if (track.cam_swept != 0 && track.cam_sweep_gaps != 0) begin
        tb_fail($sformatf("%s: %0d idle cycles inside the invalidate sweep", name, track.cam_sweep_gaps));
      end
      if (track.cam_swept != 0 && cycle - track.cam_abort_cycle > longint'(n) + 8 + ABORT_LAST_AFTER + 16) begin
        tb_fail($sformatf("%s: ABORTED CAM RESULT %0d cycles after the abort, sweep of %0d entries",
                          name, cycle - track.cam_abort_cycle, n));
      end
      $display("INFO: %s CAM ABORTED, abort at cycle %0d, %0d of %0d CAM-ML operations, sweep of %0d from +%0d to +%0d, RESULT at +%0d",
               name, track.cam_abort_cycle, track.cam_ops.issued, track.ops_expected,
               track.cam_swept, track.cam_sweep_first - track.cam_abort_cycle,
               track.cam_sweep_last - track.cam_abort_cycle, cycle - track.cam_abort_cycle);
      return;
    end
    if (!(result.verdict inside {VERDICT_PASS, VERDICT_FAIL})) begin
      tb_fail($sformatf("%s: CAM RESULT verdict %s after a GRANT", name, result.verdict.name()));
      return;
    end
    if (result.error != ERR_NONE) begin
      tb_fail($sformatf("%s: CAM RESULT %s with error %s", name, result.verdict.name(),
                        result.error.name()));
    end
    if (track.mismatches != 0) return;
    if (!track.cam_ops.done) begin
      tb_fail($sformatf("%s: CAM RESULT %s after %0d of %0d CAM-ML operations", name,
                        result.verdict.name(), track.cam_ops.issued, track.ops_expected));
      return;
    end
    if (track.cam_abort_seen && track.cam_swept != 0) begin
      tb_fail($sformatf("%s: CAM RESULT %s after an invalidate sweep", name, result.verdict.name()));
    end
    if (result.verdict != cam_verdict_expected(track)) begin
      tb_fail($sformatf("%s: CAM verdict %s, the model predicts %0d failing searches", name,
                        result.verdict.name(), track.fails.size()));
    end
    if (!track.cam_held && track.idle_cycles != track.pause_cycles) begin
      tb_fail($sformatf("%s: %0d idle cycles between the first and the last CAM-ML operation, %0d from stops",
                        name, track.idle_cycles, track.pause_cycles));
    end
  endfunction

  // Entries the core model holds valid
  function int unsigned cam_valid_entries(int unsigned gidx);
    word_t       word;
    bit          valid;
    int unsigned count;
    count = 0;
    for (int e = 0; e < int'(collars[gidx].geo.depth); e++) begin
      collars[gidx].cam_mem.peek(e, word, valid);
      count += valid;
    end
    return count;
  endfunction

  // Stored cells that differ from the content at the grant
  function int unsigned content_diffs(int unsigned gidx);
    string first;
    return collars[gidx].mem.content_diffs(collars[gidx].grant_mem, first);
  endfunction

  // ==========================================================================
  // Summaries
  // ==========================================================================

  function int unsigned fail_total(int unsigned ctrl);
    return ctrl_fails[ctrl].size();
  endfunction

  // Fails of the first pass of a collar, which the FIFO records
  function bit collar_repairable(int unsigned gidx);
    return repairable(collars[gidx].cells, int'(cfg.spare_rows), int'(cfg.spare_cols));
  endfunction
endclass

// Handle shared by the testbench modules
scoreboard sb;

// Functional traffic on ROM collars: reads checked against the image, and
// writes and port b requests tried and refused
int unsigned client_rom_reads   [MAX_COLLARS];
int unsigned client_rom_refused [MAX_COLLARS];

// ============================================================================
// Fuse records
// ============================================================================

localparam int unsigned OTP_SLOTS = 128;
localparam int unsigned OTP_COPY_B = 512;
localparam logic [7:0] RECORD_MARK = 8'h5A;

typedef logic [31:0] otp_copy_t[4];

function automatic logic [15:0] record_crc(otp_copy_t copy);
  logic [15:0] crc;
  crc = CRC_INIT;
  for (int w = 0; w < 3; w++) begin
    crc = crc16_flit(crc, copy[w][31:16]);
    crc = crc16_flit(crc, copy[w][15:0]);
  end
  return crc16_flit(crc, copy[3][31:16]);
endfunction

function automatic otp_copy_t record_copy(sno_repair_t entry, int unsigned gidx);
  otp_copy_t copy;
  for (int w = 0; w < 3; w++) copy[w] = repair_word(entry, 2'(w));
  copy[3]       = '0;
  copy[3][31:24] = RECORD_MARK;
  copy[3][22:16] = 7'(gidx);
  copy[3][15:0]  = record_crc(copy);
  return copy;
endfunction

// Spares of a record in the repair entry layout, status and applied clear
function automatic sno_repair_t copy_entry(otp_copy_t copy);
  sno_repair_t entry;
  entry = '0;
  for (int s = 0; s < MAX_SPARE_ROWS; s++) begin
    entry.rows[s].row   = copy[s/2][16*(s%2)+:12];
    entry.rows[s].state = sno_spare_e'(copy[s/2][16*(s%2)+12+:2]);
  end
  for (int s = 0; s < MAX_SPARE_COLS; s++) begin
    entry.cols[s].io    = copy[2][16*s+:8];
    entry.cols[s].state = sno_spare_e'(copy[2][16*s+8+:2]);
  end
  return entry;
endfunction

class fuse_model;
  sno_cfg_t    cfg;
  int unsigned num_collars;
  sno_repair_t table_entries [];
  bit          used          [];
  int unsigned warnings;
  bit          fuse_error;
  int unsigned first_blank;

  function new(sno_cfg_t cfg);
    this.cfg    = cfg;
    num_collars = int'(cfg.num_ctrl) * int'(cfg.collars_per_ctrl);
    table_entries = new[num_collars];
    used          = new[num_collars];
  endfunction

  function bit blank(otp_copy_t copy);
    return copy[0] == 0 && copy[1] == 0 && copy[2] == 0 && copy[3] == 0;
  endfunction

  function bit good(otp_copy_t copy);
    sno_repair_t entry;
    if (record_crc(copy) != copy[3][15:0]) return 1'b0;
    if (copy[3][31:24] != RECORD_MARK || int'(copy[3][22:16]) >= num_collars) return 1'b0;
    if (norepair_collars(cfg)[copy[3][22:16]]) return 1'b0;
    entry = copy_entry(copy);
    for (int s = 0; s < MAX_SPARE_ROWS; s++) begin
      if (entry.rows[s].state == 2'd3) return 1'b0;
      if (s >= int'(cfg.spare_rows) && entry.rows[s].state != SPARE_FREE) return 1'b0;
    end
    for (int s = 0; s < MAX_SPARE_COLS; s++) begin
      if (entry.cols[s].state == 2'd3) return 1'b0;
      if (s >= int'(cfg.spare_cols) && entry.cols[s].state != SPARE_FREE) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Expected table, FUSE_WARN and FUSE error of a power-up load
  function void load(logic [31:0] words[], bit chain_ok = 1'b1);
    otp_copy_t copy_a;
    otp_copy_t copy_b;
    bit        good_a;
    bit        good_b;
    foreach (table_entries[i]) begin
      table_entries[i] = '0;
      used[i]          = 1'b0;
    end
    warnings    = 0;
    fuse_error  = 1'b0;
    first_blank = OTP_SLOTS;
    for (int slot = 0; slot < OTP_SLOTS; slot++) begin
      for (int w = 0; w < 4; w++) begin
        copy_a[w] = words[4*slot+w];
        copy_b[w] = words[OTP_COPY_B+4*slot+w];
      end
      if (blank(copy_a) && blank(copy_b)) begin
        first_blank = slot;
        break;
      end
      good_a = good(copy_a);
      good_b = good(copy_b);
      if (good_a && good_b) begin
        if (copy_a == copy_b) take(copy_a, chain_ok);
        else fuse_error = 1'b1;
      end else if (good_a || good_b) begin
        warnings++;
        take(good_a ? copy_a : copy_b, chain_ok);
      end else begin
        warnings += 2;
        fuse_error = 1'b1;
      end
    end
  endfunction

  function void take(otp_copy_t copy, bit chain_ok);
    int unsigned gidx;
    gidx                      = int'(copy[3][22:16]);
    table_entries[gidx]         = copy_entry(copy);
    table_entries[gidx].status  = BIRA_REPAIRABLE;
    table_entries[gidx].applied = chain_ok;
    used[gidx]                  = 1'b1;
  endfunction
endclass
