// ============================================================================
// tb_fault_transparent.svh : fault detection in transparent sessions
// ============================================================================

// ==========================================================================
// Transparent plan
// ==========================================================================

transp_case  transp_plan [$];
int unsigned transp_part [$];
transp_tally transp_results;
int unsigned plan_parts;
int unsigned plan_part;
int unsigned clean_seeds [NUM_CTRL];
int unsigned session_now [NUM_CTRL];
int unsigned misr_bits;
int unsigned sig_records;
int unsigned stream_mismatches;

// Widest collar rounded up to 16 bits, at least 32
function automatic int unsigned misr_bits_of_build();
  int unsigned widest;
  widest = 32;
  for (int g = 0; g < N; g++) if (int'(CFG.collar[g].width) > widest) widest = CFG.collar[g].width;
  return (widest + 15) / 16 * 16;
endfunction

// A fault runs every built-in credited with its class. A class that none
// is credited with runs March SS, for information only.
function automatic bit transp_runs(transp_case run, transp_algo_e algo);
  bit any;
  if (run.bridge) return algo == TRANSP_MARCH_CM;
  any = 1'b0;
  for (int a = 0; a < NUM_TRANSP; a++) if (transp_credited(transp_algo_e'(a), run.fault)) any = 1'b1;
  return any ? transp_credited(algo, run.fault) : algo == TRANSP_MARCH_SS;
endfunction

function automatic longint transp_case_cycles(transp_case run);
  longint      total;
  int unsigned gidx;
  int unsigned pairs;
  gidx  = run.fault.gidx;
  pairs = 1 + clog2(CFG.collar[gidx].width);
  total = 0;
  for (int a = 0; a < NUM_TRANSP; a++) begin
    if (!transp_runs(run, transp_algo_e'(a))) continue;
    total += (run.bridge ? 2 : 1) * (SESSION_CYCLES + pairs * CFG.collar[gidx].depth *
                                     transp_cost(transp_algo_e'(a), CFG.collar[gidx].latency));
  end
  return total;
endfunction

// Faults first, then bridges, each alone on the collar with the least
// estimated work so far
function automatic void draw_transp_plan(fault_kind_e pool[$]);
  fault_placer   placers     [N];
  longint        load        [N];
  fault_kind_e   bridge_pool [$];
  fault_kind_e   kind;
  placed_fault   fault;
  transp_case    run;
  macro_geometry geo;
  int unsigned   gidx;
  int unsigned   target;
  bit            adjacent;
  bit            bridges;
  for (int g = 0; g < N; g++) begin
    geo        = new(CFG.collar[g]);
    placers[g] = new(geo, g);
    load[g]    = 0;
  end
  foreach (clean_seeds[c]) clean_seeds[c] = $urandom() | 1;
  bridge_pool = '{FAULT_BRIDGE_AND, FAULT_BRIDGE_OR};
  transp_plan.delete();

  for (int phase = 0; phase < 2; phase++) begin
    bridges = phase == 1;
    target  = bridges ? bridge_target : fault_target;
    for (int i = 0; i < int'(target); i++) begin
      gidx = 0;
      for (int g = 1; g < N; g++) if (load[g] < load[gidx]) gidx = g;
      if (bridges) kind = bridge_pool[$urandom_range(1)];
      else kind = pool[$urandom_range(pool.size() - 1)];
      adjacent = 1'($urandom_range(1));
      if (bridges) adjacent = 1'b1;
      if (is_af(kind)) adjacent = 1'b0;
      fault = placers[gidx].draw(kind, adjacent);
      run   = new(fault, bridges);
      load[gidx] += transp_case_cycles(run);
      transp_plan.push_back(run);
    end
  end
  split_transp_plan();
endfunction

// With +parts=N the plan is run by N tests, and +part=K runs part K. The
// cases of each collar are dealt out in plan order, each to the part with
// the least estimated work on that collar so far, so that the controllers
// of a part finish at about the same time.
function automatic void split_transp_plan();
  longint      load [];
  int unsigned parts;
  int unsigned gidx;
  int unsigned part;
  parts = plan_parts == 0 ? 1 : plan_parts;
  load  = new[parts * N];
  transp_part.delete();
  foreach (transp_plan[i]) begin
    gidx = transp_plan[i].fault.gidx;
    part = 0;
    for (int p = 1; p < int'(parts); p++) if (load[p*N+gidx] < load[part*N+gidx]) part = p;
    load[part*N+gidx] += transp_case_cycles(transp_plan[i]);
    transp_part.push_back(part);
  end
endfunction

function automatic bit in_part(int unsigned index);
  return transp_part[index] == plan_part - 1;
endfunction

function automatic void print_transp_plan();
  int unsigned faults  [N];
  int unsigned bridges [N];
  int unsigned digest;
  foreach (faults[g]) begin
    faults[g]  = 0;
    bridges[g] = 0;
  end
  digest = 0;
  foreach (clean_seeds[c]) digest = digest * 16777619 ^ clean_seeds[c];
  foreach (transp_plan[i]) begin
    if (transp_plan[i].bridge) bridges[transp_plan[i].fault.gidx]++;
    else faults[transp_plan[i].fault.gidx]++;
    digest = digest * 16777619 ^ transp_plan[i].signature();
  end
  $display("INFO: transparent plan of %0d runs, digest %h", transp_plan.size(), digest);
  $display("INFO:   collar  depth  width  latency  faults  bridges");
  for (int g = 0; g < N; g++) begin
    $display("INFO:   %6d %6d %6d %8d %7d %8d", g, CFG.collar[g].depth, CFG.collar[g].width,
             CFG.collar[g].latency, faults[g], bridges[g]);
  end
endfunction

// ==========================================================================
// One transparent session
// ==========================================================================

// Loads content drawn from the seed, keeps it and then places the fault
task automatic load_content(int unsigned gidx, int unsigned seed, placed_fault fault,
                            output word_t clean[]);
  macro_model  mem;
  int unsigned state;
  mem   = memories[gidx];
  state = seed;
  mem.clear_faults();
  foreach (mem.words[i]) mem.words[i] = content_word(state, mem.geo.width_mask);
  clean = mem.words;
  if (fault != null) mem.add_fault(fault.desc);
endtask

function automatic string pair_set(logic [MAX_PAIRS-1:0] failed);
  string text;
  text = "";
  for (int p = 0; p < MAX_PAIRS; p++) begin
    if (failed[p]) text = {text, text == "" ? "" : " ", $sformatf("%0d", p)};
  end
  return text;
endfunction

// Runs a pair list in a transparent session and checks the result, the
// signature records and SIG registers against the read streams of the
// macro. failed has a bit per pair that made a signature record.
task automatic transp_session(int unsigned ctrl, int unsigned local_index, transp_algo_e algo,
                              pair_list_t pairs, bit scramble, string stimulus,
                              output logic [MAX_PAIRS-1:0] failed, output bit verdict_fail,
                              output pair_stream_t streams[$]);
  int unsigned gidx;
  int unsigned depth;
  int unsigned width;
  int unsigned expected;
  int unsigned session_word;
  int unsigned pair;
  int          first;
  logic [31:0] data;
  logic [31:0] count;
  logic [31:0] fails;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] fields;
  logic [32*SIG_WORDS-1:0] predicted;
  logic [32*SIG_WORDS-1:0] seen;
  longint      start;
  bit          done;
  bit          complete;
  string       what;
  gidx     = ctrl * PER_CTRL + local_index;
  depth    = CFG.collar[gidx].depth;
  width    = CFG.collar[gidx].width;
  expected = pairs.size() * depth * transp_cost(algo, CFG.collar[gidx].latency);
  what     = $sformatf("%s on collar %0d, %s, %s, scramble %0d", transp_name(algo), gidx,
                       list_name(pairs), pairs[0].col_fast ? "column-fast" : "row-fast", scramble);
  failed   = '0;
  if (mask_now[ctrl] != local_index) begin
    regs.write(ctrl_reg(ctrl, CTRL_MASK), 32'(1) << local_index);
    mask_now[ctrl] = local_index;
  end
  session_word = (1 << SESSION_TRANSPARENT) | (scramble << SESSION_SCRAMBLE);
  if (session_now[ctrl] != session_word) begin
    regs.write(ctrl_reg(ctrl, CTRL_SESSION), session_word);
    session_now[ctrl] = session_word;
  end
  load_pairs(ctrl, pairs);
  read_log[gidx].delete();
  read_logging[gidx] = 1'b1;
  start = cycle;
  regs.write({4'h0, HUB_RUN_START}, 32'(1) << ctrl);
  sessions++;

  wait_cycles(expected);
  done = 1'b0;
  while (!done) begin
    regs.read({4'h0, HUB_RUN_STATUS}, data);
    done = data[8+ctrl] && !data[ctrl];
    if (done) break;
    if (cycle - start > 2 * expected + 20000) begin
      tb_fail($sformatf("%s: session not done, RUN_STATUS %h", what, data));
      break;
    end
    wait_cycles(16);
  end
  read_logging[gidx] = 1'b0;

  // Counters and signature records
  regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), fails);
  regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), data);
  regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), count);
  tb_check(data == 0 && count == fails && fails <= pairs.size(),
           $sformatf("%s: FIFO %0d, overflow %0d, fails %0d for %0d pairs", what, count, data,
                     fails, pairs.size()));
  first = -1;
  for (int r = 0; r < int'(count); r++) begin
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
    sig_records++;
    pair   = high[22:19];
    fields = high & ~32'h97F8_0F00;
    tb_check(low == 0 && fields == 0 && high[31] && high[28] && high[11:8] == local_index &&
             !high[26] && pair < pairs.size() && high[25:23] == pairs[pair].bg && !failed[pair] &&
             int'(pair) > first,
             $sformatf("%s: record %h %h is not the signature record of a new pair", what, high,
                       low));
    if (pair < MAX_PAIRS) failed[pair] = 1'b1;
    if (first < 0) first = pair;
  end

  // Result
  regs.read(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * local_index)), data);
  verdict_fail = data[2:0] == VERDICT_FAIL;
  tb_check(data[2:0] == (fails != 0 ? VERDICT_FAIL : VERDICT_PASS) && data[13] && data[4:3] == 0 &&
           data[8:5] == ERR_NONE && !data[9],
           $sformatf("%s: result %h after %0d signature fails", what, data, fails));

  // Read streams of the macro against the records
  split_streams(read_log[gidx], algo, pairs, depth, width, misr_bits, complete, streams);
  tb_check(complete, $sformatf("%s: %0d reads reached the macro, %0d expected", what,
                               read_log[gidx].size(),
                               2 * transp_reads(algo) * depth * pairs.size()));
  foreach (streams[p]) begin
    if (failed[p] == (streams[p].difference != '0)) continue;
    stream_mismatches++;
    tb_fail($sformatf("%s, pair %0d: %s, expected %s from the read streams (%s)", what, p,
                      failed[p] ? "signature record" : "no signature record",
                      streams[p].difference != '0 ? "a signature fail" : "no signature fail",
                      stimulus));
  end

  // SIG registers hold the first failing pair
  regs.read(ctrl_reg(ctrl, CTRL_SIG_INFO), data);
  tb_check(data[23:16] == misr_bits && data[0] == (first >= 0),
           $sformatf("%s: SIG_INFO %h", what, data));
  if (first >= 0) begin
    tb_check(data[7:4] == local_index && data[11:8] == first && data[14:12] == pairs[first].bg,
             $sformatf("%s: SIG_INFO %h, first failing pair %0d", what, data, first));
    for (int w = 0; w < SIG_WORDS; w++) begin
      regs.read(ctrl_reg(ctrl, CTRL_SIG_PRED_BASE + 12'(4 * w)), data);
      predicted[32*w+:32] = data;
      regs.read(ctrl_reg(ctrl, CTRL_SIG_SEEN_BASE + 12'(4 * w)), data);
      seen[32*w+:32] = data;
    end
    if (complete) begin
      tb_check(predicted == (32*SIG_WORDS)'(streams[first].predicted) &&
               (predicted ^ seen) == (32*SIG_WORDS)'(streams[first].difference),
               $sformatf("%s: SIG_PRED %h SIG_SEEN %h, streams give %h and %h", what, predicted,
                         seen, streams[first].predicted,
                         streams[first].predicted ^ streams[first].difference));
    end
  end
endtask

// ==========================================================================
// Runs of the plan
// ==========================================================================

// A fault-free collar must pass and keep its content
task automatic transp_clean_check(int unsigned ctrl);
  logic [MAX_PAIRS-1:0] failed;
  pair_stream_t         streams [$];
  word_t                clean   [];
  bit                   verdict_fail;
  int unsigned          changed;
  macro_model           mem;
  mem = memories[ctrl*PER_CTRL];
  load_content(ctrl * PER_CTRL, clean_seeds[ctrl], null, clean);
  transp_session(ctrl, 0, TRANSP_MARCH_SS,
                 transp_pairs(TRANSP_MARCH_SS, 1'b0, CFG.collar[ctrl*PER_CTRL].width), 1'b1,
                 "fault-free collar", failed, verdict_fail, streams);
  changed = 0;
  foreach (clean[i]) if (mem.words[i] != clean[i]) changed++;
  tb_check(failed == '0 && !verdict_fail && changed == 0,
           $sformatf("controller %0d: fault-free collar failed pairs '%s', %0d words changed",
                     ctrl, pair_set(failed), changed));
endtask

// Words that the fault does not touch must hold their content again
function automatic void check_restored(transp_case run, word_t clean[], string stimulus);
  macro_model  mem;
  int unsigned changed;
  int          first;
  mem     = memories[run.fault.gidx];
  changed = 0;
  first   = -1;
  foreach (clean[i]) begin
    if (i inside {run.fault.words} || mem.words[i] == clean[i]) continue;
    if (first < 0) first = i;
    changed++;
  end
  tb_check(changed == 0, $sformatf("%s: %0d words outside the fault changed, first word %0d",
                                   stimulus, changed, first));
endfunction

task automatic transp_case_run(int unsigned ctrl, int unsigned local_index, transp_case run);
  logic [MAX_PAIRS-1:0] failed;
  pair_stream_t         streams [$];
  word_t                clean   [];
  pair_list_t           pairs;
  transp_algo_e         algo;
  bit                   verdict_fail;
  bit                   scramble;
  string                stimulus;
  for (int a = 0; a < NUM_TRANSP; a++) begin
    if (run.bridge && a == 2) break;
    if (!run.bridge && !transp_runs(run, transp_algo_e'(a))) continue;
    algo     = run.bridge ? TRANSP_MARCH_CM : transp_algo_e'(a);
    scramble = run.bridge ? a == 0 : 1'b1;
    pairs    = transp_pairs(algo, run.col_fast[a], CFG.collar[run.fault.gidx].width);
    stimulus = $sformatf("%s, content seed %h", run.fault.describe(), run.content_seed[a]);
    load_content(run.fault.gidx, run.content_seed[a], run.fault, clean);
    transp_session(ctrl, local_index, algo, pairs, scramble, stimulus, failed, verdict_fail,
                   streams);
    run.failed_pairs[a] = pair_set(failed);
    check_restored(run, clean, stimulus);
    if (run.bridge) begin
      run.solid_hit[a] = verdict_fail && failed[0];
      run.any_hit[a]   = verdict_fail && failed != '0;
      continue;
    end
    run.tried[a] = transp_credited(algo, run.fault);
    foreach (streams[p]) begin
      if (!credit_pair(algo, run.fault, p) && run.tried[a]) continue;
      if (failed[p] && verdict_fail) run.detected[a] = 1'b1;
      if (streams[p].sensitized) run.sensitized[a] = 1'b1;
      if (streams[p].sensitized && streams[p].difference == '0) run.aliased[a] = 1'b1;
    end
  end
endtask

task automatic transp_thread(int unsigned ctrl);
  transp_clean_check(ctrl);
  foreach (transp_plan[i]) begin
    if (transp_plan[i].fault.gidx / PER_CTRL != ctrl || !in_part(i)) continue;
    transp_case_run(ctrl, transp_plan[i].fault.gidx % PER_CTRL, transp_plan[i]);
  end
endtask

// ==========================================================================
// Transparent measurement
// ==========================================================================

task automatic transparent_campaign();
  longint      start;
  int unsigned detected;
  int unsigned credited_faults;
  int unsigned info_tried;
  int unsigned info_hits;
  int unsigned bridge_tried;
  int unsigned bridge_same_word;
  int unsigned bridge_solid     [2];
  int unsigned bridge_any       [2];
  int unsigned bridge_word_hits [2];
  string       bridge_misses    [$];
  string       info_hits_list   [$];
  int unsigned info_tried_by    [string];
  int unsigned info_hits_by     [string];
  string       info_class;
  int unsigned part_faults;
  int unsigned part_bridges;
  transp_case  run;
  bit          same;

  if (plan_parts == 0 || plan_part == 0 || plan_part > plan_parts) begin
    tb_fail($sformatf("part %0d of %0d does not exist", plan_part, plan_parts));
    return;
  end
  misr_bits         = misr_bits_of_build();
  sig_records       = 0;
  stream_mismatches = 0;
  transp_results    = new();
  foreach (session_now[c]) session_now[c] = 1 << SESSION_SCRAMBLE;

  start = cycle;
  for (int c = 0; c < NUM_CTRL; c++) begin
    fork
      automatic int unsigned ctrl = c;
      transp_thread(ctrl);
    join_none
  end
  wait fork;

  // Faults in plan order
  info_tried   = 0;
  info_hits    = 0;
  part_faults  = 0;
  part_bridges = 0;
  foreach (transp_plan[i]) begin
    run = transp_plan[i];
    if (!in_part(i)) continue;
    if (run.bridge) part_bridges++;
    else part_faults++;
  end
  foreach (transp_plan[i]) begin
    run = transp_plan[i];
    if (run.bridge || !in_part(i)) continue;
    transp_results.add(run);
    if (!transp_runs(run, TRANSP_MARCH_SS) || transp_credited(TRANSP_MARCH_SS, run.fault))
      continue;
    info_class = kind_name(run.fault.desc.kind);
    if (run.fault.two_cell() && run.fault.words[0] == run.fault.words[1]) begin
      info_class = {info_class, " in one word"};
    end
    if (!info_tried_by.exists(info_class)) begin
      info_tried_by[info_class] = 0;
      info_hits_by[info_class]  = 0;
    end
    info_tried++;
    info_tried_by[info_class]++;
    if (!run.detected[TRANSP_MARCH_SS]) continue;
    info_hits++;
    info_hits_by[info_class]++;
    info_hits_list.push_back($sformatf("%s, %s, failing pairs %s", run.fault.describe(),
                                       run.col_fast[TRANSP_MARCH_SS] ? "column-fast" : "row-fast",
                                       run.failed_pairs[TRANSP_MARCH_SS]));
  end
  detected        = transp_results.total(1'b1);
  credited_faults = transp_results.total(1'b0);
  transp_results.print_table();
  foreach (transp_results.misses[i]) $display("INFO: transparent miss: %s", transp_results.misses[i]);
  for (int a = 0; a < NUM_TRANSP; a++) begin
    $display("INFO: transparent %s: %0d of %0d credited faults detected (%s)",
             transp_name(transp_algo_e'(a)), transp_results.total(1'b1, a),
             transp_results.total(1'b0, a),
             percent(transp_results.total(1'b1, a), transp_results.total(1'b0, a)));
  end
  $display("INFO: %0d misses of %0d credited faults, %0d of them aliased in the MISR",
           transp_results.misses.size(), credited_faults, transp_results.total_aliased());
  $display("INFO: faults credited to no built-in, run on March SS for information: %0d of %0d detected",
           info_hits, info_tried);
  foreach (info_tried_by[name]) begin
    $display("INFO:   %s%0d of %0d", pad(name, 24), info_hits_by[name], info_tried_by[name]);
  end
  foreach (info_hits_list[i]) $display("INFO: not credited, detected: %s", info_hits_list[i]);
  $display("INFO: part %0d of %0d of the plan, %0d faults and %0d bridges in %0d transparent sessions, %0d signature records",
           plan_part, plan_parts, transp_results.faults, part_bridges, sessions, sig_records);
  $display("INFO: %0d clk cycles from the first session to the last, %0d register accesses taking %0d cycles",
           cycle - start, apb_port.accesses, apb_port.busy_cycles);
  $display("transparent fault detection: %0d of %0d credited faults detected (%s), target 99%%",
           detected, credited_faults, percent(detected, credited_faults));
  tb_check(transp_results.faults == part_faults && part_faults != 0,
           $sformatf("%0d faults tallied, %0d planned", transp_results.faults, part_faults));
  tb_check(stream_mismatches == 0,
           $sformatf("%0d pairs whose signature verdict disagrees with the read streams",
                     stream_mismatches));
  tb_check(credited_faults != 0 && 100 * detected >= 99 * credited_faults,
           $sformatf("transparent fault detection %s is below 99%%",
                     percent(detected, credited_faults)));

  // Bridges, March C- with scrambling on (run 0) and off (run 1)
  bridge_tried     = 0;
  bridge_same_word = 0;
  bridge_solid     = '{0, 0};
  bridge_any       = '{0, 0};
  bridge_word_hits = '{0, 0};
  foreach (transp_plan[i]) begin
    run = transp_plan[i];
    if (!run.bridge || !in_part(i)) continue;
    same = run.fault.words[0] == run.fault.words[1];
    bridge_tried++;
    if (same) bridge_same_word++;
    for (int s = 0; s < 2; s++) begin
      if (run.solid_hit[s]) bridge_solid[s]++;
      if (run.any_hit[s]) bridge_any[s]++;
      if (run.any_hit[s] && same) bridge_word_hits[s]++;
      if (!run.any_hit[s]) begin
        bridge_misses.push_back($sformatf("scramble %s: %s%s", s == 0 ? "on" : "off",
                                          run.fault.describe(), same ? ", inside one word" : ""));
      end
    end
  end
  $display("INFO: %0d physical-neighbor bridges, %0d of them inside one word", bridge_tried,
           bridge_same_word);
  foreach (bridge_misses[i]) $display("INFO: transparent bridge miss, %s", bridge_misses[i]);
  for (int s = 0; s < 2; s++) begin
    $display("transparent bridge coverage, March C- solid and intra-word, scramble %s: %0d of %0d (%s), solid pair %0d, inside one word %0d",
             s == 0 ? "on" : "off", bridge_any[s], bridge_tried, percent(bridge_any[s], bridge_tried),
             bridge_solid[s], bridge_word_hits[s]);
  end
  tb_check(bridge_tried == part_bridges,
           $sformatf("%0d bridges run, %0d planned", bridge_tried, part_bridges));
endtask
