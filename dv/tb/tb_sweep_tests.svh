// ============================================================================
// tb_sweep_tests.svh : sessions sized from the build configuration
// ============================================================================

// The simulator's time per cycle grows with the collars of the build, so the
// operations a controller may issue in one session shrink as the build grows
localparam longint SWEEP_WORK = 2400000;
localparam longint SWEEP_OPS_LIMIT = SWEEP_WORK / N;

bit     sweep_tested  [N];
bit     sweep_shared  [NUM_CTRL];
bit     sweep_fits    [N];
longint sweep_cost    [N];

// ============================================================================
// Choices
// ============================================================================

function automatic longint sweep_ops(int unsigned gidx, pair_cfg_t pairs[$]);
  longint total;
  total = 0;
  foreach (pairs[p]) begin
    if (pairs[p].main_b && CFG.collar[gidx].port_type == PORT_SP) continue;
    total += longint'(ops_per_word(builtin_elements(pairs[p].alg))) *
             longint'(CFG.collar[gidx].depth);
  end
  return total;
endfunction

function automatic pair_cfg_t sweep_pair(sno_alg_e alg, bit allow_b);
  return make_pair(alg, sno_bg_e'($urandom_range(int'(BG_INTRA))), 1'($urandom_range(1)),
                   allow_b && $urandom_range(3) == 0, $urandom_range(INTRA_MAX));
endfunction

// A March algorithm drawn from those that let the deepest collar of the
// build run with the bit-write-enable test within the limit, or from all
function automatic sno_alg_e sweep_alg();
  sno_alg_e  algs[3];
  sno_alg_e  fitting[$];
  pair_cfg_t pairs[$];
  int        deepest;
  algs    = '{ALG_MATS_PLUS, ALG_MARCH_CM, ALG_MARCH_SS};
  deepest = 0;
  for (int g = 0; g < N; g++) if (CFG.collar[g].depth > CFG.collar[deepest].depth) deepest = g;
  foreach (algs[a]) begin
    pairs = '{make_pair(algs[a]), make_pair(ALG_BWE)};
    if (sweep_ops(deepest, pairs) <= SWEEP_OPS_LIMIT) fitting.push_back(algs[a]);
  end
  if (fitting.size() == 0) foreach (algs[a]) fitting.push_back(algs[a]);
  return fitting[$urandom_range(fitting.size() - 1)];
endfunction

function automatic session_cfg sweep_session(int unsigned ctrl, bit [15:0] mask, pair_cfg_t pairs[$],
                                             bit scramble);
  session_cfg session;
  session          = new(ctrl);
  session.mask     = mask;
  session.pairs    = pairs;
  session.scramble = scramble;
  return session;
endfunction

// Collars that hold the extremes of those the session can afford: least
// and greatest depth and width, and the first collar of every read latency
function automatic void sweep_extremes(ref bit chosen[N]);
  int deepest;
  int shallowest;
  int widest;
  int narrowest;
  bit latency_seen[4];
  deepest    = -1;
  shallowest = -1;
  widest     = -1;
  narrowest  = -1;
  foreach (latency_seen[l]) latency_seen[l] = 1'b0;
  for (int g = 0; g < N; g++) begin
    chosen[g] = 1'b0;
    if (!sweep_fits[g]) continue;
    if (deepest < 0 || CFG.collar[g].depth > CFG.collar[deepest].depth) deepest = g;
    if (shallowest < 0 || CFG.collar[g].depth < CFG.collar[shallowest].depth) shallowest = g;
    if (widest < 0 || CFG.collar[g].width > CFG.collar[widest].width) widest = g;
    if (narrowest < 0 || CFG.collar[g].width < CFG.collar[narrowest].width) narrowest = g;
    if (!latency_seen[CFG.collar[g].latency]) begin
      latency_seen[CFG.collar[g].latency] = 1'b1;
      chosen[g] = 1'b1;
    end
  end
  if (deepest < 0) return;
  chosen[deepest]    = 1'b1;
  chosen[shallowest] = 1'b1;
  chosen[widest]     = 1'b1;
  chosen[narrowest]  = 1'b1;
