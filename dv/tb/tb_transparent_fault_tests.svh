// ============================================================================
// tb_transparent_fault_tests.svh : transparent fault classes per built-in
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

// ============================================================================
// Planted faults
// ============================================================================

// One fault on one collar. Words are given as steps of the row-fast address
// order of the session, so that their position in the order is fixed. For a
// decoder fault found and other_found fill the whole words x and y.
typedef struct {
  string       name;
  fault_kind_e kind;
  int unsigned ctrl;
  int unsigned local_index;
  int          step;
  int unsigned bit_index;
  int          other_step;
  int unsigned other_bit;
  bit          rising;
  bit          value;
  bit          found;
  bit          other_found;
  bit          fails;
} planted_t;

typedef pair_cfg_t pair_queue_t[$];
typedef planted_t planted_queue_t[$];

// Step counted from the end of the order when negative, and from the middle
// when within 1,000 of MIDDLE
localparam int MIDDLE = 1 << 20;

function automatic int unsigned step_address(macro_geometry geo, int step, bit scramble);
  int index;
  if (step > MIDDLE - 1000) index = int'(geo.depth / 2) + (step - MIDDLE);
  else if (step < 0) index = int'(geo.depth) + step;
  else index = step;
  tb_check(index >= 0 && index < int'(geo.depth), $sformatf("step %0d is outside the order", step));
  return plan_address(geo, 1'b0, scramble, int'(index));
endfunction

function automatic planted_t plant(string name, fault_kind_e kind, int unsigned ctrl,
                                   int unsigned local_index, int step, int unsigned bit_index,
                                   bit found, bit fails = 1'b1, int other_step = 0,
                                   int unsigned other_bit = 0, bit other_found = 1'b0,
                                   bit rising = 1'b0, bit value = 1'b0);
  planted_t p;
  p.name        = name;
  p.kind        = kind;
  p.ctrl        = ctrl;
  p.local_index = local_index;
  p.step        = step;
  p.bit_index   = bit_index;
  p.other_step  = other_step;
  p.other_bit   = other_bit;
  p.rising      = rising;
  p.value       = value;
  p.found       = found;
  p.other_found = other_found;
  p.fails       = fails;
  return p;
endfunction

function automatic bit two_cell_kind(fault_kind_e kind);
  return kind inside {FAULT_CFID, FAULT_CFIN, FAULT_CFST, FAULT_AF_NONE, FAULT_AF_MULTI,
                      FAULT_AF_SHARED, FAULT_AF_REMAP};
endfunction

function automatic bit decoder_kind(fault_kind_e kind);
  return kind inside {FAULT_AF_NONE, FAULT_AF_MULTI, FAULT_AF_SHARED, FAULT_AF_REMAP};
endfunction

// Content first, then the fault, because a stuck cell stores its value when
// it is placed
task automatic place_fault(planted_t p, bit scramble);
  macro_geometry geo;
  macro_model    mem;
  fault_desc_t   desc;
  int unsigned   gidx;
  int unsigned   addr;
  int unsigned   other;
  int unsigned   row;
  int unsigned   column;
  gidx  = sb.gidx_of(p.ctrl, p.local_index);
  geo   = sb.collars[gidx].geo;
  mem   = sb.collars[gidx].mem;
  addr  = step_address(geo, p.step, scramble);
  other = step_address(geo, p.other_step, scramble);
  mem.clear_faults();
  mem.randomize_contents();
  tb_check(mem.in_main(addr, p.bit_index) && mem.in_main(other, p.other_bit),
           $sformatf("%s: cell behind a spare", p.name));

  if (decoder_kind(p.kind)) begin
    tb_check(addr != other, $sformatf("%s: x and y are one word", p.name));
    mem.poke(addr, p.found ? geo.width_mask : '0);
    mem.poke(other, p.other_found ? geo.width_mask : '0);
  end else begin
    mem.set_main_bit(addr, p.bit_index, p.found);
    if (two_cell_kind(p.kind)) mem.set_main_bit(other, p.other_bit, p.other_found);
  end

  geo.locate(addr, p.bit_index, row, column);
  desc = fault_at(p.kind, row, column);
  if (two_cell_kind(p.kind)) begin
    geo.locate(other, p.other_bit, row, column);
    desc.aggressor_row    = row;
    desc.aggressor_column = column;
  end
  desc.rising = p.rising;
  desc.value  = p.value;
  mem.add_fault(desc);
  tb_check(mem.faults[0].addr == addr && mem.faults[0].bit_index == p.bit_index,
           $sformatf("%s: the cell maps to word %0d bit %0d, planted at word %0d bit %0d", p.name,
                     mem.faults[0].addr, mem.faults[0].bit_index, addr, p.bit_index));
  $display("INFO: %s on collar %0d.%0d at word %0d bit %0d, other word %0d bit %0d", p.name,
           p.ctrl, p.local_index, addr, p.bit_index, other, p.other_bit);
endtask

// ============================================================================
// Run and verdicts
// ============================================================================

// One session per controller, all with the same pair list. Every collar of a
// failing fault must fail every pair, and a passing one none.
task automatic run_planted(planted_t planted[$], pair_cfg_t pairs[$], longint max_cycles);
  session_cfg  sessions [$];
  session_cfg  session;
  collar_track track;
  bit [7:0]    ctrls;
  int unsigned failing  [NUM_CTRL];
  int unsigned gidx;
  ctrls = '0;
  foreach (planted[i]) ctrls[planted[i].ctrl] = 1'b1;
  apb_regs.lock(ctrls);
  for (int c = 0; c < int'(NUM_CTRL); c++) begin
    failing[c] = 0;
    if (!ctrls[c]) continue;
    session             = new(c);
    session.mask        = '0;
    session.pairs       = pairs;
    session.scramble    = 1'b1;
    session.transparent = 1'b1;
    sessions.push_back(session);
  end
  foreach (planted[i]) begin
    foreach (sessions[s]) begin
      if (sessions[s].ctrl == planted[i].ctrl) sessions[s].mask[planted[i].local_index] = 1'b1;
    end
    place_fault(planted[i], 1'b1);
    if (planted[i].fails) failing[planted[i].ctrl] += pairs.size();
  end
  run_sessions(apb_regs, sessions, max_cycles);

  foreach (sessions[s]) begin
    check_results(apb_regs, sessions[s]);
    check_mismatch_verdicts(sessions[s]);
  end
  foreach (planted[i]) begin
    gidx  = sb.gidx_of(planted[i].ctrl, planted[i].local_index);
    track = sb.collars[gidx];
    if (!track.result_seen || track.tp == null) begin
      tb_fail($sformatf("%s: no transparent RESULT", planted[i].name));
      continue;
    end
    tb_check(track.result.verdict == (planted[i].fails ? VERDICT_FAIL : VERDICT_PASS),
             $sformatf("%s: verdict %s, expected %s", planted[i].name,
                       track.result.verdict.name(), planted[i].fails ? "FAIL" : "PASS"));
    foreach (pairs[p]) begin
      tb_check(track.tp.mismatched[p] == planted[i].fails,
               $sformatf("%s: pair %0d signature mismatch %0d, expected %0d", planted[i].name, p,
                         track.tp.mismatched[p], planted[i].fails));
    end
    $display("INFO: %s: verdict %s", planted[i].name, track.result.verdict.name());
  end

  // Exactly one record per failing pair, then the records themselves
  foreach (sessions[s]) begin
    check_counts(sessions[s].ctrl, failing[sessions[s].ctrl], failing[sessions[s].ctrl], 0, 0,
                 $sformatf("controller %0d", sessions[s].ctrl));
    if (failing[sessions[s].ctrl] == 0) check_no_signature(sessions[s].ctrl,
                                                           $sformatf("controller %0d", sessions[s].ctrl));
    check_signature_records(apb_regs, sessions[s]);
  end
  foreach (planted[i]) sb.collars[sb.gidx_of(planted[i].ctrl, planted[i].local_index)].mem.clear_faults();
endtask

// Two solid pairs in both address orders
function automatic pair_queue_t solid_pairs(sno_alg_e alg);
  return '{make_pair(alg), make_pair(alg, BG_SOLID, 1'b1)};
endfunction

// The four decoder faults on four collars of one controller. The wired AND of
// a zero x before an all-ones y is caught by March C- in its second element
// only.
function automatic planted_queue_t decoder_faults(int unsigned ctrl, int unsigned first,
                                                 int unsigned second, int unsigned third,
                                                 int unsigned fourth);
  planted_queue_t planted;
  planted.push_back(plant("AF no cell", FAULT_AF_NONE, ctrl, first, MIDDLE, 0, 1'b1, 1'b1,
                          MIDDLE + 5, 0, 1'b0, 1'b0, 1'b1));
  planted.push_back(plant("AF two cells", FAULT_AF_MULTI, ctrl, second, MIDDLE, 0, 1'b0, 1'b1,
                          MIDDLE + 2, 0, 1'b1, 1'b0, 1'b0));
  planted.push_back(plant("AF shared cell", FAULT_AF_SHARED, ctrl, third, MIDDLE - 3, 0, 1'b0,
                          1'b1, MIDDLE + 4, 0, 1'b0, 1'b0, 1'b1));
  planted.push_back(plant("AF other cell", FAULT_AF_REMAP, ctrl, fourth, MIDDLE + 1, 0, 1'b1,
                          1'b1, MIDDLE - 6, 0, 1'b0));
  return planted;
endfunction

// Stuck-at cells and both transitions. A transition fault whose cell starts
// at the value it cannot leave fails on the second write, which only the
// following element reads.
function automatic planted_queue_t cell_faults(int unsigned ctrl, int unsigned first,
                                              int unsigned second, int unsigned third,
                                              int unsigned fourth);
  planted_queue_t planted;
  planted.push_back(plant("SA0", FAULT_SA0, ctrl, first, MIDDLE, 1, 1'b0));
  planted.push_back(plant("SA1", FAULT_SA1, ctrl, second, 3, 5, 1'b1));
  planted.push_back(plant("TF up from 1", FAULT_TF_UP, ctrl, third, -2, 3, 1'b1));
  planted.push_back(plant("TF down from 0", FAULT_TF_DOWN, ctrl, fourth, MIDDLE + 7, 6, 1'b0));
  return planted;
endfunction

// ============================================================================
// Tests: credited classes
// ============================================================================

// MATS+ on solid pairs: stuck-at and transition faults from either value
task automatic test_transparent_fault_mats();
  planted_t planted [$];
  planted = {planted, cell_faults(0, 6, 12, 15, 3)};
  planted.push_back(plant("TF up from 0", FAULT_TF_UP, 0, 2, MIDDLE, 2, 1'b0));
  planted.push_back(plant("TF down from 1", FAULT_TF_DOWN, 0, 14, 0, 4, 1'b1));
  run_planted(planted, solid_pairs(ALG_MATS_PLUS), 400000);
endtask

// March C-: cell faults, inversion and state coupling and the decoder faults
// on solid pairs, the decoder faults alone on intra-word pairs
task automatic test_transparent_fault_march_cm();
  planted_t planted [$];
  planted = {planted, cell_faults(0, 6, 12, 15, 3)};
  planted.push_back(plant("CFin falling, aggressor after the victim", FAULT_CFIN, 0, 2, MIDDLE,
                          1, 1'b0, 1'b1, MIDDLE + 3, 1, 1'b1, 1'b0));
  planted.push_back(plant("CFin rising inside the word", FAULT_CFIN, 0, 14, MIDDLE, 1, 1'b1, 1'b1,
                          MIDDLE, 2, 1'b0, 1'b1));
  planted.push_back(plant("CFst aggressor 1 forces 0, aggressor before the victim", FAULT_CFST,
                          0, 13, MIDDLE, 4, 1'b1, 1'b1, MIDDLE - 5, 4, 1'b1, 1'b1, 1'b0));
  planted = {planted, decoder_faults(0, 8, 9, 10, 7)};
  run_planted(planted, solid_pairs(ALG_MARCH_CM), 800000);

  planted.delete();
  planted = {planted, decoder_faults(2, 5, 6, 14, 11)};
  run_planted(planted, '{intra_pair(ALG_MARCH_CM, 1), intra_pair(ALG_MARCH_CM, 2, 1'b1)},
              400000);
endtask

// March SS: every class of March C- plus idempotent coupling and the read-
// and write-destructive faults on solid pairs, the decoder and read-
// destructive faults on intra-word pairs
task automatic test_transparent_fault_march_ss();
  planted_t planted [$];
  planted = {planted, cell_faults(0, 6, 12, 15, 3)};
  planted.push_back(plant("CFin falling, aggressor after the victim", FAULT_CFIN, 0, 2, MIDDLE,
                          1, 1'b0, 1'b1, MIDDLE + 3, 1, 1'b1, 1'b0));
  planted.push_back(plant("CFin rising inside the word", FAULT_CFIN, 0, 14, MIDDLE, 1, 1'b1, 1'b1,
                          MIDDLE, 2, 1'b0, 1'b1));
  planted.push_back(plant("CFst aggressor 1 forces 0, aggressor before the victim", FAULT_CFST,
                          0, 13, MIDDLE, 4, 1'b1, 1'b1, MIDDLE - 5, 4, 1'b1, 1'b1, 1'b0));

  // The victim holds 0 and the rising aggressor forces 1. In the row-fast
  // pair the ascending elements find it at 1 and only the descending ones
  // sensitize it.
  planted.push_back(plant("CFid rising forces 1, aggressor after the victim", FAULT_CFID, 0, 8,
                          MIDDLE, 2, 1'b0, 1'b1, MIDDLE + 2, 7, 1'b0, 1'b1, 1'b1));
  planted = {planted, decoder_faults(3, 14, 6, 7, 11)};
  planted.push_back(plant("RDF", FAULT_RDF, 3, 10, MIDDLE, 9, 1'b1));
  planted.push_back(plant("DRDF", FAULT_DRDF, 3, 2, 1, 4, 1'b0));
  planted.push_back(plant("WDF of the found value", FAULT_WDF, 3, 3, MIDDLE - 1, 6, 1'b1, 1'b1, 0,
                          0, 1'b0, 1'b0, 1'b1));
  planted.push_back(plant("WDF of the inverse", FAULT_WDF, 3, 12, MIDDLE + 1, 6, 1'b0, 1'b1, 0, 0,
                          1'b0, 1'b0, 1'b1));
  run_planted(planted, solid_pairs(ALG_MARCH_SS), 1500000);

  planted.delete();
  planted = {planted, decoder_faults(2, 5, 6, 14, 11)};
  planted.push_back(plant("RDF", FAULT_RDF, 2, 2, MIDDLE, 3, 1'b0));
  planted.push_back(plant("DRDF", FAULT_DRDF, 2, 12, -1, 2, 1'b1));
  run_planted(planted, '{intra_pair(ALG_MARCH_SS, 1), intra_pair(ALG_MARCH_SS, 2, 1'b1)},
              800000);
endtask

// ============================================================================
// Tests: classes not credited
// ============================================================================

// A stuck-open cell inside the order reads the latch of the read before it,
// which has the same flip in both passes, and passes. At the first and last
// word of the order the flip changes at an element boundary and it fails.
task automatic test_transparent_sof_escape();
  planted_t  planted [$];
  sno_alg_e  algs    [3];
  int unsigned ctrls [3];
  int unsigned locals[3][3];
  algs   = '{ALG_MATS_PLUS, ALG_MARCH_CM, ALG_MARCH_SS};
  ctrls  = '{0, 2, 3};
  locals = '{'{6, 12, 15}, '{5, 14, 11}, '{14, 6, 11}};
  foreach (algs[a]) begin
    planted.delete();
    planted.push_back(plant($sformatf("%s SOF inside the order", algs[a].name()), FAULT_SOF,
                            ctrls[a], locals[a][0], MIDDLE, 3, 1'b1, 1'b0));
    planted.push_back(plant($sformatf("%s SOF at the first word", algs[a].name()), FAULT_SOF,
                            ctrls[a], locals[a][1], 0, 3, 1'b0, 1'b1));
    planted.push_back(plant($sformatf("%s SOF at the last word", algs[a].name()), FAULT_SOF,
                            ctrls[a], locals[a][2], -1, 3, 1'b1, 1'b1));
    run_planted(planted, '{make_pair(algs[a])}, 600000);
  end
endtask

// Write-destructive cells that no pair may catch: MATS+ and March C- make
// transition writes only on a solid pair, and a bit outside an intra-word
// mask sees non-transition writes of its found value only. The same bit
// holding the fault's value fails.
task automatic test_transparent_wdf_escape();
  planted_t planted [$];
  planted.push_back(plant("MATS+ solid, WDF of the found value", FAULT_WDF, 0, 6, MIDDLE, 2,
                          1'b1, 1'b0, 0, 0, 1'b0, 1'b0, 1'b1));
  planted.push_back(plant("MATS+ solid, WDF of the inverse", FAULT_WDF, 0, 12, MIDDLE, 2, 1'b0,
                          1'b0, 0, 0, 1'b0, 1'b0, 1'b1));
  run_planted(planted, '{make_pair(ALG_MATS_PLUS)}, 300000);

  planted.delete();
  planted.push_back(plant("March C- solid, WDF of the found value", FAULT_WDF, 2, 5, MIDDLE, 2,
                          1'b0, 1'b0, 0, 0, 1'b0, 1'b0, 1'b0));
  planted.push_back(plant("March C- solid, WDF of the inverse", FAULT_WDF, 2, 14, MIDDLE, 2, 1'b1,
                          1'b0, 0, 0, 1'b0, 1'b0, 1'b0));
  run_planted(planted, '{make_pair(ALG_MARCH_CM)}, 300000);

  // Bit 2 is outside the mask of intra-word pattern 1
  planted.delete();
  planted.push_back(plant("March SS intra-word 1, WDF of 1 on a bit outside F holding 0",
                          FAULT_WDF, 3, 14, MIDDLE, 2, 1'b0, 1'b0, 0, 0, 1'b0, 1'b0, 1'b1));
  planted.push_back(plant("March SS intra-word 1, WDF of 1 on a bit outside F holding 1",
                          FAULT_WDF, 3, 6, MIDDLE, 2, 1'b1, 1'b1, 0, 0, 1'b0, 1'b0, 1'b1));
  run_planted(planted, '{intra_pair(ALG_MARCH_SS, 1)}, 400000);
endtask

`TB_TEST(transparent_fault_mats)
`TB_TEST(transparent_fault_march_cm)
`TB_TEST(transparent_fault_march_ss)
`TB_TEST(transparent_sof_escape)
`TB_TEST(transparent_wdf_escape)

`endif