endfunction

function automatic string collar_name(int unsigned gidx);
  sno_collar_cfg_t entry;
  entry = CFG.collar[gidx];
  return $sformatf("%0d.%0d (%s %0dx%0d RL %0d mux %0d)", gidx / PER_CTRL, gidx % PER_CTRL,
                   entry.port_type.name(), entry.depth, entry.width, entry.latency, entry.mux);
endfunction

// ============================================================================
// Faults
// ============================================================================

function automatic void sweep_clear_faults();
  foreach (sb.collars[g]) sb.collars[g].mem.clear_faults();
endfunction

// A fault at a random physical cell. A coupling fault takes a second random
// cell as its aggressor.
function automatic fault_desc_t sweep_random_fault(int unsigned gidx);
  macro_geometry geo;
  fault_desc_t   desc;
  fault_kind_e   kinds[5];
  int unsigned   columns;
  kinds   = '{FAULT_SA0, FAULT_SA1, FAULT_TF_UP, FAULT_TF_DOWN, FAULT_CFID};
  geo     = sb.collars[gidx].geo;
  columns = geo.width * geo.mux;
  desc    = fault_at(kinds[$urandom_range(4)], $urandom_range(geo.rows - 1),
                     $urandom_range(columns - 1));
  desc.rising           = 1'($urandom_range(1));
  desc.value            = 1'($urandom_range(1));
  desc.aggressor_row    = $urandom_range(geo.rows - 1);
  desc.aggressor_column = (desc.column + 1 + $urandom_range(columns - 2)) % columns;
  return desc;
endfunction

function automatic void sweep_inject(int unsigned gidx);
  repeat ($urandom_range(1, 3)) sb.collars[gidx].mem.add_fault(sweep_random_fault(gidx));
endfunction

// Stuck cells that need every spare of the build: spare_rows rows with
// spare_cols + 1 failing IOs each, and spare_cols IOs failing in
// spare_rows + 1 other rows
function automatic void sweep_repair_map(int unsigned gidx);
  macro_geometry geo;
  int unsigned   rows   [$];
  int unsigned   ios    [$];
  int unsigned   pick;
  int unsigned   spare_rows;
  int unsigned   spare_cols;
  geo        = sb.collars[gidx].geo;
  spare_rows = int'(CFG.spare_rows);
  spare_cols = int'(CFG.spare_cols);

  // Distinct physical rows and IOs
  while (rows.size() < 2 * spare_rows + 1) begin
    pick = $urandom_range(geo.rows - 1);
    if (!sweep_holds(rows, pick)) rows.push_back(pick);
  end
  while (ios.size() < 2 * spare_cols + 1) begin
    pick = $urandom_range(geo.width - 1);
    if (!sweep_holds(ios, pick)) ios.push_back(pick);
  end

  // A single stuck cell when the build has no spare
  if (spare_rows + spare_cols == 0) begin
    sb.collars[gidx].mem.add_fault(sweep_cell(rows[0], ios[0], geo));
    return;
  end

  // Row faults on the first rows, IOs from spare_cols upward
  for (int r = 0; r < int'(spare_rows); r++) begin
    for (int i = 0; i <= int'(spare_cols); i++) begin
      sb.collars[gidx].mem.add_fault(sweep_cell(rows[r], ios[spare_cols+i], geo));
    end
  end

  // Column faults on the first IOs, rows from spare_rows upward
  for (int i = 0; i < int'(spare_cols); i++) begin
    for (int r = 0; r <= int'(spare_rows); r++) begin
      sb.collars[gidx].mem.add_fault(sweep_cell(rows[spare_rows+r], ios[i], geo));
    end
  end
endfunction

function automatic bit sweep_holds(int unsigned values[$], int unsigned value);
  foreach (values[i]) if (values[i] == value) return 1'b1;
  return 1'b0;
endfunction

function automatic fault_desc_t sweep_cell(int unsigned row, int unsigned io, macro_geometry geo);
  return fault_at($urandom_range(1) ? FAULT_SA1 : FAULT_SA0, row,
                  io * geo.mux + $urandom_range(geo.mux - 1));
endfunction

// ============================================================================
// Runs
// ============================================================================

// Every controller of the build is locked again after a core reset
task automatic sweep_reset();
  reset_all();
  apb_regs.lock(8'((1 << NUM_CTRL) - 1));
endtask

// A collar with faults may need a verify pass for every spare
task automatic sweep_run(string what, session_cfg sessions[$]);
  longint      start;
  longint      ops;
  longint      most;
  int unsigned collars;
  int unsigned gidx;
  start   = cycle;
  collars = 0;
  most    = 0;
  foreach (sessions[i]) begin
    ops = 0;
    for (int k = 0; k < PER_CTRL; k++) begin
      if (!sessions[i].mask[k]) continue;
      collars++;
      gidx = sb.gidx_of(sessions[i].ctrl, k);
      ops += sweep_ops(gidx, sessions[i].pairs) *
             (sb.collars[gidx].mem.fault_list.size() == 0 ? 1 :
              1 + int'(CFG.spare_rows) + int'(CFG.spare_cols)) + 2000;
      $display("INFO: sweep %s: collar %s, %0d faults", what, collar_name(gidx),
               sb.collars[gidx].mem.fault_list.size());
    end
    if (ops > most) most = ops;
  end
  run_sessions(apb_regs, sessions, most + 20000);
  foreach (sessions[i]) begin
    check_results(apb_regs, sessions[i]);
    check_fifo(apb_regs, sessions[i].ctrl);
    for (int k = 0; k < PER_CTRL; k++) begin
      if (!sessions[i].mask[k]) continue;
      if (sweep_ops(sb.gidx_of(sessions[i].ctrl, k), sessions[i].pairs) == 0) continue;
      sweep_tested[sb.gidx_of(sessions[i].ctrl, k)] = 1'b1;
      if (sessions[i].mask != (16'(1) << k)) sweep_shared[sessions[i].ctrl] = 1'b1;
    end
  end
  $display("MEASURE: sweep %s: %0d controllers, %0d collars, %0d cycles", what, sessions.size(),
           collars, cycle - start);
endtask

// ============================================================================
// Sessions
// ============================================================================

// Every controller, the bit-write-enable test and a March pair in random
// order. Each controller takes the extreme collars it holds and then random
// collars up to the operation limit. A collar with faults is counted twice,
// for its verify pass.
task automatic sweep_random_session();
  session_cfg  sessions[$];
  pair_cfg_t   pairs[$];
  int unsigned order[$];
  bit          chosen[N];
  bit   [15:0] mask;
  bit          faulty;
  longint      ops;
  int unsigned gidx;
  int          cheapest;
  sweep_clear_faults();
  pairs.push_back(sweep_pair(sweep_alg(), 1'b1));
  pairs.push_back(sweep_pair(ALG_BWE, 1'b0));
  pairs.shuffle();
  for (int g = 0; g < N; g++) begin
    sweep_cost[g] = sweep_ops(g, pairs);
    sweep_fits[g] = sweep_cost[g] <= SWEEP_OPS_LIMIT;
  end
  sweep_extremes(chosen);

  for (int c = 0; c < NUM_CTRL; c++) begin
    mask     = '0;
    ops      = 0;
    cheapest = c * PER_CTRL;
    order.delete();
    for (int k = 0; k < PER_CTRL; k++) begin
      gidx = c * PER_CTRL + k;
      if (sweep_cost[gidx] < sweep_cost[cheapest]) cheapest = gidx;
      if (chosen[gidx]) begin
        mask[k] = 1'b1;
        ops += sweep_cost[gidx];
      end else begin
        order.push_back(k);
      end
    end
    order.shuffle();
    foreach (order[i]) begin
      gidx   = c * PER_CTRL + order[i];
      faulty = $urandom_range(3) != 0;
      if (ops + sweep_cost[gidx] * (faulty ? 2 : 1) > SWEEP_OPS_LIMIT) continue;
      mask[order[i]] = 1'b1;
      ops += sweep_cost[gidx] * (faulty ? 2 : 1);
      if (faulty) sweep_inject(gidx);
    end
    for (int k = 0; k < PER_CTRL; k++) begin
      if (chosen[c*PER_CTRL+k] && $urandom_range(3) != 0) sweep_inject(c * PER_CTRL + k);
    end
    if (mask == '0) mask[cheapest%PER_CTRL] = 1'b1;

    // Two collars at least, so the controller moves from one to the next
    if ($countones(mask) == 1 && PER_CTRL > 1) begin
      cheapest = -1;
      for (int k = 0; k < PER_CTRL; k++) begin
        gidx = c * PER_CTRL + k;
        if (!mask[k] && (cheapest < 0 || sweep_cost[gidx] < sweep_cost[cheapest])) cheapest = gidx;
      end
      mask[cheapest%PER_CTRL] = 1'b1;
    end
    sessions.push_back(sweep_session(c, mask, pairs, 1'($urandom_range(1))));
  end
  sweep_run("random", sessions);
endtask

// A collar that can hold the repair map, whose two passes fit the limit
function automatic bit sweep_repair_fits(int unsigned gidx, pair_cfg_t pairs[$], bit clean);
  macro_geometry geo;
  geo = sb.collars[gidx].geo;
  if (geo.rows < 2 * CFG.spare_rows + 1 || geo.width < 2 * CFG.spare_cols + 1) return 1'b0;
  if (sweep_ops(gidx, pairs) * 2 > SWEEP_OPS_LIMIT) return 1'b0;
  if (!clean || !sb.collars[gidx].result_seen) return 1'b1;
  foreach (sb.collars[gidx].result.repair.rows[s]) begin
    if (sb.collars[gidx].result.repair.rows[s].state != SPARE_FREE) return 1'b0;
  end
  foreach (sb.collars[gidx].result.repair.cols[s]) begin
    if (sb.collars[gidx].result.repair.cols[s].state != SPARE_FREE) return 1'b0;
  end
  return 1'b1;
endfunction

// Whether every controller that has a collar for the map has a clean one
function automatic bit sweep_repair_candidates(pair_cfg_t pairs[$], bit clean);
  bit any;
  bit any_clean;
  for (int c = 0; c < NUM_CTRL; c++) begin
    any       = 1'b0;
    any_clean = 1'b0;
    for (int k = 0; k < PER_CTRL; k++) begin
      any       |= sweep_repair_fits(c * PER_CTRL + k, pairs, 1'b0);
      any_clean |= sweep_repair_fits(c * PER_CTRL + k, pairs, clean);
    end
    if (any && !any_clean) return 1'b0;
  end
  return 1'b1;
endfunction

// One collar per controller with a map that needs every spare, then the same
// collars again from the repair table
task automatic sweep_repair_session();
  session_cfg    sessions[$];
  session_cfg    again[$];
  pair_cfg_t     pairs[$];
  int unsigned   candidates[$];
  int unsigned   chosen[$];
  int unsigned   spare_rows;
  int unsigned   spare_cols;
  int unsigned   gidx;
  bit            clean;
  int unsigned   used_rows;
  int unsigned   used_cols;
  macro_geometry geo;
  collar_track   track;
  sno_repair_t   entries[N];
  logic   [31:0] data;
  spare_rows = int'(CFG.spare_rows);
  spare_cols = int'(CFG.spare_cols);
  sweep_clear_faults();
  pairs.push_back(sweep_pair(ALG_MARCH_CM, 1'b0));

  // A collar repaired earlier has fewer free spares, so the controllers take
  // collars whose entry is still empty, after a reset when one lacks them
  clean = sweep_repair_candidates(pairs, 1'b1);
  if (!clean) sweep_reset();
  for (int c = 0; c < NUM_CTRL; c++) begin
    candidates.delete();
    for (int k = 0; k < PER_CTRL; k++) begin
      if (sweep_repair_fits(c * PER_CTRL + k, pairs, clean)) candidates.push_back(k);
    end
    if (candidates.size() == 0) continue;
    candidates.shuffle();
    gidx = c * PER_CTRL + candidates[0];
    sweep_repair_map(gidx);
    chosen.push_back(gidx);
    sessions.push_back(sweep_session(c, 16'(1) << candidates[0], pairs, 1'($urandom_range(1))));
  end
  tb_check(chosen.size() != 0, "no collar of the build can hold a map that needs every spare");
  if (chosen.size() == 0) return;
  sweep_run("repair", sessions);

  // Allocation, verify pass, table entry and redundancy pins
  foreach (chosen[i]) begin
    gidx  = chosen[i];
    track = sb.collars[gidx];
    entries[gidx] = track.result.repair;
    if (spare_rows + spare_cols == 0) begin
      tb_check(track.result.bira == BIRA_UNREPAIRABLE && track.passes == 0,
               $sformatf("collar %s: BIRA %s after %0d verify passes with no spare", collar_name(gidx),
                         track.result.bira.name(), track.passes));
      continue;
    end
    used_rows = 0;
    used_cols = 0;
    for (int s = 0; s < MAX_SPARE_ROWS; s++) used_rows += track.result.repair.rows[s].state == SPARE_USED;
    for (int s = 0; s < MAX_SPARE_COLS; s++) used_cols += track.result.repair.cols[s].state == SPARE_USED;
    tb_check(track.result.verdict == VERDICT_FAIL && track.result.bira == BIRA_REPAIRABLE,
             $sformatf("collar %s: verdict %s BIRA %s on a map that every spare repairs",
                       collar_name(gidx), track.result.verdict.name(), track.result.bira.name()));
    tb_check(used_rows == spare_rows && used_cols == spare_cols,
             $sformatf("collar %s: %0d spare rows and %0d spare columns used, the map needs %0d and %0d",
                       collar_name(gidx), used_rows, used_cols, spare_rows, spare_cols));
    tb_check(track.passes >= 1, $sformatf("collar %s: no verify pass after the allocation",
                                          collar_name(gidx)));
    tb_check(track.result.repair.applied, $sformatf("collar %s: result entry without applied",
                                                    collar_name(gidx)));
    tb_check(pins_match(mem_req[gidx].red, entry_pins(track.result.repair, CFG)),
             $sformatf("collar %s: redundancy pins %h after the repair, the entry gives %h",
                       collar_name(gidx), mem_req[gidx].red, entry_pins(track.result.repair, CFG)));
    $display("MEASURE: sweep repair: collar %s, %0d rows and %0d columns, %0d verify passes",
             collar_name(gidx), used_rows, used_cols, track.passes);
  end
  if (spare_rows + spare_cols == 0) return;

  // The same faults again, covered by the spares of the table entry
  foreach (sessions[i]) begin
    again.push_back(sweep_session(sessions[i].ctrl, sessions[i].mask, sessions[i].pairs,
                                  sessions[i].scramble));
  end
  sweep_run("repaired", again);
  foreach (chosen[i]) begin
    gidx  = chosen[i];
    track = sb.collars[gidx];
    tb_check(track.result.verdict == VERDICT_PASS && track.fails.size() == 0 && track.passes == 0,
             $sformatf("collar %s: verdict %s with %0d fails and %0d verify passes on repaired cells",
                       collar_name(gidx), track.result.verdict.name(), track.fails.size(),
                       track.passes));
    for (int w = 0; w < 4; w++) begin
      apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 4 * w)), data);
      tb_check(data == repair_word(entries[gidx], 2'(w)),
               $sformatf("collar %s: REPAIR word %0d is %h after the rerun, the repair gave %h",
                         collar_name(gidx), w, data, repair_word(entries[gidx], 2'(w))));
    end
  end
endtask

// ============================================================================
// Test
// ============================================================================

task automatic test_sweep();
  bit [3:0]    latency_tested;
  bit [3:0]    latency_built;
  int unsigned depth_range[2];
  int unsigned width_range[2];
  int unsigned tested_depth[2];
  int unsigned tested_width[2];
  int unsigned tested;
  expect_bira = 1'b1;
  foreach (sweep_tested[g]) sweep_tested[g] = 1'b0;
  foreach (sweep_shared[c]) sweep_shared[c] = 1'b0;

  // Build registers
  apb_regs.read_check(hub(HUB_CONFIG),
                      {16'h0, 2'(CFG.ring_stages), 2'(CFG.spare_cols), 3'(CFG.spare_rows),
                       5'(CFG.collars_per_ctrl), 4'(CFG.num_ctrl)}, "CONFIG of the build");
  apb_regs.lock(8'((1 << NUM_CTRL) - 1));

  sweep_random_session();
  sweep_repair_session();

  // What the sessions reached
  latency_tested = '0;
  latency_built  = '0;
  depth_range    = '{MAX_DEPTH, 0};
  width_range    = '{MAX_WIDTH, 0};
  tested_depth   = '{MAX_DEPTH, 0};
  tested_width   = '{MAX_WIDTH, 0};
  tested         = 0;
  for (int g = 0; g < N; g++) begin
    latency_built[CFG.collar[g].latency] = 1'b1;
    if (sweep_fits[g]) begin
      sweep_widen(depth_range, CFG.collar[g].depth);
      sweep_widen(width_range, CFG.collar[g].width);
    end
    if (!sweep_tested[g]) continue;
    tested++;
    sweep_widen(tested_depth, CFG.collar[g].depth);
    sweep_widen(tested_width, CFG.collar[g].width);
    latency_tested[CFG.collar[g].latency] = 1'b1;
  end
  $display("MEASURE: sweep: %0d of %0d collars tested, depth %0d to %0d, width %0d to %0d, read latencies %b of %b, %0d operations a controller and session",
           tested, N, tested_depth[0], tested_depth[1], tested_width[0], tested_width[1],
           latency_tested[3:1], latency_built[3:1], SWEEP_OPS_LIMIT);
  tb_check(latency_tested == latency_built, "a read latency of the build was never tested");
  // The repair session has its own pair list and may test a collar that the
  // random session's limit left out, so the tested range must cover the
  // fitting range, not equal it.
  tb_check(tested_depth[0] <= depth_range[0] && tested_depth[1] >= depth_range[1] &&
           tested_width[0] <= width_range[0] && tested_width[1] >= width_range[1],
           $sformatf("the sessions tested depths %0d to %0d and widths %0d to %0d of %0d to %0d and %0d to %0d",
                     tested_depth[0], tested_depth[1], tested_width[0], tested_width[1],
                     depth_range[0], depth_range[1], width_range[0], width_range[1]));
  for (int c = 0; c < NUM_CTRL; c++) begin
    tb_check(PER_CTRL == 1 || sweep_shared[c],
             $sformatf("controller %0d never tested two collars in one session", c));
  end
endtask

function automatic void sweep_widen(ref int unsigned range[2], input int unsigned value);
  if (value < range[0]) range[0] = value;
  if (value > range[1]) range[1] = value;
endfunction
