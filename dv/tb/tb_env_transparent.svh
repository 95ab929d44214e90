// ============================================================================
// tb_env_transparent.svh : transparent run plans, probes and checks
// ============================================================================

// ============================================================================
// Helpers
// ============================================================================

function session_cfg transparent_session(int unsigned ctrl, int unsigned locals[$],
                                                   pair_cfg_t pairs[$], bit scramble = 1'b1);
  session_cfg session;
  session             = new(ctrl);
  session.mask        = '0;
  session.pairs       = pairs;
  session.scramble    = scramble;
  session.transparent = 1'b1;
  foreach (locals[i]) session.mask[locals[i]] = 1'b1;
  return session;
endfunction

// Functional writes scatter the random content before the run
task stir_contents(session_cfg sessions[$], int unsigned cycles);
  foreach (sessions[s]) begin
    for (int k = 0; k < PER_CTRL; k++) begin
      if (sessions[s].mask[k]) client_traffic[sb.gidx_of(sessions[s].ctrl, k)] = 1'b1;
    end
  end
  wait_cycles(cycles);
endtask

// Every transparent collar of the run ended PASS with each applicable pair
// done and no signature record
task expect_clean(session_cfg sessions[$]);
  collar_track track;
  foreach (sessions[s]) begin
    for (int k = 0; k < PER_CTRL; k++) begin
      if (!sessions[s].mask[k]) continue;
      track = sb.collars[sb.gidx_of(sessions[s].ctrl, k)];
      if (track.tp == null || !track.result_seen) continue;
      tb_check(track.result.verdict == VERDICT_PASS && track.tp.records.size() == 0,
               $sformatf("collar %0d.%0d: verdict %s with %0d signature records on a fault-free memory",
                         track.ctrl, track.local_index, track.result.verdict.name(),
                         track.tp.records.size()));
      tb_check(track.ops_seen == track.ops_expected,
               $sformatf("collar %0d.%0d: %0d operations, expected %0d", track.ctrl,
                         track.local_index, track.ops_seen, track.ops_expected));
      foreach (sessions[s].pairs[p]) begin
        if (track.tp.pair_done[p]) begin
          tb_check(track.tp.pred_sig[p] == track.tp.seen_sig[p],
                   $sformatf("collar %0d.%0d pair %0d: model signatures differ on a fault-free memory",
                             track.ctrl, track.local_index, p));
        end
      end
    end
  end
endtask

task run_transparent(session_cfg sessions[$], longint max_cycles);
  stir_contents(sessions, 400);
  run_sessions(apb_regs, sessions, max_cycles);
  foreach (sessions[s]) begin
    check_results(apb_regs, sessions[s]);
    check_fifo(apb_regs, sessions[s].ctrl);
  end
  foreach (client_traffic[g]) client_traffic[g] = 1'b0;
endtask

// ============================================================================
// Cycle counts
// ============================================================================

// One pair on the 16,384-word collar at RL 2. The scoreboard holds every idle
// cycle to the spacing rule, and the idle total must be exactly the spacing
// idles of the test pass.
task measure_16k(sno_alg_e alg, string name, int unsigned factor);
  session_cfg  list[$];
  int unsigned gidx;
  int unsigned n;
  int unsigned rl;
  longint      measured;
  longint      spacing;
  gidx = sb.gidx_of(1, 0);
  n    = int'(CFG.collar[gidx].depth);
  rl   = int'(CFG.collar[gidx].latency);
  list.push_back(one_transparent(1, 0, '{make_pair(alg)}));
  run_transparent(list, 50 * n);
  expect_clean(list);
  measured = result_cycle[gidx] - grant_cycle[gidx];
  spacing  = (alg == ALG_MATS_PLUS ? 2 : 4) * (alg == ALG_MARCH_SS ? rl - 1 : rl) * n;
  $display("INFO: transparent %s %0d words RL %0d: %0d cycles = %0dn + %0d, %0d operations, %0d idle",
           name, n, rl, measured, factor, measured - factor * n, sb.collars[gidx].ops_seen,
           sb.collars[gidx].idle_cycles);
  tb_check(measured <= factor * n + 32,
           $sformatf("transparent %s took %0d cycles, over %0dn + 32", name, measured, factor));
  tb_check(sb.collars[gidx].idle_cycles == spacing,
           $sformatf("transparent %s: %0d idle cycles, the spacing rule gives %0d", name,
                     sb.collars[gidx].idle_cycles, spacing));
endtask

// ============================================================================
// Read-back at grant after the power-up load
// ============================================================================

// One transparent run over the list. Every granted collar must read back
// its table entry as the load left it, so REPAIR_HELD stays set,
// repair_ready_o never falls and no REPAIR word moves.
task held_run(session_cfg sessions[$], string what);
  logic [N-1:0] held_before;
  logic [N-1:0] held_after;
  table_words_t start_words [N];
  table_words_t end_words;
  collar_track  track;
  int unsigned  low_cycles;
  bit           watching;
  read_held(apb_regs, held_before);
  for (int g = 0; g < N; g++) read_entry(apb_regs, g, start_words[g]);
  tb_check(&held_before && vif.repair_ready === 1'b1,
           $sformatf("%s: REPAIR_HELD %h, repair_ready_o %b before the run", what, held_before,
                     vif.repair_ready));

  low_cycles = 0;
  watching   = 1'b1;
  fork
    while (watching) begin
      @(posedge vif.clk);
      if (vif.repair_ready !== 1'b1) low_cycles++;
    end
  join_none
  run_transparent(sessions, 1000000);
  expect_clean(sessions);
  watching = 1'b0;

  // Results
  foreach (sessions[s]) begin
    for (int k = 0; k < PER_CTRL; k++) begin
      if (!sessions[s].mask[k]) continue;
      track = sb.collars[sb.gidx_of(sessions[s].ctrl, k)];
      tb_check(track.result_seen && track.result.readback && track.result.held,
               $sformatf("%s: collar %0d.%0d RESULT readback %0d held %0d, the stage holds its table entry",
                         what, sessions[s].ctrl, k, track.result.readback, track.result.held));
    end
  end

  // Hub state
  read_held(apb_regs, held_after);
  tb_check(&held_after, $sformatf("%s: REPAIR_HELD %h after the run", what, held_after));
  tb_check(low_cycles == 0 && vif.repair_ready === 1'b1,
           $sformatf("%s: repair_ready_o low for %0d cycles of the run", what, low_cycles));
  for (int g = 0; g < N; g++) begin
    read_entry(apb_regs, g, end_words);
    for (int w = 0; w < 4; w++) begin
      tb_check(end_words[w] == start_words[g][w],
               $sformatf("%s: REPAIR[%0d] word %0d is %h after the run, was %h", what, g, w,
                         end_words[w], start_words[g][w]));
    end
  end
endtask

plan_op_t plan_ops [$];

function int unsigned plan_address(macro_geometry geo, bit col_fast, bit scramble,
                                             int unsigned index);
  int unsigned row;
  int unsigned position;
  if (col_fast) begin
    row      = index / geo.mux;
    position = index % geo.mux;
  end else begin
    row      = index % geo.rows;
    position = index / geo.rows;
  end
  return geo.logical_row(row, scramble) * geo.mux + position;
endfunction

function bit plan_applies(macro_geometry geo, pair_cfg_t pair);
  if (pair.main_b && geo.port_type == PORT_SP) return 1'b0;
  return flip_mask(pair.bg, 4'(pair.intra_k), WIDTH_W'(geo.width)) != '0;
endfunction

// Prediction and test passes of the applicable pairs
function void plan_collar(macro_geometry geo, session_cfg session);
  word_list_t  elements;
  plan_op_t    op;
  logic [31:0] word;
  longint      offset;
  bit          start;
  bit          found;
  bit          left;
  bit          later;
  int          first_write;
  int unsigned pass_start;
  int          latency;
  latency = int'(geo.latency);
  offset  = 0;
  plan_ops.delete();
  foreach (session.pairs[p]) begin
    if (!plan_applies(geo, session.pairs[p])) continue;
    elements = transparent_source(session.pairs[p].alg, session.user_program);
    start    = element_leaves(elements[0], 1'b0);
    for (int pass = 0; pass < 2; pass++) begin
      pass_start = plan_ops.size();
      found      = start;
      for (int e = 1; e < elements.size(); e++) begin
        word = elements[e];
        if (word[31:30] != ELEM_MARCH) begin
          later = 1'b0;
          for (int f = e + 1; f < elements.size(); f++) later |= elements[f][31:30] == ELEM_MARCH;
          if (pass == 1 && later) offset += longint'(word[23:0]) + 1;
          continue;
        end
        left        = element_leaves(word, found);
        first_write = -1;
        for (int i = int'(word[22:20]); i >= 0; i--) if (word[2*i+1]) first_write = i;
        for (int step = 0; step < int'(geo.depth); step++) begin
          for (int r = 0; r <= int'(word[26:23]); r++) begin
            for (int i = 0; i <= int'(word[22:20]); i++) begin
              if (pass == 0 && word[2*i+1]) continue;
              if (pass == 1 && r == 0 && i == first_write && latency + 1 > i) begin
                offset += latency + 1 - i;
              end
              op.offset        = offset;
              op.we            = word[2*i+1];
              op.flip          = pass == 1 ? word[2*i] ^ start : 1'b0;
              op.origin        = pass == 1 && (op.we || (r == 0 && i == 0));
              op.test          = pass == 1;
              op.pair          = p;
              op.element       = e;
              op.step          = step;
              op.down          = word[29:28] == DIR_DOWN;
              op.col_fast      = session.pairs[p].col_fast;
              op.addr          = plan_address(geo, op.col_fast, session.scramble,
                                              op.down ? geo.depth - 1 - step : step);
              op.finds         = found ^ start;
              op.leaves        = left ^ start;
              op.address_first = r == 0 && i == 0;
              op.address_last  = 1'b0;
              op.pass_first    = plan_ops.size() == pass_start;
              op.pass_last     = 1'b0;
              plan_ops.push_back(op);
              offset++;
            end
          end
          plan_ops[plan_ops.size()-1].address_last = 1'b1;
        end
        found = left;
      end
      plan_ops[plan_ops.size()-1].pass_last = 1'b1;
    end
  end
endfunction

// First operation of an address, or last of the pass for a negative element
function int plan_find(bit test, int unsigned pair, int element, int unsigned step);
  int found;
  found = -1;
  foreach (plan_ops[i]) begin
    if (plan_ops[i].test != test || plan_ops[i].pair != pair) continue;
    if (element < 0) found = i;
    else if (plan_ops[i].element == element && plan_ops[i].step == step) return i;
  end
  return found;
endfunction

// Operations scheduled up to cycle last
function int unsigned plan_issued(longint first, longint last);
  int unsigned count;
  count = 0;
  while (count < plan_ops.size() && first + plan_ops[count].offset <= last) count++;
  return count;
endfunction

bit           probe_enable;
int unsigned  probe_ctrl;
int unsigned  probe_local;
int unsigned  probe_gidx;
longint       probe_grant;
longint       probe_own_rise;
longint       probe_own_last;
int unsigned  probe_own_rises;
bit           probe_named_q;
longint       probe_result_shown;
longint       probe_result_taken;
sno_result_t  probe_result;
int unsigned  probe_fn_owned;
longint       probe_fn_first;
int unsigned  probe_pair_ops;
probe_op_t    probe_ops    [$];
probe_event_t probe_events [$];
word_t        probe_content[];

task probe_collar(int unsigned ctrl, int unsigned local_index);
  probe_ctrl         = ctrl;
  probe_local        = local_index;
  probe_gidx         = sb.gidx_of(ctrl, local_index);
  probe_grant        = -1;
  probe_own_rise     = -1;
  probe_own_last     = -1;
  probe_own_rises    = 0;
  probe_named_q      = 1'b0;
  probe_result_shown = -1;
  probe_result_taken = -1;
  probe_fn_owned     = 0;
  probe_fn_first     = -1;
  probe_pair_ops     = 0;
  probe_ops.delete();
  probe_events.delete();
  probe_enable       = 1'b1;
endtask

task probe_collar_ops();
  sno_tbus_req_t bus;
  sno_sb_down_t  down;
  sno_sb_up_t    up;
  probe_op_t     op;
  probe_event_t  event_seen;
  bit            named;
  bit            functional;
  bit            open;
  forever begin
    wait (probe_enable);
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1 && probe_enable) begin
      bus   = vif.tbus_req[probe_ctrl];
      down  = vif.sb_down[probe_ctrl];
      up    = vif.sb_up[probe_ctrl];
      named = bus.own && int'(bus.collar) == probe_local;
      open  = probe_grant >= 0 && probe_result_taken < 0;

      // Sideband
      if (down.valid && vif.sb_down_ready[probe_ctrl]) begin
        if (down.kind == SB_GRANT && int'(down.collar) == probe_local) begin
          probe_grant = vif.cycle;
          probe_content = new[sb.collars[probe_gidx].geo.depth];
          foreach (probe_content[a]) probe_content[a] = sb.collars[probe_gidx].mem.peek(a);
        end else if (open && (down.kind == SB_ABORT ||
                     (int'(down.collar) == probe_local &&
                      down.kind inside {SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR}))) begin
          event_seen.kind   = down.kind;
          event_seen.cycle  = vif.cycle;
          event_seen.reason = down.reason;
          probe_events.push_back(event_seen);
        end
      end
      if (up.valid && up.kind == SB_RESULT && int'(up.collar) == probe_local && open) begin
        if (probe_result_shown < 0) probe_result_shown = vif.cycle;
        if (vif.sb_up_ready[probe_ctrl]) begin
          probe_result_taken = vif.cycle;
          probe_result       = up.result;
        end
      end

      // Test bus
      if (named && probe_grant >= 0) begin
        if (!probe_named_q) begin
          probe_own_rises++;
          if (probe_own_rise < 0) probe_own_rise = vif.cycle;
        end
        probe_own_last = vif.cycle;
        if (bus.op.en) begin
          op.cycle  = vif.cycle;
          op.we     = bus.op.we;
          op.addr   = int'(bus.op.addr);
          op.transp = bus.op.desc.transp;
          op.origin = bus.op.desc.origin;
          op.invert = bus.op.desc.invert;
          probe_ops.push_back(op);
        end
        if (bus.pair.en) probe_pair_ops++;
      end
      probe_named_q = named;

      // Functional grants of the collar
      functional = (vif.fn_req[probe_gidx].a.req && vif.fn_rsp[probe_gidx].gnt_a) ||
                   (vif.fn_req[probe_gidx].b.req && vif.fn_rsp[probe_gidx].gnt_b);
      if (functional && named) probe_fn_owned++;
      if (functional && !named && probe_own_rise >= 0 && probe_fn_first < 0) probe_fn_first = vif.cycle;
    end
  end
endtask

// Words changed since the grant
function int unsigned probe_changed(output string first);
  int unsigned count;
  word_t       now;
  count = 0;
  first = "";
  foreach (probe_content[a]) begin
    now = sb.collars[probe_gidx].mem.peek(a);
    if (now != probe_content[a]) begin
      if (count == 0) first = $sformatf("word %0d is %h, was %h", a, now, probe_content[a]);
      count++;
    end
  end
  return count;
endfunction

function int probe_first_event(bit aborts_only);
  foreach (probe_events[i]) begin
    if (!aborts_only || probe_events[i].kind inside {SB_ABORT, SB_ABORT_COLLAR}) return i;
  end
  return -1;
endfunction

// ============================================================================
// Trace against the schedule
// ============================================================================

function string op_difference(probe_op_t seen, plan_op_t expected);
  if (seen.we != expected.we || seen.addr != expected.addr) begin
    return $sformatf("%s of %0d, expected %s of %0d", seen.we ? "write" : "read", seen.addr,
                     expected.we ? "write" : "read", expected.addr);
  end
  if (seen.invert != expected.flip) begin
    return $sformatf("%s of %0d with flip %0d, expected %0d", seen.we ? "write" : "read", seen.addr,
                     seen.invert, expected.flip);
  end
  if (expected.test && (!seen.transp || seen.origin != expected.origin)) begin
    return $sformatf("%s of %0d with transp %0d origin %0d, expected 1 and %0d",
                     seen.we ? "write" : "read", seen.addr, seen.transp, seen.origin,
                     expected.origin);
  end
  return "";
endfunction

// Trace against a stop after cut scheduled operations, with the abort
// message in cycle take
function bit fit_cut(int unsigned cut, macro_geometry geo, bit scramble, longint first,
                               longint take, output bit sweep, output longint sweep_read,
                               output string why);
  plan_op_t    next;
  probe_op_t   read;
  probe_op_t   write;
  int unsigned seen;
  int unsigned done;
  int unsigned index;
  int unsigned addr;
  int          origin_at;
  int          latency;
  longint      previous;
  longint      due;
  longint      sweep_start;
  bit          fs;
  latency    = int'(geo.latency);
  sweep      = 1'b0;
  sweep_read = -1;
  why        = "";
  if (probe_ops.size() < cut) begin
    why = $sformatf("%0d operations seen, %0d issued before the stop", probe_ops.size(), cut);
    return 1'b0;
  end

  // Prefix
  for (int i = 0; i < int'(cut); i++) begin
    why = op_difference(probe_ops[i], plan_ops[i]);
    if (why == "" && probe_ops[i].cycle != first + plan_ops[i].offset) begin
      why = $sformatf("at cycle +%0d, scheduled at +%0d", probe_ops[i].cycle - first,
                      plan_ops[i].offset);
    end
    if (why != "") begin
      why = $sformatf("operation %0d: %s", i, why);
      return 1'b0;
    end
  end
  seen = cut;
  if (cut >= plan_ops.size() || !plan_ops[cut].test || plan_ops[cut].pass_first) begin
    if (probe_ops.size() != cut) begin
      why = $sformatf("%0d operations after a stop that needs no sweep, the first %s at +%0d",
                      probe_ops.size() - cut, probe_ops[cut].we ? "write" : "read",
                      probe_ops[cut].cycle - first);
      return 1'b0;
    end
    return 1'b1;
  end

  // Rest of the interrupted address from m + 5, a write no earlier than
  // RL + 1 after its origin read. With none of it issued, m + 5 stays idle.
  next        = plan_ops[cut];
  sweep_start = take + ABORT_LAST_AFTER + 2;
  if (!next.address_first) begin
    origin_at = int'(cut) - 1;
    while (origin_at > 0 && !plan_ops[origin_at].address_first) origin_at--;
    previous = take + ABORT_LAST_AFTER;
    for (int i = cut; i < plan_ops.size(); i++) begin
      if (seen >= probe_ops.size()) begin
        why = $sformatf("trace ends inside the interrupted address %0d", next.addr);
        return 1'b0;
      end
      due = previous + 1;
      if (plan_ops[i].we && due < probe_ops[origin_at].cycle + latency + 1) begin
        due = probe_ops[origin_at].cycle + latency + 1;
      end
      why = op_difference(probe_ops[seen], plan_ops[i]);
      if (why == "" && probe_ops[seen].cycle != due) begin
        why = $sformatf("at cycle +%0d, expected +%0d", probe_ops[seen].cycle - first, due - first);
      end
      if (why != "") begin
        why = $sformatf("rest of address %0d, operation %0d: %s", next.addr, seen, why);
        return 1'b0;
      end
      previous = probe_ops[seen].cycle;
      seen++;
      if (plan_ops[i].address_last) break;
    end
    sweep_start = previous + 1;
  end

  // Restore sweep in the order of the interrupted element
  sweep = 1'b1;
  done  = next.address_first ? next.step : next.step + 1;
  for (int j = 0; j < int'(geo.depth); j++) begin
    if (seen + 1 >= probe_ops.size()) begin
      why = $sformatf("sweep ends after %0d of %0d addresses", j, geo.depth);
      return 1'b0;
    end
    index = next.down ? geo.depth - 1 - j : j;
    addr  = plan_address(geo, next.col_fast, scramble, index);
    fs    = j < int'(done) ? next.leaves : next.finds;
    read  = probe_ops[seen];
    write = probe_ops[seen+1];
    if (read.we || read.addr != addr || !read.transp || !read.origin || read.invert != fs) begin
      why = $sformatf("sweep address %0d: %s of %0d transp %0d origin %0d flip %0d, expected origin read of %0d with flip %0d",
                      j, read.we ? "write" : "read", read.addr, read.transp, read.origin,
                      read.invert, addr, fs);
    end else if (!write.we || write.addr != addr || !write.transp || !write.origin ||
                 write.invert) begin
      why = $sformatf("sweep address %0d: %s of %0d transp %0d origin %0d flip %0d, expected origin write of %0d with flip 0",
                      j, write.we ? "write" : "read", write.addr, write.transp, write.origin,
                      write.invert, addr);
    end else if (j == 0 && read.cycle != sweep_start) begin
      why = $sformatf("first sweep read at +%0d, expected +%0d", read.cycle - first,
                      sweep_start - first);
    end else if (j > 0 && read.cycle != sweep_read + longint'(j) * (latency + 2)) begin
      why = $sformatf("sweep address %0d read %0d cycles after the first, expected %0d", j,
                      read.cycle - sweep_read, j * (latency + 2));
    end else if (write.cycle != read.cycle + latency + 1) begin
      why = $sformatf("sweep address %0d written %0d cycles after its read, expected %0d", j,
                      write.cycle - read.cycle, latency + 1);
    end
    if (why != "") return 1'b0;
    if (j == 0) sweep_read = read.cycle;
    seen += 2;
  end
  if (seen != probe_ops.size()) begin
    why = $sformatf("%0d operations after the sweep", probe_ops.size() - seen);
    return 1'b0;
  end
  return 1'b1;
endfunction

// Stimulus to message, learnt from every run
longint      aim_latency [3] = '{12, 0, 3};
longint      aim_first_after_start = 40;
int unsigned stop_quiesce_timeout = 64;
int unsigned stop_pause_hold = 200;

function bit stop_by_abort(stop_kind_e kind);
  return kind inside {STOP_RUN_ABORT, STOP_WATCHDOG};
endfunction

// Test bus cycles from the stop message to the first operation it holds back
function longint stop_effect(stop_kind_e kind);
  return stop_by_abort(kind) ? ABORT_LAST_AFTER + 1 : PAUSE_HOLD_AFTER;
endfunction

function int aim_index(stop_kind_e kind);
  case (kind)
    STOP_RUN_ABORT: return 0;
    STOP_WATCHDOG:  return 1;
    default:        return 2;
  endcase
endfunction

function sno_err_e stop_reason(stop_kind_e kind);
  case (kind)
    STOP_WATCHDOG: return ERR_WATCHDOG;
    STOP_QUIESCE:  return ERR_QUIESCE_TIMEOUT;
    default:       return ERR_ABORTED;
  endcase
endfunction

function string stop_name(stop_kind_e kind);
  case (kind)
    STOP_RUN_ABORT: return "RUN_ABORT";
    STOP_WATCHDOG:  return "watchdog";
    STOP_QUIESCE:   return "quiesce timeout";
    default:        return "PAUSE then RUN_ABORT";
  endcase
endfunction

function string plan_where(int cut);
  if (cut < 0 || cut >= plan_ops.size()) return "after the last operation";
  return $sformatf("ahead of %s pass pair %0d element %0d step %0d %s of %0d",
                   plan_ops[cut].test ? "test" : "prediction", plan_ops[cut].pair,
                   plan_ops[cut].element, plan_ops[cut].step, plan_ops[cut].we ? "write" : "read",
                   plan_ops[cut].addr);
endfunction

// Origin read issued, first write not
function bit cut_in_origin_gap(int cut);
  int head;
  if (cut <= 0 || cut >= plan_ops.size() || !plan_ops[cut].test || plan_ops[cut].address_first)
    return 1'b0;
  head = cut - 1;
  while (head > 0 && !plan_ops[head].address_first) head--;
  for (int i = head; i < cut; i++) if (plan_ops[i].we) return 1'b0;
  return 1'b1;
endfunction

// A transparent result leaves the table entry as it was, applied flag too
task check_entry_kept(int unsigned gidx, logic [31:0] previous[4], string name);
  logic [31:0] after[4];
  read_repair_words(gidx, after);
  for (int w = 0; w < 4; w++) begin
    tb_check(after[w] == previous[w],
             $sformatf("%s: REPAIR word %0d is %h after the transparent run, was %h", name, w,
                       after[w], previous[w]));
  end
endtask

// Second RUN_ABORT and acknowledge change during the sweep
task disturb_sweep(int unsigned back, int unsigned margin);
  longint limit;
  int     index;
  limit = vif.cycle + 40000;
  index = probe_first_event(1'b1);
  while (index < 0 && vif.cycle < limit) begin
    @(posedge vif.clk);
    index = probe_first_event(1'b1);
  end
  if (index < 0) return;
  while (vif.cycle < probe_events[index].cycle + margin) @(posedge vif.clk);
  @(negedge vif.clk);
  client_drop_back[probe_gidx] = back;
  if (vif.quiesce_ack[probe_gidx]) client_drop_ack[probe_gidx] = 1'b1;
  apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << probe_ctrl));
endtask

// One aimed stop, checked in full. The first stop message fixes the cut: an
// abort lets the test bus run to m + 4, a PAUSE to m + 3.
task stop_run(string name, session_cfg session, int unsigned local_index,
                        stop_kind_e kind, longint target, bit disturb, int unsigned disturb_back,
                        output stop_outcome_t outcome);
  macro_geometry geo;
  logic [31:0]   data;
  logic [31:0]   previous[4];
  word_t         fn_data;
  string         why;
  string         changed;
  sno_err_e      reason;
  int unsigned   gidx;
  int unsigned   cut;
  int unsigned   changes;
  int unsigned   fn_addr;
  int unsigned   bound;
  int            first_stop;
  int            first_abort;
  int            aim;
  int            index;
  bit            paused_drop;
  bit            fn_done;
  bit            paused;
  bit            sweep;
  longint        first;
  longint        fire;
  longint        limit;
  longint        watchdog;
  longint        take;
  longint        last_issued;
  longint        sweep_read;
  longint        sweep_end;
  outcome.valid = 1'b0;
  gidx          = sb.gidx_of(session.ctrl, local_index);
  geo           = sb.collars[gidx].geo;
  aim           = aim_index(kind);
  reason        = stop_reason(kind);
  plan_collar(geo, only_collar(session, local_index));
  read_repair_words(gidx, previous);

  // Hub registers of the stop
  watchdog = 0;
  if (kind == STOP_WATCHDOG) begin
    watchdog = aim_first_after_start + target - stop_effect(kind) - aim_latency[aim];
    apb_regs.write(hub(HUB_WATCHDOG), 32'(watchdog));
  end
  if (kind == STOP_QUIESCE) apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), stop_quiesce_timeout);
  if (kind == STOP_PAUSE_ABORT || (disturb && disturb_back == 0)) begin
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), kind == STOP_PAUSE_ABORT ? 32'hFFFF : 32'd64);
  end

  // Start and wait for the first operation of the collar
  probe_collar(session.ctrl, local_index);
  start_session(apb_regs, session);
  limit = vif.cycle + 200000;
  while (probe_ops.size() == 0 && vif.cycle < limit) @(posedge vif.clk);
  if (probe_ops.size() == 0) begin
    tb_fail($sformatf("%s: collar %0d.%0d issued no operation", name, session.ctrl, local_index));
    wait_done(apb_regs, 8'(1 << session.ctrl), 400000, 100);
    apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
    probe_enable = 1'b0;
    return;
  end
  first = probe_ops[0].cycle;
  aim_first_after_start = first - start_cycle[session.ctrl];

  // Stimulus
  fire = first + target - stop_effect(kind) - aim_latency[aim];
  if (kind != STOP_WATCHDOG) begin
    if (fire <= vif.cycle) $display("INFO: %s: stimulus due at +%0d, sent late at +%0d", name,
                                fire - first, vif.cycle - first);
    while (vif.cycle < fire) @(posedge vif.clk);
    fire = vif.cycle;
    if (kind == STOP_RUN_ABORT) begin
      apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
    end else begin
      @(negedge vif.clk);
      client_drop_back[gidx] = 0;
      client_drop_ack[gidx]  = 1'b1;
    end
  end

  // A functional read of the target address waits for the release
  index   = plan_issued(0, target - 1);
  fn_addr = plan_ops[index < plan_ops.size() ? index : 0].addr;
  fn_done = 1'b0;
  fork
    begin
      client_access(gidx, 1'b0, fn_addr, '0, fn_data);
      fn_done = 1'b1;
    end
  join_none

  if (kind == STOP_PAUSE_ABORT) begin
    limit = vif.cycle + 4000;
    while (probe_first_event(1'b0) < 0 && vif.cycle < limit) @(posedge vif.clk);
    wait_cycles(stop_pause_hold);
    apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
  end
  if (disturb) disturb_sweep(disturb_back, 4 * (geo.latency + 2) + 12);
  wait_done(apb_regs, 8'(1 << session.ctrl), 400000, 50);
  limit = vif.cycle + 2000;
  while (!fn_done && vif.cycle < limit) @(posedge vif.clk);
  client_drop_ack[gidx]  = 1'b0;
  client_drop_back[gidx] = 0;
  if (kind == STOP_WATCHDOG) apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
  apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);
  probe_enable = 1'b0;

  // Stop messages
  first_stop  = probe_first_event(1'b0);
  first_abort = probe_first_event(1'b1);
  if (first_stop < 0 || first_abort < 0) begin
    tb_fail($sformatf("%s: no %s reached collar %0d.%0d before its RESULT", name, stop_name(kind),
                      session.ctrl, local_index));
    return;
  end
  outcome.stop = probe_events[first_stop].cycle - first;
  if (kind == STOP_WATCHDOG) begin
    aim_latency[aim] = probe_events[first_stop].cycle - start_cycle[session.ctrl] - watchdog;
  end else begin
    aim_latency[aim] = probe_events[first_stop].cycle - fire;
  end
  tb_check(probe_events[first_abort].kind == (kind == STOP_QUIESCE ? SB_ABORT_COLLAR : SB_ABORT) &&
           probe_events[first_abort].reason == reason,
           $sformatf("%s: first abort message %s with reason %s", name,
                     kind_name(probe_events[first_abort].kind),
                     probe_events[first_abort].reason.name()));
  for (int i = first_stop; i < first_abort; i++) begin
    if (probe_events[i].kind == SB_RESUME) begin
      tb_fail($sformatf("%s: RESUME at +%0d before the abort, which this trace check does not follow",
                        name, probe_events[i].cycle - first));
      return;
    end
  end
  paused      = probe_events[first_stop].kind == SB_PAUSE;
  take        = probe_events[first_abort].cycle;
  last_issued = paused ? probe_events[first_stop].cycle + PAUSE_HOLD_AFTER - 1 :
                         take + ABORT_LAST_AFTER;
  cut         = plan_issued(first, last_issued);
  if (!fit_cut(cut, geo, session.scramble, first, take, sweep, sweep_read, why)) begin
    tb_fail($sformatf("%s: %s at +%0d, abort at +%0d, stop %s: %s", name,
                      kind_name(probe_events[first_stop].kind), outcome.stop, take - first,
                      plan_where(cut), why));
    return;
  end
  outcome.cut        = cut;
  outcome.valid      = 1'b1;
  outcome.sweep      = sweep;
  outcome.sweep_read = sweep ? sweep_read - first : -1;

  // RESULT of the collar
  tb_check(probe_result_taken >= 0, $sformatf("%s: no RESULT of collar %0d.%0d", name,
                                              session.ctrl, local_index));
  tb_check(probe_result.verdict == VERDICT_ABORTED && probe_result.error == reason &&
           probe_result.transparent && probe_result.readback,
           $sformatf("%s: RESULT verdict %s error %s transparent %0d readback %0d, expected ABORTED with %s, transparent and readback",
                     name, probe_result.verdict.name(), probe_result.error.name(),
                     probe_result.transparent, probe_result.readback, reason.name()));
  apb_regs.read(ctrl_reg(session.ctrl, CTRL_RESULT_BASE + 12'(4 * local_index)), data);
  tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == reason && data[13] && data[14],
           $sformatf("%s: RESULT register %h", name, data));
  apb_regs.read(ctrl_reg(session.ctrl, CTRL_STATUS), data);
  tb_check(data[11:8] == reason, $sformatf("%s: session error %0d, expected %s", name, data[11:8],
                                           reason.name()));
  check_entry_kept(gidx, previous, name);

  // Content, ownership and the waiting functional read
  changes = probe_changed(changed);
  tb_check(changes == 0, $sformatf("%s: %0d words changed by the aborted run, first %s", name,
                                   changes, changed));
  tb_check(probe_own_rises == 1, $sformatf("%s: own rose %0d times", name, probe_own_rises));
  tb_check(probe_fn_owned == 0, $sformatf("%s: %0d functional grants while owned", name,
                                          probe_fn_owned));
  tb_check(probe_pair_ops == 0, $sformatf("%s: %0d paired writes", name, probe_pair_ops));
  tb_check(fn_done && probe_fn_first > probe_own_last,
           $sformatf("%s: functional read granted at cycle %0d, own last high at %0d", name,
                     probe_fn_first, probe_own_last));
  tb_check(!fn_done || (fn_data & geo.width_mask) == probe_content[fn_addr],
           $sformatf("%s: functional read of %0d after the release gave %h, the grant found %h",
                     name, fn_addr, fn_data & geo.width_mask, probe_content[fn_addr]));

  // Sweep to RESULT
  if (sweep) begin
    bound          = (geo.latency + 2) * geo.depth + 16;
    outcome.result = probe_result_shown - sweep_read;
    sweep_end      = sweep_read + (geo.latency + 2) * geo.depth;
    $display("INFO: %s: sweep of %0d words at RL %0d from +%0d, RESULT %0d cycles after its first read, bound %0d",
             name, geo.depth, geo.latency, outcome.sweep_read, outcome.result, bound);
    tb_check(outcome.result <= bound, $sformatf("%s: RESULT %0d cycles after the first sweep read, bound %0d",
                                                name, outcome.result, bound));
    if (disturb) begin
      paused_drop = 1'b0;
      index       = -1;
      for (int i = first_abort + 1; i < probe_events.size(); i++) begin
        if (probe_events[i].kind == SB_ABORT && index < 0) index = i;
        if (probe_events[i].kind == SB_PAUSE) paused_drop = 1'b1;
        tb_check(probe_events[i].cycle >= sweep_read && probe_events[i].cycle < sweep_end,
                 $sformatf("%s: %s at +%0d is outside the sweep, +%0d to +%0d", name,
                           kind_name(probe_events[i].kind), probe_events[i].cycle - first,
                           sweep_read - first, sweep_end - first));
      end
      // The hub may drop a RUN_ABORT for a controller it has already sent
      // ABORT, so the second ABORT is only required after an ABORT_COLLAR
      if (probe_events[first_abort].kind == SB_ABORT_COLLAR) begin
        tb_check(index >= 0, $sformatf("%s: no ABORT during the sweep", name));
      end else if (index < 0) begin
        $display("INFO: %s: the second RUN_ABORT sent no ABORT", name);
      end
      tb_check(paused_drop || kind inside {STOP_QUIESCE, STOP_PAUSE_ABORT},
               $sformatf("%s: no PAUSE for the acknowledge dropped during the sweep", name));
      $display("INFO: %s: %0d messages ignored during the sweep", name,
               probe_events.size() - first_abort - 1);
    end
  end else begin
    outcome.result = probe_result_shown - probe_events[first_abort].cycle;
    $display("INFO: %s: no sweep, RESULT %0d cycles after the abort message", name,
             outcome.result);
  end
  $display("INFO: %s: %s at +%0d, abort at +%0d, stop %s, %0d messages", name,
           kind_name(probe_events[first_stop].kind), outcome.stop, take - first,
           plan_where(outcome.cut), probe_events.size());
  check_results(apb_regs, session);
  check_fifo(apb_regs, session.ctrl);
endtask

// Stop at pair, element and step, retried until it lands
task stop_case(string name, session_cfg session, int unsigned local_index,
                         stop_kind_e kind, spot_e spot, int unsigned pair, int element,
                         int unsigned step, bit disturb = 1'b0, int unsigned disturb_back = 0);
  stop_outcome_t outcome;
  macro_geometry geo;
  string         label;
  string         where;
  int            index;
  bit            hit;
  geo = sb.collars[sb.gidx_of(session.ctrl, local_index)].geo;
  plan_collar(geo, only_collar(session, local_index));
  index = plan_find(spot != SPOT_PREDICT, pair, element, step);
  if (spot == SPOT_ORIGIN) begin
    while (index >= 0 && index < plan_ops.size() && !plan_ops[index].we) index++;
  end
  if (index < 0 || index >= plan_ops.size()) begin
    tb_fail($sformatf("%s: no operation at pair %0d element %0d step %0d", name, pair, element, step));
    return;
  end
  hit = 1'b0;
  for (int attempt = 0; attempt < 4 && !hit; attempt++) begin
    label = $sformatf("%s, %s run %0d", name, stop_name(kind), attempt);
    stop_run(label, session, local_index, kind, plan_ops[index].offset, disturb, disturb_back,
             outcome);
    if (!outcome.valid) return;
    case (spot)
      SPOT_PREDICT: begin
        hit = !outcome.sweep && outcome.cut > 0 && outcome.cut < plan_ops.size() &&
              !plan_ops[outcome.cut].test;
      end
      SPOT_ORIGIN: hit = outcome.sweep && cut_in_origin_gap(outcome.cut);
      default: hit = outcome.sweep && outcome.cut < plan_ops.size() && plan_ops[outcome.cut].test;
    endcase
    if (outcome.cut < plan_ops.size()) begin
      hit &= plan_ops[outcome.cut].pair == pair && plan_ops[outcome.cut].element == element;
    end
  end
  case (spot)
    SPOT_PREDICT: where = "in the prediction pass";
    SPOT_ORIGIN:  where = "between an origin read and its write";
    default:      where = "in the test pass";
  endcase
  tb_check(hit, $sformatf("%s: the %s never landed %s of element %0d", name, stop_name(kind), where,
                          element));
endtask

// ============================================================================
// Fault injection
// ============================================================================

function fault_desc_t random_fault(macro_geometry geo, fault_kind_e kind);
  fault_desc_t desc;
  int unsigned columns;
  int unsigned victim_addr;
  int unsigned victim_bit;
  int unsigned other_addr;
  int unsigned other_bit;
  columns     = geo.width * geo.mux;
  desc        = fault_at(kind, $urandom_range(geo.rows - 1), $urandom_range(columns - 1));
  desc.rising = 1'($urandom_range(1));
  desc.value  = 1'($urandom_range(1));
  case (kind)
    FAULT_CFID, FAULT_CFIN, FAULT_CFST, FAULT_BRIDGE_AND, FAULT_BRIDGE_OR: begin
      desc.aggressor_row    = desc.row;
      desc.aggressor_column = desc.column;
      if (kind inside {FAULT_BRIDGE_AND, FAULT_BRIDGE_OR} || $urandom_range(1)) begin
        if ($urandom_range(1)) begin
          desc.aggressor_column = desc.column + 1 < columns ? desc.column + 1 : desc.column - 1;
        end else begin
          desc.aggressor_row = desc.row + 1 < geo.rows ? desc.row + 1 : desc.row - 1;
        end
      end else begin
        while (desc.aggressor_row == desc.row && desc.aggressor_column == desc.column) begin
          desc.aggressor_row    = $urandom_range(geo.rows - 1);
          desc.aggressor_column = $urandom_range(columns - 1);
        end
      end
    end
    FAULT_AF_NONE, FAULT_AF_MULTI, FAULT_AF_SHARED, FAULT_AF_REMAP: begin
      geo.cell_of(desc.row, desc.column, victim_addr, victim_bit);
      other_addr = victim_addr;
      while (other_addr == victim_addr) begin
        desc.aggressor_row    = $urandom_range(geo.rows - 1);
        desc.aggressor_column = $urandom_range(columns - 1);
        geo.cell_of(desc.aggressor_row, desc.aggressor_column, other_addr, other_bit);
      end
    end
    default: ;
  endcase
  return desc;
endfunction

function int unsigned fault_bit(macro_geometry geo, fault_desc_t desc);
  int unsigned addr;
  int unsigned bit_index;
  geo.cell_of(desc.row, desc.column, addr, bit_index);
  return bit_index;
endfunction

// ============================================================================
// Signature records and registers
// ============================================================================

// Signature records, counters and SIG registers against the model
task check_signature_records(reg_layer regs, session_cfg session);
  logic [63:0]             expected [$];
  logic [63:0]             record;
  logic [31:0]             count;
  logic [31:0]             fails;
  logic [31:0]             overflow;
  logic [31:0]             pops;
  logic [31:0]             low;
  logic [31:0]             high;
  logic [31:0]             data;
  logic [31:0]             info;
  logic [32*SIG_WORDS-1:0] predicted;
  logic [32*SIG_WORDS-1:0] seen;
  collar_track             track;
  int unsigned             ctrl;
  int unsigned             stored;
  int unsigned             gidx;
  bit                      found;
  ctrl      = session.ctrl;
  found     = 1'b0;
  info      = 32'(sb.misr_w) << 16;
  predicted = '0;
  seen      = '0;
  for (int k = 0; k < PER_CTRL; k++) begin
    if (!session.mask[k]) continue;
    gidx  = sb.gidx_of(ctrl, k);
    track = sb.collars[gidx];
    if (track.tp == null) continue;
    foreach (session.pairs[p]) begin
      if (!track.tp.mismatched[p]) continue;
      record        = '0;
      record[63]    = 1'b1;
      record[60]    = 1'b1;
      record[58]    = track.geo.port_type == PORT_DP && session.pairs[p].main_b;
      record[57:55] = 3'(session.pairs[p].bg);
      record[54:51] = 4'(p);
      record[43:40] = 4'(k);
      expected.push_back(record);
      if (!found) begin
        found         = 1'b1;
        info[0]       = 1'b1;
        info[7:4]     = 4'(k);
        info[11:8]    = 4'(p);
        info[14:12]   = 3'(session.pairs[p].bg);
        predicted     = (32 * SIG_WORDS)'(track.tp.pred_sig[p]);
        seen          = (32 * SIG_WORDS)'(track.tp.seen_sig[p]);
      end
    end
  end

  // Counters
  stored = expected.size() < FIFO_DEPTH ? expected.size() : FIFO_DEPTH;
  regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), count);
  regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), fails);
  regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), overflow);
  regs.read(ctrl_reg(ctrl, CTRL_POP_COUNT), pops);
  $display("INFO: controller %0d: %0d mismatching pairs, FAIL_COUNT %0d FIFO_COUNT %0d OVERFLOW_COUNT %0d",
           ctrl, expected.size(), fails, count, overflow);
  tb_check(fails == expected.size() && count == stored && overflow == expected.size() - stored &&
           pops == 0,
           $sformatf("controller %0d: FAIL_COUNT %0d FIFO_COUNT %0d OVERFLOW_COUNT %0d POP_COUNT %0d, the model gives %0d mismatching pairs",
                     ctrl, fails, count, overflow, pops, expected.size()));
  tb_check(count + pops + overflow == fails,
           $sformatf("controller %0d: FIFO %0d + pops %0d + overflow %0d != fails %0d", ctrl, count,
                     pops, overflow, fails));

  // Records in order, then the signature registers
  for (int i = 0; i < int'(stored); i++) begin
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
    if ({high, low} !== expected[i]) begin
      tb_fail($sformatf("controller %0d signature record %0d is %h %h, expected %h %h", ctrl, i,
                        high, low, expected[i][63:32], expected[i][31:0]));
    end
  end
  regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), count);
  regs.read(ctrl_reg(ctrl, CTRL_POP_COUNT), pops);
  regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), overflow);
  tb_check(count == 0 && pops == stored && count + pops + overflow == fails,
           $sformatf("controller %0d after the pops: FIFO_COUNT %0d POP_COUNT %0d OVERFLOW_COUNT %0d FAIL_COUNT %0d",
                     ctrl, count, pops, overflow, fails));
  regs.read(ctrl_reg(ctrl, CTRL_SIG_INFO), data);
  tb_check(data == info, $sformatf("controller %0d SIG_INFO %h, expected %h", ctrl, data, info));
  for (int w = 0; w < SIG_WORDS; w++) begin
    regs.read(ctrl_reg(ctrl, CTRL_SIG_PRED_BASE + 12'(4 * w)), data);
    tb_check(data == predicted[32*w+:32],
             $sformatf("controller %0d SIG_PRED[%0d] %h, expected %h", ctrl, w, data,
                       predicted[32*w+:32]));
    regs.read(ctrl_reg(ctrl, CTRL_SIG_SEEN_BASE + 12'(4 * w)), data);
    tb_check(data == seen[32*w+:32],
             $sformatf("controller %0d SIG_SEEN[%0d] %h, expected %h", ctrl, w, data,
                       seen[32*w+:32]));
  end
endtask

// Verdicts against the model
task check_mismatch_verdicts(session_cfg session);
  collar_track track;
  bit          failing;
  for (int k = 0; k < PER_CTRL; k++) begin
    if (!session.mask[k]) continue;
    track = sb.collars[sb.gidx_of(session.ctrl, k)];
    if (!track.result_seen || track.tp == null) begin
      tb_fail($sformatf("collar %0d.%0d: no transparent RESULT", session.ctrl, k));
      continue;
    end
    failing = 1'b0;
    foreach (session.pairs[p]) failing |= track.tp.mismatched[p];
    tb_check(track.result.verdict == (failing ? VERDICT_FAIL : VERDICT_PASS),
             $sformatf("collar %0d.%0d: verdict %s, the model %s a signature mismatch", session.ctrl,
                       k, track.result.verdict.name(), failing ? "has" : "has no"));
  end
endtask

// Stop aimed at the first operation of the second pair
task pair_boundary(session_cfg session, stop_kind_e kind, int second);
  stop_outcome_t outcome;
  string         name;
  bit            between;
  between = 1'b0;
  for (int attempt = 0; attempt < 4 && !between; attempt++) begin
    name = $sformatf("collar 0.6 between the pairs, %s run %0d", stop_name(kind), attempt);
    stop_run(name, session, 6, kind, plan_ops[second].offset, 1'b0, 0, outcome);
    if (!outcome.valid) return;
    tb_check(outcome.sweep == (outcome.cut < second),
             $sformatf("%s: sweep %0d with the stop %s", name, outcome.sweep,
                       plan_where(outcome.cut)));
    between = !outcome.sweep && outcome.cut == second;
  end
  tb_check(between, $sformatf("no %s landed between the pairs", stop_name(kind)));
endtask


task pulse_ack(int unsigned gidx);
  @(negedge vif.clk);
  vif.ack_force[gidx]       = 1'b1;
  vif.ack_force_value[gidx] = 1'b1;
  vif.ack_force_count++;
  @(negedge vif.clk);
  vif.ack_force_value[gidx] = 1'b0;
  vif.ack_force_count++;
endtask

// A functional read in flight when own rises holds own_gnt back
task late_read(int unsigned gidx, longint delay);
  word_t data;
  wait_cycles(int'(delay));
  client_access(gidx, 1'b0, 0, '0, data);
endtask

function longint gnt_message(stop_kind_e kind);
  return kind == STOP_QUIESCE ? trace_abort_collar : trace_abort;
endfunction

// Update stage of a collar upset in its applied bit, or released
task upset_stage(int unsigned gidx, bit upset);
  logic [31:0] words[4];
  sno_repair_t entry;
  if (upset) begin
    read_repair_words(gidx, words);
    entry                   = entry_from_words(words);
    vif.update_flip_value[gidx] = entry[CHAIN_W-1:0] ^ (CHAIN_W'(1) << (CHAIN_W - 1));
  end
  vif.update_flip[gidx] = upset;
  vif.update_flip_count++;
  wait_cycles(2);
endtask

// One transparent run with its abort stimulus delay cycles after the
// reference, checked against the read-back rule whatever cycle it hit
task gnt_trial(string name, session_cfg session, int unsigned local_index,
                         stop_kind_e kind, longint delay, bit upset, output gnt_trial_t trial);
  logic [31:0]  previous[4];
  logic [31:0]  data;
  logic [N-1:0] held_before;
  logic [N-1:0] held_after;
  sno_result_t  result;
  sno_err_e     reason;
  int unsigned  gidx;
  int unsigned  starts_before;
  longint       reference;
  longint       stimulus;
  longint       limit;
  longint       message;
  bit           readback;
  bit           held;
  trial.valid = 1'b0;
  gidx        = sb.gidx_of(session.ctrl, local_index);
  reason      = stop_reason(kind);
  read_repair_words(gidx, previous);
  read_held(apb_regs, held_before);
  if (kind == STOP_WATCHDOG) apb_regs.write(hub(HUB_WATCHDOG), 32'(delay));
  if (kind == STOP_QUIESCE) apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), GNT_QUIESCE_TIMEOUT);

  // Start, reference and stimulus
  starts_before = starts[session.ctrl];
  trace_collar(session.ctrl, local_index);
  start_session(apb_regs, session);
  limit = vif.cycle + 20000;
  if (kind == STOP_WATCHDOG) begin
    while (starts[session.ctrl] == starts_before && vif.cycle < limit) @(posedge vif.clk);
  end else begin
    while (vif.quiesce_req[gidx] !== 1'b1 && vif.cycle < limit) @(posedge vif.clk);
  end
  reference = kind == STOP_WATCHDOG ? start_cycle[session.ctrl] : vif.cycle;
  stimulus  = reference + delay;
  if (kind == STOP_QUIESCE) begin
    fork
      pulse_ack(gidx);
      late_read(gidx, delay);
    join_none
  end else if (kind == STOP_RUN_ABORT) begin
    if (stimulus < vif.cycle) $display("INFO: %s: stimulus due at +%0d, sent at +%0d", name, delay,
                                   vif.cycle - reference);
    while (vif.cycle < stimulus) @(posedge vif.clk);
    stimulus = vif.cycle;
    apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
  end
  wait_done(apb_regs, 8'(1 << session.ctrl), 100000, 50);
  wait_cycles(8);
  if (vif.ack_force[gidx]) begin
    vif.ack_force[gidx] = 1'b0;
    vif.ack_force_count++;
  end
  trace_enable = 1'b0;
  apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
  apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);
  $display("INFO: %s: %s", name, trace_string());

  message = gnt_message(kind);
  if (trace_grant < 0 || message < 0 || !sb.collars[gidx].result_seen) begin
    tb_fail($sformatf("%s: GRANT at %0d, %s at %0d, RESULT %0sseen", name, trace_grant,
                      stop_name(kind), message, sb.collars[gidx].result_seen ? "" : "not "));
    return;
  end
  trial.valid   = 1'b1;
  trial.grant   = trace_grant - reference;
  trial.own_gnt = trace_own_gnt < 0 ? -1 : trace_own_gnt - reference;
  trial.message = message - reference;
  trial.latency = message - stimulus;

  // readback set unless own_gnt first rose after m + 1, held from the stage
  result   = sb.collars[gidx].result;
  readback = trace_own_gnt >= 0 && trace_own_gnt <= message + 1;
  held     = readback && !upset;
  tb_check(result.verdict == VERDICT_ABORTED && result.error == reason && result.transparent &&
           result.readback == readback && result.held == held,
           $sformatf("%s: own_gnt at m %s %0d: RESULT verdict %s error %s transparent %0d readback %0d held %0d, expected ABORTED, %s, transparent, readback %0d, held %0d",
                     name, trace_own_gnt - message < 0 ? "-" : "+",
                     trace_own_gnt - message < 0 ? message - trace_own_gnt : trace_own_gnt - message,
                     result.verdict.name(), result.error.name(), result.transparent,
                     result.readback, result.held, reason.name(), readback, held));
  read_result(apb_regs, gidx, data);
  tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == reason && data[12] == held && data[13] &&
           data[14] == readback,
           $sformatf("%s: RESULT register %h, expected readback %0d and held %0d", name, data,
                     readback, held));
  check_entry_kept(gidx, previous, name);
  tb_check(trace_writes == 0, $sformatf("%s: %0d repair writes", name, trace_writes));

  // REPAIR_HELD and repair_ready_o follow only a result with readback
  read_held(apb_regs, held_after);
  tb_check(held_after[gidx] == (readback ? held : held_before[gidx]),
           $sformatf("%s: REPAIR_HELD bit %0d is %0d, was %0d, RESULT readback %0d held %0d", name,
                     gidx, held_after[gidx], held_before[gidx], readback, held));
  tb_check(vif.repair_ready === (&held_after),
           $sformatf("%s: repair_ready_o %b with REPAIR_HELD %h", name, vif.repair_ready, held_after));
  check_fifo(apb_regs, session.ctrl);
endtask

function string gnt_relation(gnt_trial_t trial);
  if (trial.own_gnt < 0) return "no own_gnt";
  return $sformatf("own_gnt first at m %s %0d", trial.own_gnt < trial.message ? "-" : "+",
                   trial.own_gnt < trial.message ? trial.message - trial.own_gnt :
                                                   trial.own_gnt - trial.message);
endfunction

// Run with the stimulus one cycle off the boundary, where own_gnt must come
// at the given distance from the message
task gnt_neighbour(string what, session_cfg session, int unsigned local_index,
                             stop_kind_e kind, longint delay, bit upset, longint distance);
  gnt_trial_t trial;
  gnt_trial($sformatf("%s, delay %0d", what, delay), session, local_index, kind, delay, upset,
            trial);
  if (!trial.valid) return;
  tb_check(trial.own_gnt == trial.message + distance,
           $sformatf("%s, delay %0d: %s, expected m + %0d", what, delay, gnt_relation(trial),
                     distance));
endtask

// Aims the abort message at the cycle before own_gnt and asserts that a run
// hit it exactly. RUN_ABORT and the watchdog move the message, from a
// measuring run with the stimulus long after the grant, and then check one
// cycle either side. The quiesce timeout cannot move, so a functional read
// in flight holds own_gnt back instead, swept over its issue cycle.
task gnt_boundary(string what, session_cfg session, int unsigned local_index,
                            stop_kind_e kind, bit upset, longint measure_delay);
  gnt_trial_t  trial;
  longint      delay;
  longint      own_gnt;
  longint      latency;
  bit          hit;
  int unsigned gidx;
  gidx = sb.gidx_of(session.ctrl, local_index);
  if (upset) upset_stage(gidx, 1'b1);
  hit = 1'b0;

  if (kind == STOP_QUIESCE) begin
    delay = 0;
    while (delay < 12 && !hit) begin
      gnt_trial($sformatf("%s, read %0d cycles after the request", what, delay), session,
                local_index, kind, delay, upset, trial);
      if (!trial.valid) break;
      hit = trial.own_gnt == trial.message + 1;
      $display("MEASURE: %s, read at +%0d: ABORT_COLLAR at +%0d, %s", what, delay,
               trial.message, gnt_relation(trial));
      if (!hit) delay++;
    end
    if (hit) gnt_neighbour(what, session, local_index, kind, delay + 1, upset, 2);
  end else begin
    gnt_trial({what, ", measuring run"}, session, local_index, kind, measure_delay, upset, trial);
    own_gnt = trial.own_gnt;
    latency = kind == STOP_WATCHDOG ? trial.message - measure_delay : trial.latency;
    if (!trial.valid || own_gnt < 0) begin
      tb_fail($sformatf("%s: the measuring run saw no own_gnt", what));
    end else begin
      $display("INFO: %s: GRANT +%0d own_gnt +%0d, %s message %0d cycles after its stimulus",
               what, trial.grant, own_gnt, stop_name(kind), latency);
    end
    for (int attempt = 0; attempt < 4 && trial.valid && own_gnt >= 0 && !hit; attempt++) begin
      delay = own_gnt - 1 - latency;
      if (delay < 0) begin
        tb_fail($sformatf("%s: the %s needs its stimulus %0d cycles before the reference", what,
                          stop_name(kind), -delay));
        break;
      end
      gnt_trial($sformatf("%s, run %0d", what, attempt), session, local_index, kind, delay, upset,
                trial);
      if (!trial.valid) break;
      hit = trial.own_gnt == trial.message + 1;
      $display("MEASURE: %s, run %0d: %s message at +%0d, GRANT at +%0d, %s", what, attempt,
               stop_name(kind), trial.message, trial.grant, gnt_relation(trial));
      if (trial.own_gnt >= 0) own_gnt = trial.own_gnt;
      latency = kind == STOP_WATCHDOG ? trial.message - delay : trial.latency;
    end
    if (hit) begin
      gnt_neighbour(what, session, local_index, kind, delay - 1, upset, 2);
      gnt_neighbour(what, session, local_index, kind, delay + 1, upset, 0);
    end
  end
  tb_check(hit, $sformatf("%s: no %s message landed in the cycle before own_gnt", what,
                          stop_name(kind)));
  if (upset) upset_stage(gidx, 1'b0);
endtask

// A run that is not transparent writes the released stage again, so
// REPAIR_HELD and repair_ready_o come back
task restore_held(session_cfg session, int unsigned local_index);
  run_and_check(apb_regs, one_collar(session.ctrl, local_index, '{make_pair(ALG_MATS_PLUS)}),
                400000);
  expect_all_held("after the stage was written again");
endtask

task gnt_test(string where, session_cfg session, int unsigned local_index,
                        stop_kind_e kind, longint measure_delay);
  apb_regs.lock(8'(1 << session.ctrl));
  expect_all_held({where, ", before the runs"});
  gnt_boundary({where, ", stage holding its entry"}, session, local_index, kind, 1'b0,
               measure_delay);
  expect_all_held({where, ", after the runs with the stage holding its entry"});
  gnt_boundary({where, ", stage upset"}, session, local_index, kind, 1'b1, measure_delay);
  tb_check(vif.repair_ready === 1'b0,
           $sformatf("%s: repair_ready_o high after read-backs of an upset stage", where));
  restore_held(session, local_index);
endtask

function session_cfg pause_cut_session(int unsigned ctrl, int unsigned local_index,
                                                 sno_dir_e dir);
  session_cfg session;
  session              = one_transparent(ctrl, local_index, '{make_pair(ALG_USER)});
  session.user_program = '{march_word(DIR_EITHER, '{OP_W0}), march_word(DIR_UP, '{OP_R0, OP_W1}),
                           pause_word(PAUSE_CUT_LENGTH), march_word(dir, '{OP_R1, OP_W0}),
                           march_word(DIR_EITHER, '{OP_R0})};
  return session;
endfunction

// Test bus from the cut on: idle in m + 5, then one origin read with flip fs
// and one origin-relative write with flip 0 per address, RL + 2 cycles each
// from m + 6, in the order of the given direction
function string pause_sweep_error(macro_geometry geo, bit scramble, int unsigned cut,
                                            longint message, bit down, bit fs);
  probe_op_t   read;
  probe_op_t   write;
  longint      due;
  int unsigned addr;
  int unsigned seen;
  if (probe_ops.size() != cut + 2 * geo.depth) begin
    return $sformatf("%0d operations after the cut, a sweep of %0d words has %0d",
                     probe_ops.size() - cut, geo.depth, 2 * geo.depth);
  end
  seen = cut;
  for (int j = 0; j < int'(geo.depth); j++) begin
    addr  = plan_address(geo, 1'b0, scramble, down ? geo.depth - 1 - j : j);
    due   = message + ABORT_LAST_AFTER + 2 + longint'(j) * (geo.latency + 2);
    read  = probe_ops[seen];
    write = probe_ops[seen+1];
    if (read.we || read.addr != addr || !read.transp || !read.origin || read.invert != fs ||
        read.cycle != due) begin
      return $sformatf("sweep step %0d: %s of %0d at m + %0d, transp %0d origin %0d flip %0d, expected the origin read of %0d at m + %0d with flip %0d",
                       j, read.we ? "write" : "read", read.addr, read.cycle - message, read.transp,
                       read.origin, read.invert, addr, due - message, fs);
    end
    if (!write.we || write.addr != addr || !write.transp || !write.origin || write.invert ||
        write.cycle != due + geo.latency + 1) begin
      return $sformatf("sweep step %0d: %s of %0d at m + %0d, transp %0d origin %0d flip %0d, expected the origin write of %0d at m + %0d with flip 0",
                       j, write.we ? "write" : "read", write.addr, write.cycle - message,
                       write.transp, write.origin, write.invert, addr,
                       due + geo.latency + 1 - message);
    end
    seen += 2;
  end
  return "";
endfunction

// One RUN_ABORT aimed so that cycle m + 5 is target cycles after the first
// operation of the grant. The stop falls in the pause while one of its
// cycles is still due in m + 5, and the sweep then runs up. Returns whether
// the message landed as aimed.
task pause_cut_trial(string name, session_cfg session, int unsigned local_index,
                               int unsigned after, longint target, output bit landed);
  macro_geometry geo;
  logic [31:0]   previous[4];
  string         why;
  string         changed;
  int unsigned   gidx;
  int unsigned   cut;
  int unsigned   changes;
  int            index;
  bit            in_pause;
  bit            down;
  bit            fs;
  longint        first;
  longint        fire;
  longint        limit;
  longint        message;
  landed = 1'b0;
  gidx   = sb.gidx_of(session.ctrl, local_index);
  geo    = sb.collars[gidx].geo;
  read_repair_words(gidx, previous);

  probe_collar(session.ctrl, local_index);
  start_session(apb_regs, session);
  limit = vif.cycle + 200000;
  while (probe_ops.size() == 0 && vif.cycle < limit) @(posedge vif.clk);
  if (probe_ops.size() == 0) begin
    tb_fail($sformatf("%s: no operation", name));
    wait_done(apb_regs, 8'(1 << session.ctrl), 400000, 100);
    probe_enable = 1'b0;
    return;
  end
  first = probe_ops[0].cycle;
  fire  = first + target - stop_effect(STOP_RUN_ABORT) - aim_latency[0];
  while (vif.cycle < fire) @(posedge vif.clk);
  fire = vif.cycle;
  apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
  wait_done(apb_regs, 8'(1 << session.ctrl), 400000, 50);
  probe_enable = 1'b0;

  index = probe_first_event(1'b1);
  if (index < 0 || probe_result_taken < 0) begin
    tb_fail($sformatf("%s: ABORT %0sseen, RESULT %0sseen", name, index < 0 ? "not " : "",
                      probe_result_taken < 0 ? "not " : ""));
    return;
  end
  message          = probe_events[index].cycle;
  aim_latency[0]   = message - fire;
  landed           = message + ABORT_LAST_AFTER + 1 == first + target;
  cut              = plan_issued(first, message + ABORT_LAST_AFTER);
  $display("INFO: %s: ABORT at +%0d, m + 5 at +%0d, aimed +%0d, stop %s", name, message - first,
           message + ABORT_LAST_AFTER + 1 - first, target, plan_where(cut));
  if (!landed) return;

  // Only a stop ahead of element 3 is the case under test
  tb_check(cut == after, $sformatf("%s: cut %s, expected ahead of the first operation after the pause",
                                   name, plan_where(cut)));
  if (cut != after) return;
  in_pause = first + plan_ops[after].offset > message + ABORT_LAST_AFTER + 1;
  down     = !in_pause && plan_ops[after].down;
  fs       = plan_ops[after].finds;
  for (int i = 0; i < int'(cut); i++) begin
    why = op_difference(probe_ops[i], plan_ops[i]);
    if (why == "" && probe_ops[i].cycle != first + plan_ops[i].offset) begin
      why = $sformatf("at +%0d, scheduled at +%0d", probe_ops[i].cycle - first, plan_ops[i].offset);
    end
    if (why != "") begin
      tb_fail($sformatf("%s: operation %0d: %s", name, i, why));
      return;
    end
  end
  why = pause_sweep_error(geo, session.scramble, cut, message, down, fs);
  tb_check(why == "", $sformatf("%s: stop in the %s, sweep %s with flip %0d: %s", name,
                                in_pause ? "pause" : "element after it", down ? "down" : "up", fs,
                                why));
  $display("MEASURE: %s: stop in the %s, sweep %s with flip %0d, first sweep read at m + 6", name,
           in_pause ? "pause" : "element after it", down ? "down" : "up", fs);

  // RESULT, content and table entry
  tb_check(probe_result.verdict == VERDICT_ABORTED && probe_result.error == ERR_ABORTED &&
           probe_result.transparent && probe_result.readback,
           $sformatf("%s: RESULT verdict %s error %s transparent %0d readback %0d", name,
                     probe_result.verdict.name(), probe_result.error.name(),
                     probe_result.transparent, probe_result.readback));
  changes = probe_changed(changed);
  tb_check(changes == 0, $sformatf("%s: %0d words changed by the aborted run, first %s", name,
                                   changes, changed));
  check_entry_kept(gidx, previous, name);
  check_results(apb_regs, session);
  check_fifo(apb_regs, session.ctrl);
endtask

// Aborts with m + 5 on the first and last cycle of the pause and on the
// first operation after it, each retried until it lands exactly
task pause_cut_test(string what, session_cfg session, int unsigned local_index);
  macro_geometry geo;
  longint        targets[3];
  string         labels[3];
  string         name;
  int            after;
  bit            landed;
  apb_regs.lock(8'(1 << session.ctrl));
  geo = sb.collars[sb.gidx_of(session.ctrl, local_index)].geo;
  plan_collar(geo, only_collar(session, local_index));
  after = plan_find(1'b1, 0, 3, 0);
  if (after <= 0 || plan_ops[after].offset - plan_ops[after-1].offset != PAUSE_CUT_LENGTH + 1) begin
    tb_fail($sformatf("%s: the plan has no pause of %0d cycles ahead of element 3", what,
                      PAUSE_CUT_LENGTH));
    return;
  end
  targets = '{plan_ops[after-1].offset + 1, plan_ops[after].offset - 1, plan_ops[after].offset};
  labels  = '{"first pause cycle", "last pause cycle", "first operation after the pause"};
  foreach (targets[k]) begin
    landed = 1'b0;
    for (int attempt = 0; attempt < 4 && !landed; attempt++) begin
      name = $sformatf("%s, m + 5 on the %s, run %0d", what, labels[k], attempt);
      pause_cut_trial(name, session, local_index, after, targets[k], landed);
    end
    tb_check(landed, $sformatf("%s: no RUN_ABORT put m + 5 on the %s", what, labels[k]));
  end
endtask

// ============================================================================
// Helpers
// ============================================================================

// Stuck-at cell at one bit of a macro word. The fault model stores the stuck
// value in the cell, so the word the grant finds already holds it.
function fault_desc_t stuck_cell(macro_geometry geo, int unsigned addr,
                                           int unsigned bit_index, bit value);
  fault_desc_t desc;
  int unsigned row;
  int unsigned column;
  int unsigned back_addr;
  int unsigned back_bit;
  geo.locate(addr, bit_index, row, column);
  geo.cell_of(row, column, back_addr, back_bit);
  tb_check(back_addr == addr && back_bit == bit_index,
           $sformatf("cell of word %0d bit %0d maps back to word %0d bit %0d", addr, bit_index,
                     back_addr, back_bit));
  desc       = fault_at(value ? FAULT_SA1 : FAULT_SA0, row, column);
  desc.value = value;
  return desc;
endfunction

// FAIL_COUNT, FIFO_COUNT, OVERFLOW_COUNT and POP_COUNT against fixed values
task check_counts(int unsigned ctrl, int unsigned fails, int unsigned fifo,
                            int unsigned overflow, int unsigned pops, string name);
  logic [31:0] seen[4];
  apb_regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), seen[0]);
  apb_regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), seen[1]);
  apb_regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), seen[2]);
  apb_regs.read(ctrl_reg(ctrl, CTRL_POP_COUNT), seen[3]);
  tb_check(seen[0] == fails && seen[1] == fifo && seen[2] == overflow && seen[3] == pops,
           $sformatf("%s: FAIL_COUNT %0d FIFO_COUNT %0d OVERFLOW_COUNT %0d POP_COUNT %0d, expected %0d %0d %0d %0d",
                     name, seen[0], seen[1], seen[2], seen[3], fails, fifo, overflow, pops));
  tb_check(seen[1] + seen[2] + seen[3] == seen[0],
           $sformatf("%s: FIFO %0d + overflow %0d + pops %0d != fails %0d", name, seen[1], seen[2],
                     seen[3], seen[0]));
endtask

// SIG_INFO and both signatures of a controller without a mismatching pair
task check_no_signature(int unsigned ctrl, string name);
  apb_regs.read_check(ctrl_reg(ctrl, CTRL_SIG_INFO), 32'(sb.misr_w) << 16,
                      $sformatf("%s: SIG_INFO", name));
  for (int w = 0; w < int'(SIG_WORDS); w++) begin
    apb_regs.read_check(ctrl_reg(ctrl, CTRL_SIG_PRED_BASE + 12'(4 * w)), 32'h0,
                        $sformatf("%s: SIG_PRED[%0d]", name, w));
    apb_regs.read_check(ctrl_reg(ctrl, CTRL_SIG_SEEN_BASE + 12'(4 * w)), 32'h0,
                        $sformatf("%s: SIG_SEEN[%0d]", name, w));
  end
endtask

// RESULT register of a transparent collar aborted after its read-back
task check_aborted_word(int unsigned ctrl, int unsigned local_index, sno_err_e reason,
                                  bit held, string name);
  logic [31:0] data;
  logic [14:0] expected;
  expected        = '0;
  expected[2:0]   = VERDICT_ABORTED;
  expected[8:5]   = reason;
  expected[12]    = held;
  expected[13]    = 1'b1;
  expected[14]    = 1'b1;
  apb_regs.read(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * local_index)), data);
  tb_check(data[14:0] == expected,
           $sformatf("%s: RESULT %h, expected %h (ABORTED, BIRA NONE, error %s, held %0d, transparent, readback)",
                     name, data[14:0], expected, reason.name(), held));
endtask

// An ABORTED result never sets TRANSP_FAIL
task check_no_transp_fail(string name);
  logic [31:0] data;
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(!data[INT_TRANSP_FAIL], $sformatf("%s: INT_STATUS %h has TRANSP_FAIL", name, data));
endtask

// First test pass operation of the address at a sweep step
function int test_op_at(int unsigned pair, int element, int unsigned step);
  int index;
  index = plan_find(1'b1, pair, element, step);
  tb_check(index >= 0, $sformatf("no test pass operation at pair %0d element %0d step %0d", pair,
                                 element, step));
  return index;
endfunction

// Uncut run of a faulty collar: the fault must fail the pairs listed
task fault_control(session_cfg session, int unsigned local_index, int unsigned failing,
                             string name);
  session_cfg  sessions [$];
  collar_track track;
  int unsigned count;
  sessions = '{session};
  run_sessions(apb_regs, sessions, 400000);
  track = sb.collars[sb.gidx_of(session.ctrl, local_index)];
  check_results(apb_regs, session);
  check_mismatch_verdicts(session);
  count = 0;
  if (track.tp != null) foreach (session.pairs[p]) count += track.tp.mismatched[p];
  tb_check(track.result_seen && track.result.verdict == VERDICT_FAIL && count == failing,
           $sformatf("%s: uncut run %s with %0d mismatching pairs, expected FAIL with %0d", name,
                     track.result.verdict.name(), count, failing));
  check_signature_records(apb_regs, session);
  apb_regs.write(hub(HUB_INT_STATUS), 32'(1 << INT_TRANSP_FAIL));
endtask

// ============================================================================
// Signature mismatch in a cut-off test pass
// ============================================================================

// Stops aimed at plan operation aim, repeated until one cuts the test pass
// after operation wrong (the wrong read), and exactly at aim when exact is set.
// Every landing is checked: no record, counters, SIG registers, RESULT.
task cutoff_case(string name, session_cfg session, int unsigned local_index,
                           stop_kind_e kind, int wrong, int aim, bit exact);
  stop_outcome_t outcome;
  collar_track   track;
  string         label;
  int unsigned   gidx;
  int unsigned   cut_pair;
  bit            held;
  bit            hit;
  gidx = sb.gidx_of(session.ctrl, local_index);
  hit  = 1'b0;
  for (int attempt = 0; attempt < 6 && !hit; attempt++) begin
    label = $sformatf("%s, %s run %0d", name, stop_name(kind), attempt);
    expected_held(apb_regs, gidx, held);
    stop_run(label, session, local_index, kind, plan_ops[aim].offset, 1'b0, 0, outcome);
    if (!outcome.valid) return;
    hit = outcome.sweep && outcome.cut > wrong && outcome.cut < plan_ops.size() &&
          plan_ops[outcome.cut].pair == plan_ops[wrong].pair &&
          (!exact || outcome.cut == aim);
    $display("INFO: %s: stop %s, wrong read at operation %0d, aimed at %0d, cut %0d", label,
             plan_where(outcome.cut), wrong, aim, outcome.cut);
    if (!outcome.sweep) continue;

    // The cut pass made nothing, the model agrees
    track    = sb.collars[gidx];
    cut_pair = plan_ops[outcome.cut].pair;
    tb_check(track.tp != null && !track.tp.pair_done[cut_pair] && track.tp.records.size() == 0,
             $sformatf("%s: the model closed pair %0d or made a record", label, cut_pair));
    check_counts(session.ctrl, 0, 0, 0, 0, label);
    check_no_signature(session.ctrl, label);
    check_aborted_word(session.ctrl, local_index, stop_reason(kind), held, label);
    check_no_transp_fail(label);
  end
  tb_check(hit, $sformatf("%s: no %s cut the test pass after operation %0d%s", name,
                          stop_name(kind), wrong, exact ? $sformatf(" exactly at %0d", aim) : ""));
endtask

// ============================================================================
// PAUSE inside a pause element
// ============================================================================

// One run of the pause session with the probe on. With delay set, the
// acknowledge falls delay cycles after the last operation ahead of the pause
// element and returns back cycles later.
task pause_element_run(session_cfg session, int ahead, int unsigned delay,
                                 int unsigned back, output longint span, output longint total);
  int unsigned gidx;
  longint      limit;
  gidx = sb.gidx_of(session.ctrl, 6);
  probe_collar(session.ctrl, 6);
  client_drop_back[gidx] = back;
  start_session(apb_regs, session);
  if (delay != 0) begin
    limit = vif.cycle + 100000;
    while (probe_ops.size() <= ahead && vif.cycle < limit) @(posedge vif.clk);
    if (probe_ops.size() <= ahead) begin
      tb_fail($sformatf("operation %0d never issued", ahead));
      return;
    end
    while (vif.cycle < probe_ops[ahead].cycle + delay) @(posedge vif.clk);
    @(negedge vif.clk);
    client_drop_ack[gidx] = 1'b1;
  end
  wait_done(apb_regs, 8'(1 << session.ctrl), 200000, 50);
  probe_enable           = 1'b0;
  client_drop_ack[gidx]  = 1'b0;
  client_drop_back[gidx] = 0;
  span  = probe_ops.size() != 0 ? probe_ops[probe_ops.size()-1].cycle - probe_ops[0].cycle : -1;
  total = probe_result_shown - probe_grant;
endtask

// Trace against the schedule, with every operation from index moved by shift
function string trace_error(int from, longint shift);
  string why;
  if (probe_ops.size() != plan_ops.size()) begin
    return $sformatf("%0d operations, the schedule has %0d", probe_ops.size(), plan_ops.size());
  end
  foreach (plan_ops[i]) begin
    why = op_difference(probe_ops[i], plan_ops[i]);
    if (why == "" && probe_ops[i].cycle != probe_ops[0].cycle + plan_ops[i].offset +
                                            (i >= from ? shift : 0)) begin
      why = $sformatf("at +%0d, expected +%0d", probe_ops[i].cycle - probe_ops[0].cycle,
                      plan_ops[i].offset + (i >= from ? shift : 0));
    end
    if (why != "") return $sformatf("operation %0d: %s", i, why);
  end
  return "";
endfunction

// ============================================================================
// Watchdog ABORT crossing ABORT_COLLAR
// ============================================================================

// Sideband of one controller, quiesce request of the collar under test and
// of the collar after it
bit          cross_watch;
int unsigned cross_ctrl;
int unsigned cross_local;
int unsigned cross_next;
longint      cross_aborts   [$];
sno_err_e    cross_reasons  [$];
longint      cross_collars  [$];
longint      cross_falls    [$];
longint      cross_result;
int unsigned cross_results;
int unsigned cross_dones;
int unsigned cross_next_grants;
int unsigned cross_next_quiesce;
bit          cross_req_q;

task watch_crossing();
  sno_sb_down_t down;
  sno_sb_up_t   up;
  int unsigned  gidx;
  forever begin
    wait (cross_watch);
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1 && cross_watch) begin
      down = vif.sb_down[cross_ctrl];
      up   = vif.sb_up[cross_ctrl];
      gidx = sb.gidx_of(cross_ctrl, cross_local);
      if (down.valid && vif.sb_down_ready[cross_ctrl]) begin
        if (down.kind == SB_ABORT) begin
          cross_aborts.push_back(vif.cycle);
          cross_reasons.push_back(down.reason);
        end
        if (down.kind == SB_ABORT_COLLAR && int'(down.collar) == cross_local) cross_collars.push_back(vif.cycle);
        if (down.kind == SB_GRANT && int'(down.collar) == cross_next) cross_next_grants++;
      end
      if (up.valid && vif.sb_up_ready[cross_ctrl]) begin
        if (up.kind == SB_RESULT && int'(up.collar) == cross_local) begin
          cross_results++;
          cross_result = vif.cycle;
        end
        if (up.kind == SB_DONE) cross_dones++;
      end
      if (cross_req_q && !vif.quiesce_req[gidx]) cross_falls.push_back(vif.cycle);
      if (vif.quiesce_req[sb.gidx_of(cross_ctrl, cross_next)]) cross_next_quiesce++;
      cross_req_q = vif.quiesce_req[gidx];
    end
  end
endtask

// One run of collar 0.6 then 0.12 with the watchdog at watchdog cycles (0
// off) and the acknowledge of 0.6 dropped for good drop cycles after START
// (0 never). Checked: one RESULT with the reason of the first abort taken,
// weight and quiesce released once on the RESULT, the sweep and the content.
task cross_run(string name, session_cfg session, int unsigned watchdog, int unsigned drop,
                         output cross_outcome_t outcome);
  macro_geometry geo;
  logic [31:0]   data;
  logic [31:0]   weight;
  logic [31:0]   previous[4];
  string         why;
  string         changed;
  sno_err_e      reason;
  int unsigned   gidx;
  int unsigned   next_gidx;
  int unsigned   starts_before;
  int unsigned   cut;
  int            first_stop;
  int            first_abort;
  longint        first;
  longint        take;
  longint        limit;
  longint        weight_at;
  longint        sweep_read;
  bit            sweep;
  bit            held;
  bit            aborted;
  outcome.abort_at    = -1;
  outcome.collar_at   = -1;
  outcome.crossed     = 1'b0;
  outcome.abort_first = 1'b0;
  gidx      = sb.gidx_of(0, 6);
  next_gidx = sb.gidx_of(0, 12);
  geo       = sb.collars[gidx].geo;
  plan_collar(geo, only_collar(session, 6));
  read_repair_words(gidx, previous);
  expected_held(apb_regs, gidx, held);
  apb_regs.write(hub(HUB_WATCHDOG), 32'(watchdog));

  // Start, drop the acknowledge, read WEIGHT_SUM once an abort is out
  cross_ctrl   = 0;
  cross_local  = 6;
  cross_next   = 12;
  cross_aborts.delete();
  cross_reasons.delete();
  cross_collars.delete();
  cross_falls.delete();
  cross_result       = -1;
  cross_results      = 0;
  cross_dones        = 0;
  cross_next_grants  = 0;
  cross_next_quiesce = 0;
  cross_req_q        = 1'b0;
  cross_watch        = 1'b1;
  starts_before      = starts[0];
  probe_collar(0, 6);
  start_session(apb_regs, session);
  limit = vif.cycle + 20000;
  while (starts[0] == starts_before && vif.cycle < limit) @(posedge vif.clk);
  if (drop != 0) begin
    while (vif.cycle < start_cycle[0] + drop) @(posedge vif.clk);
    @(negedge vif.clk);
    client_drop_back[gidx] = 0;
    client_drop_ack[gidx]  = 1'b1;
  end
  limit = vif.cycle + 20000;
  while (cross_aborts.size() == 0 && cross_collars.size() == 0 && cross_result < 0 && vif.cycle < limit)
    @(posedge vif.clk);
  apb_regs.read(hub(HUB_WEIGHT_SUM), weight);
  weight_at = vif.cycle;
  wait_done(apb_regs, 8'h01, 400000, 50);
  probe_enable          = 1'b0;
  cross_watch           = 1'b0;
  client_drop_ack[gidx] = 1'b0;
  apb_regs.write(hub(HUB_WATCHDOG), 32'h0);

  // Messages
  first_stop  = probe_first_event(1'b0);
  first_abort = probe_first_event(1'b1);
  if (cross_aborts.size() != 0) outcome.abort_at = cross_aborts[0];
  if (cross_collars.size() != 0) outcome.collar_at = cross_collars[0];
  outcome.crossed = outcome.abort_at >= 0 && outcome.collar_at >= 0 &&
                    outcome.abort_at - outcome.collar_at <= 2 &&
                    outcome.collar_at - outcome.abort_at <= 2;
  if (probe_ops.size() == 0 || first_abort < 0) begin
    tb_fail($sformatf("%s: %0d operations, no abort message before the RESULT", name,
                      probe_ops.size()));
    return;
  end
  first = probe_ops[0].cycle;
  outcome.abort_first = probe_events[first_abort].kind == SB_ABORT;
  reason              = probe_events[first_abort].reason;
  aborted             = cross_aborts.size() != 0;
  $display("INFO: %s: ABORT at %s, ABORT_COLLAR at %s, first taken %s with %s, RESULT at +%0d",
           name, outcome.abort_at < 0 ? "none" : $sformatf("+%0d", outcome.abort_at - first),
           outcome.collar_at < 0 ? "none" : $sformatf("+%0d", outcome.collar_at - first),
           kind_name(probe_events[first_abort].kind), reason.name(), cross_result - first);
  tb_check(reason == (outcome.abort_first ? ERR_WATCHDOG : ERR_QUIESCE_TIMEOUT),
           $sformatf("%s: %s carries %s", name, kind_name(probe_events[first_abort].kind),
                     reason.name()));
  foreach (cross_reasons[i]) begin
    tb_check(cross_reasons[i] == ERR_WATCHDOG, $sformatf("%s: ABORT %0d carries %s", name, i,
                                                         cross_reasons[i].name()));
  end

  // Test bus: the interrupted address, then the sweep
  take = probe_events[first_abort].cycle;
  cut  = plan_issued(first, probe_events[first_stop].kind == SB_PAUSE ?
                            probe_events[first_stop].cycle + PAUSE_HOLD_AFTER - 1 :
                            take + ABORT_LAST_AFTER);
  if (!fit_cut(cut, geo, session.scramble, first, take, sweep, sweep_read, why)) begin
    tb_fail($sformatf("%s: abort at +%0d, stop %s: %s", name, take - first, plan_where(cut), why));
  end
  tb_check(sweep, $sformatf("%s: the abort at +%0d stopped %s, outside the test pass", name,
                            take - first, plan_where(cut)));
  tb_check(probe_changed(changed) == 0, $sformatf("%s: content changed, first %s", name, changed));

  // One RESULT, released once on it
  tb_check(cross_results == 1 && probe_result.verdict == VERDICT_ABORTED &&
           probe_result.error == reason,
           $sformatf("%s: %0d RESULTs, verdict %s error %s, expected one ABORTED with %s", name,
                     cross_results, probe_result.verdict.name(), probe_result.error.name(),
                     reason.name()));
  check_aborted_word(0, 6, reason, held, name);
  tb_check(cross_falls.size() == 1 && cross_result >= 0 && cross_falls[0] > cross_result &&
           cross_falls[0] <= cross_result + 2,
           $sformatf("%s: quiesce request of 0.6 fell %0d times, first at +%0d, RESULT at +%0d", name,
                     cross_falls.size(), cross_falls.size() != 0 ? cross_falls[0] - first : -1,
                     cross_result - first));
  tb_check(weight_at < cross_result && weight == CFG.collar[gidx].weight,
           $sformatf("%s: WEIGHT_SUM %0d read at +%0d, RESULT at +%0d, weight %0d", name, weight,
                     weight_at - first, cross_result - first, CFG.collar[gidx].weight));
  apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, $sformatf("%s: WEIGHT_SUM after DONE", name));
  check_entry_kept(gidx, previous, name);

  // The session ends after an ABORT, and goes on to 0.12 after ABORT_COLLAR alone
  tb_check(cross_dones == 1, $sformatf("%s: %0d DONE", name, cross_dones));
  apb_regs.read(ctrl_reg(0, CTRL_RESULT_BASE + 12'(4 * 12)), data);
  if (aborted) begin
    tb_check(cross_next_grants == 0 && cross_next_quiesce == 0 &&
             (data[2:0] == VERDICT_NONE ||
              (data[2:0] == VERDICT_DENIED && data[8:5] == ERR_ABORTED && data[13])),
             $sformatf("%s: collar 0.12 granted %0d times, quiesce request high %0d cycles, RESULT %h",
                       name, cross_next_grants, cross_next_quiesce, data));
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(data[INT_WATCHDOG], $sformatf("%s: INT_STATUS %h without WATCHDOG", name, data));
    apb_regs.read(hub(HUB_RUN_STATUS), data);
    tb_check(data[8] && data[16] && !data[0], $sformatf("%s: RUN_STATUS %h", name, data));
    check_results(apb_regs, one_transparent(0, 6, session.pairs));
  end else begin
    tb_check(cross_next_grants == 1, $sformatf("%s: collar 0.12 granted %0d times after ABORT_COLLAR",
                                               name, cross_next_grants));
    check_results(apb_regs, session);
  end
  apb_regs.read(ctrl_reg(0, CTRL_STATUS), data);
  tb_check(data[11:8] == reason, $sformatf("%s: session error %0d, expected %s", name, data[11:8],
                                           reason.name()));
  check_fifo(apb_regs, 0);
  check_no_transp_fail(name);
  apb_regs.write(hub(HUB_INT_STATUS), 32'h1FF);
endtask

function int unsigned step_address(macro_geometry geo, int step, bit scramble);
  int index;
  if (step > MIDDLE - 1000) index = int'(geo.depth / 2) + (step - MIDDLE);
  else if (step < 0) index = int'(geo.depth) + step;
  else index = step;
  tb_check(index >= 0 && index < int'(geo.depth), $sformatf("step %0d is outside the order", step));
  return plan_address(geo, 1'b0, scramble, int'(index));
endfunction

function planted_t plant(string name, fault_kind_e kind, int unsigned ctrl,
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

function bit two_cell_kind(fault_kind_e kind);
  return kind inside {FAULT_CFID, FAULT_CFIN, FAULT_CFST, FAULT_AF_NONE, FAULT_AF_MULTI,
                      FAULT_AF_SHARED, FAULT_AF_REMAP};
endfunction

function bit decoder_kind(fault_kind_e kind);
  return kind inside {FAULT_AF_NONE, FAULT_AF_MULTI, FAULT_AF_SHARED, FAULT_AF_REMAP};
endfunction

// Content first, then the fault, because a stuck cell stores its value when
// it is placed
task place_fault(planted_t p, bit scramble);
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
task run_planted(planted_t planted[$], pair_cfg_t pairs[$], longint max_cycles);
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
function pair_queue_t solid_pairs(sno_alg_e alg);
  return '{make_pair(alg), make_pair(alg, BG_SOLID, 1'b1)};
endfunction

// The four decoder faults on four collars of one controller. The wired AND of
// a zero x before an all-ones y is caught by March C- in its second element
// only.
function planted_queue_t decoder_faults(int unsigned ctrl, int unsigned first,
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
function planted_queue_t cell_faults(int unsigned ctrl, int unsigned first,
                                              int unsigned second, int unsigned third,
                                              int unsigned fourth);
  planted_queue_t planted;
  planted.push_back(plant("SA0", FAULT_SA0, ctrl, first, MIDDLE, 1, 1'b0));
  planted.push_back(plant("SA1", FAULT_SA1, ctrl, second, 3, 5, 1'b1));
  planted.push_back(plant("TF up from 1", FAULT_TF_UP, ctrl, third, -2, 3, 1'b1));
  planted.push_back(plant("TF down from 0", FAULT_TF_DOWN, ctrl, fourth, MIDDLE + 7, 6, 1'b0));
  return planted;
endfunction

bit          early_enable;
int unsigned early_gidx;
longint      early_grant;
longint      early_released;
int unsigned early_req_drops;
longint      early_macro [$];

task early_watch(int unsigned gidx);
  early_gidx      = gidx;
  early_grant     = -1;
  early_released  = -1;
  early_req_drops = 0;
  early_macro.delete();
  early_enable    = 1'b1;
endtask

// Test operations on the macro ports, and the quiesce request from GRANT on
task watch_early_pause();
  bit test_op;
  forever begin
    wait (early_enable);
    @(posedge vif.clk);
    if (vif.rst_n === 1'b1 && early_enable) begin
      if (early_grant < 0 && probe_grant >= 0) early_grant = probe_grant;
      test_op = (vif.mem_req[early_gidx].a.en &&
                 !(vif.fn_req[early_gidx].a.req && vif.fn_rsp[early_gidx].gnt_a)) ||
                (vif.mem_req[early_gidx].b.en &&
                 !(vif.fn_req[early_gidx].b.req && vif.fn_rsp[early_gidx].gnt_b));
      if (test_op) early_macro.push_back(vif.cycle);
      if (early_grant >= 0 && vif.cycle > early_grant && vif.quiesce_req[early_gidx] !== 1'b1) begin
        if (early_released < 0) early_released = vif.cycle;
        if (probe_result_taken < 0) early_req_drops++;
      end
    end
  end
endtask

function string early_op_text(probe_op_t op, longint grant);
  return $sformatf("%s of %0d at GRANT + %0d, transp %0d origin %0d flip %0d",
                   op.we ? "write" : "read", op.addr, op.cycle - grant, op.transp, op.origin,
                   op.invert);
endfunction

function bit early_same(probe_op_t seen, probe_op_t expected);
  return seen.we == expected.we && seen.addr == expected.addr && seen.transp == expected.transp &&
         seen.origin == expected.origin && seen.invert == expected.invert;
endfunction

// Operation of the undisturbed grant, moved to a GRANT in cycle grant
function probe_op_t early_expected(early_ref_t reference, int unsigned index,
                                             longint grant);
  probe_op_t op;
  op       = reference.ops[index];
  op.cycle = grant + reference.cycles[index];
  return op;
endfunction

// ============================================================================
// Reference run
// ============================================================================

task early_reference(string what, session_cfg session, int unsigned local_index,
                               output early_ref_t reference);
  int unsigned gidx;
  gidx = sb.gidx_of(session.ctrl, local_index);
  reference.cycles.delete();
  reference.ops.delete();
  probe_collar(session.ctrl, local_index);
  start_session(apb_regs, session);
  wait_done(apb_regs, 8'(1 << session.ctrl), EARLY_LIMIT, 50);
  probe_enable = 1'b0;
  if (probe_grant < 0 || probe_ops.size() == 0 || probe_result_taken < 0) begin
    tb_fail($sformatf("%s, undisturbed run: GRANT %0d, %0d operations, RESULT %0d", what,
                      probe_grant, probe_ops.size(), probe_result_taken));
    reference.first_op = -1;
    return;
  end
  foreach (probe_ops[i]) begin
    reference.ops.push_back(probe_ops[i]);
    reference.cycles.push_back(probe_ops[i].cycle - probe_grant);
  end
  reference.first_op = probe_ops[0].cycle - probe_grant;
  reference.own_gnt  = probe_own_rise - probe_grant;
  reference.result   = probe_result_taken - probe_grant;
  reference.outcome  = probe_result;
  tb_check(probe_events.size() == 0, $sformatf("%s, undisturbed run: %0d hub messages", what,
                                               probe_events.size()));
  check_results(apb_regs, session);
  check_fifo(apb_regs, session.ctrl);
  $display("MEASURE: %s, undisturbed run: own_gnt GRANT + %0d, first operation GRANT + %0d, %0d operations, RESULT GRANT + %0d, verdict %s",
           what, reference.own_gnt, reference.first_op, reference.ops.size(), reference.result,
           probe_result.verdict.name());
endtask

// ============================================================================
// One run with the acknowledge high for a given number of cycles
// ============================================================================

// Returns the PAUSE cycle counted from GRANT, or -1 when no PAUSE came
task early_trial(string name, session_cfg session, int unsigned local_index,
                           early_ref_t reference, int unsigned high, bit resume,
                           output longint pause_at);
  logic [31:0]  previous[4];
  logic [31:0]  data;
  string        changed;
  sno_result_t  result;
  sno_err_e     reason;
  int unsigned  gidx;
  int unsigned  issued;
  int unsigned  changes;
  int unsigned  held_ops;
  int           pause;
  int           ending;
  bit           readback;
  bit           held;
  longint       grant;
  longint       message;
  longint       hold_end;
  longint       shift;
  longint       limit;
  longint       due;
  longint       first_held;
  pause_at = -1;
  gidx     = sb.gidx_of(session.ctrl, local_index);
  read_repair_words(gidx, previous);
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), resume ? 32'(QUIESCE_TIMEOUT_RESET) : EARLY_TIMEOUT);
  client_drop_back[gidx] = resume ? EARLY_BACK : 0;

  // Start, then drop the acknowledge after it was high for the given cycles
  probe_collar(session.ctrl, local_index);
  if (!session.transparent) watch_collar(session.ctrl, local_index);
  early_watch(gidx);
  start_session(apb_regs, session);
  limit = vif.cycle + 20000;
  @(negedge vif.clk);
  while (vif.quiesce_ack[gidx] !== 1'b1 && vif.cycle < limit) @(negedge vif.clk);
  if (vif.quiesce_ack[gidx] === 1'b1) begin
    repeat (high - 1) @(negedge vif.clk);
    client_drop_ack[gidx] = 1'b1;
  end else begin
    tb_fail($sformatf("%s: no quiesce acknowledge", name));
  end
  wait_done(apb_regs, 8'(1 << session.ctrl), EARLY_LIMIT, 50);
  wait_cycles(4);
  probe_enable           = 1'b0;
  watch_enable           = 1'b0;
  early_enable           = 1'b0;
  client_drop_ack[gidx]  = 1'b0;
  client_drop_back[gidx] = 0;
  apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), QUIESCE_TIMEOUT_RESET);
  apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);

  // Hub messages
  grant  = probe_grant;
  pause  = -1;
  ending = -1;
  foreach (probe_events[i]) begin
    if (probe_events[i].kind == SB_PAUSE && pause < 0) pause = i;
    if (probe_events[i].kind == (resume ? SB_RESUME : SB_ABORT_COLLAR) && ending < 0) ending = i;
  end
  if (grant < 0 || pause < 0 || ending < 0 || probe_result_taken < 0) begin
    tb_fail($sformatf("%s: GRANT %0d, PAUSE %0sseen, %s %0sseen, RESULT %0d", name, grant,
                      pause < 0 ? "not " : "", resume ? "RESUME" : "ABORT_COLLAR",
                      ending < 0 ? "not " : "", probe_result_taken));
    return;
  end
  pause_at = probe_events[pause].cycle - grant;
  message  = probe_events[pause].cycle;
  tb_check(probe_events.size() == 2 && pause == 0 && ending == 1,
           $sformatf("%s: %0d hub messages for the collar, expected PAUSE then %s", name,
                     probe_events.size(), resume ? "RESUME" : "ABORT_COLLAR"));
  if (!resume) begin
    tb_check(probe_events[ending].reason == ERR_QUIESCE_TIMEOUT,
             $sformatf("%s: ABORT_COLLAR with %s", name, probe_events[ending].reason.name()));
  end
  $display("MEASURE: %s: GRANT in cycle %0d, PAUSE GRANT + %0d, own_gnt GRANT + %0d, %s GRANT + %0d, RESULT GRANT + %0d, first operation of the undisturbed grant at GRANT + %0d",
           name, grant, pause_at, probe_own_rise - grant, resume ? "RESUME" : "ABORT_COLLAR",
           probe_events[ending].cycle - grant, probe_result_taken - grant, reference.first_op);

  // Test bus before the hold: the undisturbed operations in their cycles
  issued = 0;
  while (issued < probe_ops.size() && probe_ops[issued].cycle < message + PAUSE_HOLD_AFTER) begin
    if (issued >= reference.ops.size() || !early_same(probe_ops[issued], reference.ops[issued]) ||
        probe_ops[issued].cycle - grant != reference.cycles[issued]) begin
      tb_fail($sformatf("%s: operation %0d is the %s, the undisturbed grant has the %s", name,
                        issued, early_op_text(probe_ops[issued], grant),
                        issued < reference.ops.size() ?
                        early_op_text(early_expected(reference, issued, grant), grant) : "none"));
      return;
    end
    issued++;
  end

  // Hold from PAUSE + 4 up to RESUME + 4, or to the RESULT
  hold_end = resume ? probe_events[ending].cycle + RESUME_OP_AFTER : probe_result_taken + 1;
  if (issued < probe_ops.size()) begin
    tb_check(probe_ops[issued].cycle >= hold_end,
             $sformatf("%s: %s while PAUSE of GRANT + %0d holds issue up to GRANT + %0d", name,
                       early_op_text(probe_ops[issued], grant), pause_at, hold_end - 1 - grant));
  end
  held_ops = 0;
  foreach (early_macro[i]) begin
    if (early_macro[i] > message + PAUSE_HOLD_AFTER && early_macro[i] <= hold_end) begin
      if (held_ops == 0) first_held = early_macro[i];
      held_ops++;
    end
  end
  tb_check(held_ops == 0,
           $sformatf("%s: %0d test operations on the macro port from GRANT + %0d, PAUSE at GRANT + %0d holds them from GRANT + %0d to GRANT + %0d",
                     name, held_ops, first_held - grant, pause_at,
                     pause_at + PAUSE_HOLD_AFTER + BUS_TO_MACRO, hold_end - grant));

  // Quiesce request held to the RESULT and lowered in the next cycle
  tb_check(early_req_drops == 0 && early_released == probe_result_taken + 1,
           $sformatf("%s: quiesce request low in %0d cycles before the RESULT, lowered at GRANT + %0d, RESULT taken at GRANT + %0d",
                     name, early_req_drops, early_released - grant, probe_result_taken - grant));
  apb_regs.read(hub(HUB_WEIGHT_SUM), data);
  tb_check(data[15:0] == 16'h0 && weight_sum == 0,
           $sformatf("%s: WEIGHT_SUM %0d after the RESULT", name, data[15:0]));
  tb_check(probe_own_rises == 1 && probe_fn_owned == 0,
           $sformatf("%s: own rose %0d times, %0d functional grants while owned", name,
                     probe_own_rises, probe_fn_owned));
  result = probe_result;

  if (resume) begin
    // The rest of the grant from RESUME + 4, spaced as undisturbed
    if (issued >= reference.ops.size()) begin
      tb_fail($sformatf("%s: every operation issued before the hold", name));
      return;
    end
    shift = grant + reference.cycles[issued] - hold_end;
    tb_check(probe_ops.size() == reference.ops.size(),
             $sformatf("%s: %0d operations, the undisturbed grant has %0d", name, probe_ops.size(),
                       reference.ops.size()));
    for (int i = int'(issued); i < probe_ops.size() && i < reference.ops.size(); i++) begin
      due = grant + reference.cycles[i] - shift;
      if (!early_same(probe_ops[i], reference.ops[i]) || probe_ops[i].cycle != due) begin
        tb_fail($sformatf("%s: operation %0d is the %s, expected the %s", name, i,
                          early_op_text(probe_ops[i], grant),
                          early_op_text(early_expected(reference, i, grant - shift), grant)));
        break;
      end
    end
    tb_check(probe_result_taken - grant == reference.result - shift,
             $sformatf("%s: RESULT at GRANT + %0d, the undisturbed grant plus the hold of %0d cycles gives GRANT + %0d",
                       name, probe_result_taken - grant, -shift, reference.result - shift));
    tb_check(result_bits(result) == result_bits(reference.outcome) &&
             result.transparent == reference.outcome.transparent &&
             result.readback == reference.outcome.readback,
             $sformatf("%s: RESULT %h transparent %0d readback %0d, undisturbed %h transparent %0d readback %0d",
                       name, result_bits(result), result.transparent, result.readback,
                       result_bits(reference.outcome), reference.outcome.transparent,
                       reference.outcome.readback));
    check_results(apb_regs, session);
  end else begin
    // ABORTED with the timeout, read back unless own_gnt came after m + 1
    reason   = ERR_QUIESCE_TIMEOUT;
    readback = probe_own_rise >= 0 && probe_own_rise <= probe_events[ending].cycle + 1;
    held     = readback && reference.outcome.held;
    tb_check(result.verdict == VERDICT_ABORTED && result.error == reason &&
             result.transparent == session.transparent && result.readback == readback &&
             result.held == held,
             $sformatf("%s: RESULT verdict %s error %s transparent %0d readback %0d held %0d, expected ABORTED, %s, transparent %0d, readback %0d, held %0d",
                       name, result.verdict.name(), result.error.name(), result.transparent,
                       result.readback, result.held, reason.name(), session.transparent, readback,
                       held));
    read_result(apb_regs, gidx, data);
    tb_check(data[2:0] == VERDICT_ABORTED && data[8:5] == reason && data[12] == held &&
             data[13] == session.transparent && data[14] == readback,
             $sformatf("%s: RESULT register %h", name, data));
    apb_regs.read(ctrl_reg(session.ctrl, CTRL_STATUS), data);
    tb_check(data[11:8] == reason, $sformatf("%s: session error %0d, expected %s", name,
                                             data[11:8], reason.name()));
    if (session.transparent) begin
      check_entry_kept(gidx, previous, name);
      check_results(apb_regs, session);
    end else begin
      check_aborted_entry(gidx, previous, result, name);
    end
  end

  // A transparent grant leaves every word as it found it
  if (session.transparent) begin
    changes = probe_changed(changed);
    tb_check(changes == 0, $sformatf("%s: %0d words changed, first %s", name, changes, changed));
  end
  check_fifo(apb_regs, session.ctrl);
endtask

// ============================================================================
// PAUSE in every cycle from GRANT + 1 to a few cycles after the first operation
// ============================================================================

task early_sweep(string what, session_cfg session, int unsigned local_index, bit resume);
  early_ref_t  reference;
  string       name;
  longint      last;
  longint      pause_at;
  int          correction;
  int          high;
  int unsigned gidx;
  int unsigned hits;
  bit          hit;
  gidx = sb.gidx_of(session.ctrl, local_index);
  apb_regs.lock(8'(1 << session.ctrl));
  client_ack_delay[gidx] = 0;
  early_reference(what, session, local_index, reference);
  if (reference.first_op < 0) return;
  last       = reference.first_op + EARLY_BEYOND;
  correction = 0;
  hits       = 0;
  for (longint target = 1; target <= last; target++) begin
    hit = 1'b0;
    for (int attempt = 0; attempt < 3 && !hit; attempt++) begin
      high = int'(target) + correction;
      if (high < 1) break;
      name = $sformatf("%s, PAUSE aimed at GRANT + %0d, acknowledge high %0d cycles", what, target,
                       high);
      early_trial(name, session, local_index, reference, high, resume, pause_at);
      if (pause_at < 0) break;
      hit = pause_at == target;
      correction += int'(target - pause_at);
    end
    tb_check(hit, $sformatf("%s: no run put the PAUSE in GRANT + %0d", what, target));
    hits += hit;
  end
  client_ack_delay[gidx] = 4;
  $display("MEASURE: %s: PAUSE placed in %0d of the %0d cycles GRANT + 1 to GRANT + %0d", what,
           hits, last, last);
endtask

// ============================================================================
// Signature pairs
// ============================================================================

typedef struct {
  bit          signature;
  int unsigned pair;
} sig_segment_t;

// SIG_EXPECT as the testbench wrote it. Valid falls at every core reset.
sig_t         sig_table      [N];
bit           sig_valid      [N];

// SIG_LAST and SIG_LAST_INFO of each controller
bit           sig_last_valid    [NUM_CTRL];
bit           sig_last_mismatch [NUM_CTRL];
int unsigned  sig_last_collar   [NUM_CTRL];
int unsigned  sig_last_pair     [NUM_CTRL];
sig_t         sig_last_seen     [NUM_CTRL];

// Grants of sessions that name SIGNATURE, checked here in place of the
// scoreboard's pair list
bit           sig_enable;
bit           sig_rescan;
int unsigned  sig_grants_seen;
int unsigned  sig_open       [NUM_CTRL];
bit           sig_taken      [N];
longint       sig_grant_at   [N];
bit           sig_ended      [N];
sig_segment_t sig_segments   [N][$];
int unsigned  sig_index      [N];
transp_gen    sig_march      [N];
content_t     sig_shadow     [N];
int unsigned  sig_reads      [N];
sig_t         sig_state      [N];
longint       sig_last_op    [N];
bit           sig_disturbed  [N];
bit           sig_paused     [N];
longint       sig_hold_from  [N];
longint       sig_hold_until [N];
bit           sig_aborted    [N];
longint       sig_abort_at   [N];
int unsigned  sig_ops        [N];
int unsigned  sig_compares   [N];
int unsigned  sig_bus_reads  [N];
int unsigned  sig_bus_writes [N];
int unsigned  sig_errors     [N];
bit           sig_ports      [N][$];

// Taken grants without their RESULT, by controller
function void sig_count_open();
  foreach (sig_open[c]) sig_open[c] = 0;
  for (int g = 0; g < N; g++) if (sig_taken[g] && !sig_ended[g]) sig_open[g/PER_CTRL]++;
endfunction

function void sig_reset_model();
  foreach (sig_valid[g]) sig_valid[g] = 1'b0;
  foreach (sig_last_valid[c]) sig_last_valid[c] = 1'b0;
endfunction

function bit names_signature(session_cfg session);
  if (session == null) return 1'b0;
  foreach (session.pairs[p]) if (session.pairs[p].alg == ALG_SIGNATURE) return 1'b1;
  return 1'b0;
endfunction

function pair_cfg_t signature_pair(bit main_b = 1'b0);
  return make_pair(ALG_SIGNATURE, BG_SOLID, 1'b0, main_b);
endfunction

// MISR over the words 0 to n - 1 and back down to 0
function sig_t table_signature(int unsigned gidx, content_t words);
  sig_t        state;
  sig_t        poly;
  word_t       mask;
  int unsigned n;
  n     = words.size();
  poly  = misr_poly(sb.misr_w);
  mask  = sb.collars[gidx].geo.width_mask;
  state = '0;
  for (int a = 0; a < int'(n); a++) state = misr_step(state, words[a] & mask, sb.misr_w, poly);
  for (int a = int'(n) - 1; a >= 0; a--) state = misr_step(state, words[a] & mask, sb.misr_w, poly);
  return state;
endfunction

// Entry k of a controller written through the register layer. The model
// takes the entry only when the write is expected to execute.
task sig_expect_write(reg_layer regs, int unsigned ctrl, int unsigned local_index,
                      sig_t signature, bit valid, sno_status_e expected = ST_OK);
  int unsigned gidx;
  gidx = sb.gidx_of(ctrl, local_index);
  regs.write_sig_expect(ctrl, local_index, signature, valid, expected);
  if (expected == ST_OK) begin
    sig_table[gidx] = signature & sig_mask(sb.misr_w);
    sig_valid[gidx] = valid;
  end
endtask

// Entry read back against the model
task sig_expect_check(reg_layer regs, int unsigned ctrl, int unsigned local_index, string what);
  sig_t        signature;
  logic [31:0] valid_word;
  int unsigned gidx;
  gidx = sb.gidx_of(ctrl, local_index);
  regs.read_sig_expect(ctrl, local_index, signature, valid_word);
  tb_check(valid_word == 32'(sig_valid[gidx]),
           $sformatf("%s: SIG_EXPECT[%0d] valid word %h, expected %0d", what, local_index, valid_word,
                     sig_valid[gidx]));
  tb_check(signature == sig_table[gidx],
           $sformatf("%s: SIG_EXPECT[%0d] holds %h, expected %h", what, local_index, signature,
                     sig_table[gidx]));
endtask

// Writes the table through the functional port of the collar
task load_table(int unsigned gidx, content_t words);
  word_t rdata;
  foreach (words[a]) client_access(gidx, 1'b1, a, words[a], rdata);
endtask

// Writes the table straight into the macro model, for a two-port collar
// whose client cannot write on port a
function void poke_table(int unsigned gidx, content_t words);
  foreach (words[a]) sb.collars[gidx].mem.poke(a, words[a]);
endfunction

function content_t make_table(int unsigned gidx, int unsigned seed);
  content_t    words;
  word_t       mask;
  int unsigned value;
  mask  = sb.collars[gidx].geo.width_mask;
  words = new[sb.collars[gidx].geo.depth];
  value = seed;
  foreach (words[a]) begin
    for (int b = 0; b < DATA_W; b += 16) begin
      value           = value * 1103515245 + 12345;
      words[a][b+:16] = 16'(value >> 8) ^ 16'(a);
    end
    words[a] &= mask;
  end
  return words;
endfunction

// ============================================================================
// Grant model
// ============================================================================

function void sig_error(int unsigned gidx, string message);
  sig_errors[gidx]++;
  if (sig_errors[gidx] <= 8) begin
    tb_fail($sformatf("collar %0d.%0d signature session: %s", gidx / PER_CTRL, gidx % PER_CTRL,
                      message));
  end
endfunction

// A SIGNATURE pair runs when its entry is valid and its port exists
function bit sig_pair_runs(collar_track track, pair_cfg_t pair);
  if (pair.main_b && track.geo.port_type == PORT_SP) return 1'b0;
  if (pair.alg == ALG_SIGNATURE) return sig_valid[track.gidx];
  return flip_mask(pair.bg, 4'(pair.intra_k), WIDTH_W'(track.geo.width)) != '0;
endfunction

// Takes the grant over from the scoreboard once it has made its transparent
// track: the scoreboard keeps its RESULT, content and read-back checks, and
// the segments here fill in its pair outcomes.
function void sig_take(collar_track track);
  session_cfg   session;
  sig_segment_t segment;
  int unsigned  gidx;
  int unsigned  total;
  word_list_t   elements;
  gidx    = track.gidx;
  session = track.session;
  sig_segments[gidx].delete();
  total   = 0;
  track.tp.pair_na = 1'b0;
  foreach (session.pairs[p]) begin
    if (!sig_pair_runs(track, session.pairs[p])) begin
      track.tp.pair_na = 1'b1;
      continue;
    end
    segment.signature = session.pairs[p].alg == ALG_SIGNATURE;
    segment.pair      = p;
    sig_segments[gidx].push_back(segment);
    if (segment.signature) begin
      total += 2 * track.geo.depth;
    end else begin
      elements = transparent_source(session.pairs[p].alg, session.user_program);
      total += (form_reads_per_word(elements) + form_ops_per_word(elements)) * track.geo.depth;
    end
  end
  track.tp.lost      = 1'b1;
  sig_grant_at[gidx] = track.grant_cycle;
  track.ops_expected = total;
  track.ops_seen     = 0;
  sig_taken[gidx]    = 1'b1;
  sig_ended[gidx]    = 1'b0;
  sig_count_open();
  sig_index[gidx]    = 0;
  sig_march[gidx]    = null;
  sig_shadow[gidx]   = new[0];
  sig_ops[gidx]      = 0;
  sig_compares[gidx] = 0;
  sig_paused[gidx]   = 1'b0;
  sig_hold_from[gidx]  = NEVER;
  sig_hold_until[gidx] = NEVER;
  sig_aborted[gidx]  = 1'b0;
  sig_disturbed[gidx] = 1'b0;
  sig_errors[gidx]   = 0;
  sig_bus_reads[gidx]  = 0;
  sig_bus_writes[gidx] = 0;
  sig_ports[gidx].delete();
  sig_open_segment(track);
endfunction

function void sig_open_segment(collar_track track);
  int unsigned gidx;
  session_cfg  single;
  pair_cfg_t   pair;
  gidx = track.gidx;
  sig_reads[gidx] = 0;
  sig_state[gidx] = '0;
  sig_march[gidx] = null;
  if (sig_index[gidx] >= sig_segments[gidx].size()) return;
  if (sig_segments[gidx][sig_index[gidx]].signature) return;
  pair                = track.session.pairs[sig_segments[gidx][sig_index[gidx]].pair];
  single              = new(track.session.ctrl);
  single.mask         = track.session.mask;
  single.scramble     = track.session.scramble;
  single.transparent  = 1'b1;
  single.pairs        = '{pair};
  single.user_program = track.session.user_program;
  sig_march[gidx]     = new(track.geo, single, sb.misr_w);
endfunction

// Outcome of one pair, in the scoreboard's track and FIFO model
function void sig_pair_end(collar_track track, int unsigned pair, sig_t predicted, sig_t seen,
                           bit signature);
  fail_rec_t   rec;
  sig_record_t first;
  int unsigned ctrl;
  ctrl                      = track.ctrl;
  track.tp.pair_done[pair]  = 1'b1;
  track.tp.pred_sig[pair]   = predicted;
  track.tp.seen_sig[pair]   = seen;
  track.tp.mismatched[pair] = predicted != seen;
  if (signature) begin
    sig_compares[track.gidx]++;
    sig_last_valid[ctrl]    = 1'b1;
    sig_last_mismatch[ctrl] = predicted != seen;
    sig_last_collar[ctrl]   = track.local_index;
    sig_last_pair[ctrl]     = pair;
    sig_last_seen[ctrl]     = seen;
  end
  if (predicted == seen) return;
  rec           = '{default: 0};
  rec.collar    = track.local_index;
  rec.pair      = pair;
  rec.bg        = signature ? 0 : track.session.pairs[pair].bg;
  rec.port_b    = track.geo.port_type == PORT_DP && track.session.pairs[pair].main_b;
  rec.signature = 1'b1;
  track.tp.records.push_back(rec);
  sb.ctrl_fails[ctrl].push_back(rec);
  if (!sb.sig_first[ctrl].valid) begin
    first.valid           = 1'b1;
    first.collar          = track.local_index;
    first.pair            = pair;
    first.bg              = rec.bg;
    first.predicted       = predicted;
    first.seen            = seen;
    sb.sig_first[ctrl]    = first;
  end
endfunction

// One test operation on the test bus of a taken grant
function void sig_observe(collar_track track, sno_tbus_op_t bus, longint cycle);
  int unsigned  gidx;
  int unsigned  n;
  int unsigned  expected_addr;
  int unsigned  expected_gap;
  sig_segment_t segment;
  transp_op_t   op;
  word_t        data;
  longint       gap;
  gidx = track.gidx;
  n    = track.geo.depth;
  if (sig_ops[gidx] == 0) begin
    sig_shadow[gidx] = new[n];
    for (int a = 0; a < int'(n); a++) sig_shadow[gidx][a] = track.mem.peek(a);
  end
  if (bus.we) sig_bus_writes[gidx]++;
  else sig_bus_reads[gidx]++;
  gap = sig_ops[gidx] == 0 ? 0 : cycle - sig_last_op[gidx] - 1;
  sig_ops[gidx]++;
  track.ops_seen = sig_ops[gidx];
  sig_last_op[gidx] = cycle;
  if (sig_errors[gidx] != 0) return;
  if (cycle >= sig_hold_from[gidx] && cycle < sig_hold_until[gidx]) begin
    sig_error(gidx, $sformatf("%s %0d in cycle %0d, a PAUSE holds issue from cycle %0d to %0d",
                              bus.we ? "write" : "read", bus.addr, cycle, sig_hold_from[gidx],
                              sig_hold_until[gidx]));
    return;
  end
  if (sig_index[gidx] >= sig_segments[gidx].size()) begin
    sig_error(gidx, $sformatf("%s %0d in cycle %0d after the last pass of the pair list",
                              bus.we ? "write" : "read", bus.addr, cycle));
    return;
  end
  segment = sig_segments[gidx][sig_index[gidx]];

  // Signature pass: up, then down, one read a cycle
  if (segment.signature) begin
    if (sig_aborted[gidx] && cycle > sig_abort_at[gidx] + ABORT_LAST_AFTER) begin
      sig_error(gidx, $sformatf("read %0d in cycle %0d, after the abort of cycle %0d cut the signature pass off",
                                bus.addr, cycle, sig_abort_at[gidx]));
      return;
    end
    expected_addr = sig_reads[gidx] < n ? sig_reads[gidx] : 2 * n - 1 - sig_reads[gidx];
    if (bus.we || int'(bus.addr) != int'(expected_addr)) begin
      sig_error(gidx, $sformatf("pair %0d read %0d of the signature pass: %s %0d, expected read %0d",
                                segment.pair, sig_reads[gidx], bus.we ? "write" : "read", bus.addr,
                                expected_addr));
      return;
    end
    if (sig_ops[gidx] > 1 && !sig_disturbed[gidx] && gap != 0) begin
      sig_error(gidx, $sformatf("pair %0d read %0d of the signature pass after %0d idle cycles",
                                segment.pair, sig_reads[gidx], gap));
    end
    sig_disturbed[gidx] = sig_paused[gidx];
    sig_ports[gidx].push_back(track.geo.port_type == PORT_DP &&
                              track.session.pairs[segment.pair].main_b);
    data = sig_shadow[gidx][expected_addr] & track.geo.width_mask;
    sig_state[gidx] = misr_step(sig_state[gidx], data, sb.misr_w, misr_poly(sb.misr_w));
    sig_reads[gidx]++;
    if (sig_reads[gidx] == 2 * n) begin
      sig_pair_end(track, segment.pair, sig_table[gidx], sig_state[gidx], 1'b1);
      sig_index[gidx]++;
      sig_open_segment(track);
    end
    return;
  end

  // March pair, against the transparent reading of that pair alone
  if (sig_aborted[gidx]) begin
    sig_error(gidx, "abort in a March pair of a session that names SIGNATURE, which this model does not follow");
    return;
  end
  sig_march[gidx].current(op);
  if (bus.we != op.we || int'(bus.addr) != int'(op.addr)) begin
    sig_error(gidx, $sformatf("pair %0d: %s %0d, expected %s %0d (pass %s element %0d step %0d)",
                              segment.pair, bus.we ? "write" : "read", bus.addr,
                              op.we ? "write" : "read", op.addr, op.pass.name(), op.element,
                              op.step));
    return;
  end
  expected_gap = op.gap_before;
  if (sig_ops[gidx] > 1 && !sig_disturbed[gidx] && gap != longint'(expected_gap)) begin
    sig_error(gidx, $sformatf("pair %0d: %s %0d after %0d idle cycles, expected %0d",
                              segment.pair, op.we ? "write" : "read", op.addr, gap, expected_gap));
  end
  sig_disturbed[gidx] = sig_paused[gidx];
  sig_ports[gidx].push_back(op.port_b);
  data = op.we ? '0 : sig_shadow[gidx][op.addr];
  if (op.we) sig_shadow[gidx][op.addr] = sig_march[gidx].write_data(op);
  sig_march[gidx].take(op, data, cycle);
  if (sig_march[gidx].test_end) begin
    sig_pair_end(track, segment.pair, sig_march[gidx].end_predicted, sig_march[gidx].end_seen,
                 1'b0);
  end
  if (sig_march[gidx].done) begin
    sig_index[gidx]++;
    sig_open_segment(track);
  end
endfunction

function void sig_port_check(int unsigned gidx);
  bit test_a;
  bit test_b;
  bit port_b;
  if (sig_errors[gidx] != 0) return;
  test_a = vif.mem_req[gidx].a.en && !(vif.fn_req[gidx].a.req && vif.fn_rsp[gidx].gnt_a);
  test_b = vif.mem_req[gidx].b.en && !(vif.fn_req[gidx].b.req && vif.fn_rsp[gidx].gnt_b);
  if (!test_a && !test_b) return;
  if (sig_ports[gidx].size() == 0) begin
    sig_error(gidx, "test operation on a macro port without one on the test bus");
    return;
  end
  port_b = sig_ports[gidx].pop_front();
  if (test_a && test_b) sig_error(gidx, "test operations on both macro ports in one cycle");
  else if (test_b != port_b) begin
    sig_error(gidx, $sformatf("test operation on port %s, expected port %s", test_b ? "b" : "a",
                              port_b ? "b" : "a"));
  end
endfunction

// RESULT of a taken grant against the segments
function void sig_result(collar_track track, sno_result_t result);
  int unsigned  gidx;
  sno_verdict_e expected;
  gidx = track.gidx;
  sig_ended[gidx] = 1'b1;
  sig_count_open();
  // An abort taken after the last compare may find the RESULT decided
  if (sig_aborted[gidx]) begin
    if (result.verdict != VERDICT_ABORTED &&
        !(sig_index[gidx] == sig_segments[gidx].size() &&
          result.verdict == track.tp.verdict_expected())) begin
      sig_error(gidx, $sformatf("RESULT %s after an abort in cycle %0d with %0d of %0d passes done",
                                result.verdict.name(), sig_abort_at[gidx], sig_index[gidx],
                                sig_segments[gidx].size()));
    end
    return;
  end
  if (sig_index[gidx] != sig_segments[gidx].size()) begin
    sig_error(gidx, $sformatf("RESULT %s after %0d of %0d passes (%0d operations)",
                              result.verdict.name(), sig_index[gidx], sig_segments[gidx].size(),
                              sig_ops[gidx]));
    return;
  end
  expected = track.tp.verdict_expected();
  if (result.verdict != expected || result.error != ERR_NONE || result.bira != BIRA_NONE ||
      result.pair_na != track.tp.pair_na || !result.transparent || result.diagnostic ||
      result.interact_na) begin
    sig_error(gidx, $sformatf("RESULT verdict %s error %s bira %s pair_na %0d transparent %0d, the model gives %s, pair_na %0d",
                              result.verdict.name(), result.error.name(), result.bira.name(),
                              result.pair_na, result.transparent, expected.name(),
                              track.tp.pair_na));
  end
endfunction

task watch_signature();
  collar_track   track;
  sno_tbus_req_t bus;
  int unsigned   gidx;
  bit            scan;
  forever begin
    // Asleep until armed, but a reset still clears the model
    if (vif.rst_n === 1'b1 && !sig_enable) begin
      wait (vif.rst_n !== 1'b1 || sig_enable);
      if (vif.rst_n === 1'b1) @(posedge vif.clk or negedge vif.rst_n);
    end else begin
      @(posedge vif.clk or negedge vif.rst_n);
    end

    if (vif.rst_n !== 1'b1) begin
      sig_reset_model();
      foreach (sig_taken[g]) sig_taken[g] = 1'b0;
      sig_count_open();
    end else if (sig_enable && sb != null) begin
      // A grant can only be new after a GRANT on the sideband or an arm
      scan            = sig_rescan || grants != sig_grants_seen;
      sig_rescan      = 1'b0;
      sig_grants_seen = grants;
      for (int c = 0; c < NUM_CTRL; c++) begin
        // Take each new grant before its first operation
        for (int k = 0; k < PER_CTRL && scan; k++) begin
          track = sb.collars[c * PER_CTRL + k];
          if (track.granted && track.tp != null && names_signature(track.session) &&
              (!sig_taken[track.gidx] || sig_grant_at[track.gidx] != track.grant_cycle)) begin
            sig_take(track);
          end
        end

        // START clears SIG_LAST
        if (vif.sb_down[c].valid && vif.sb_down_ready[c] && vif.sb_down[c].kind == SB_START) begin
          sig_last_valid[c] = 1'b0;
        end

        // Hub messages to a taken grant
        if (vif.sb_down[c].valid && vif.sb_down_ready[c]) begin
          for (int k = 0; k < PER_CTRL; k++) begin
            gidx = c * PER_CTRL + k;
            if (!sig_taken[gidx] || sig_ended[gidx]) continue;
            if (vif.sb_down[c].kind == SB_ABORT ||
                (vif.sb_down[c].kind == SB_ABORT_COLLAR && int'(vif.sb_down[c].collar) == k)) begin
              if (!sig_aborted[gidx]) begin
                sig_aborted[gidx]  = 1'b1;
                sig_abort_at[gidx] = vif.cycle;
              end
            end else if (int'(vif.sb_down[c].collar) == k && vif.sb_down[c].kind == SB_PAUSE &&
                         !sig_paused[gidx] && !sig_aborted[gidx]) begin
              sig_paused[gidx]     = 1'b1;
              sig_disturbed[gidx]  = 1'b1;
              sig_hold_from[gidx]  = vif.cycle + PAUSE_HOLD_AFTER;
              sig_hold_until[gidx] = NEVER;
            end else if (int'(vif.sb_down[c].collar) == k && vif.sb_down[c].kind == SB_RESUME &&
                         sig_paused[gidx] && !sig_aborted[gidx]) begin
              sig_paused[gidx]     = 1'b0;
              sig_hold_until[gidx] = vif.cycle + RESUME_OP_AFTER;
            end
          end
        end

        // Macro port of each operation, a cycle after the test bus
        for (int k = 0; k < PER_CTRL && sig_open[c] != 0; k++) begin
          gidx = c * PER_CTRL + k;
          if (sig_taken[gidx] && !sig_ended[gidx]) sig_port_check(gidx);
        end

        // Test bus
        bus = vif.tbus_req[c];
        gidx = c * PER_CTRL + int'(bus.collar);
        if (bus.own && bus.op.en && int'(bus.collar) < PER_CTRL && sig_taken[gidx] &&
            !sig_ended[gidx]) begin
          sig_observe(sb.collars[gidx], bus.op, vif.cycle);
        end

        // RESULT
        if (vif.sb_up[c].valid && vif.sb_up_ready[c] && vif.sb_up[c].kind == SB_RESULT) begin
          gidx = c * PER_CTRL + int'(vif.sb_up[c].collar);
          if (sig_taken[gidx] && !sig_ended[gidx]) sig_result(sb.collars[gidx], vif.sb_up[c].result);
        end
      end
    end
  end
endtask

// ============================================================================
// Signature checks
// ============================================================================

// Grants of the sessions are checked from here on, and the collars count as
// not granted yet
function void sig_arm(session_cfg sessions[$]);
  sig_enable = 1'b1;
  sig_rescan = 1'b1;
  foreach (sessions[s]) begin
    for (int k = 0; k < PER_CTRL; k++) sig_taken[sb.gidx_of(sessions[s].ctrl, k)] = 1'b0;
  end
  sig_count_open();
endfunction

// SIG_LAST_INFO and SIG_LAST against the last compared signature pass
task check_sig_last_regs(reg_layer regs, int unsigned ctrl, string what);
  logic [31:0] info;
  logic [31:0] expected;
  sig_t        seen;
  regs.read_sig_last(ctrl, info, seen);
  expected = '0;
  if (sig_last_valid[ctrl]) begin
    expected[0]    = 1'b1;
    expected[1]    = sig_last_mismatch[ctrl];
    expected[7:4]  = 4'(sig_last_collar[ctrl]);
    expected[11:8] = 4'(sig_last_pair[ctrl]);
  end
  tb_check(info == expected, $sformatf("%s: controller %0d SIG_LAST_INFO %h, expected %h", what,
                                       ctrl, info, expected));
  tb_check(seen == (sig_last_valid[ctrl] ? sig_last_seen[ctrl] : '0),
           $sformatf("%s: controller %0d SIG_LAST %h, expected %h", what, ctrl, seen,
                     sig_last_valid[ctrl] ? sig_last_seen[ctrl] : '0));
endtask

// Every collar of the sessions was granted and ended, and one that was not
// aborted compared each SIGNATURE pair that runs on it
task check_sig_grants(session_cfg sessions[$], string what);
  int unsigned gidx;
  int unsigned runs;
  foreach (sessions[s]) begin
    for (int k = 0; k < PER_CTRL; k++) begin
      if (!sessions[s].mask[k]) continue;
      gidx = sb.gidx_of(sessions[s].ctrl, k);
      runs = 0;
      foreach (sig_segments[gidx][i]) runs += sig_segments[gidx][i].signature;
      tb_check(sig_aborted[gidx] || sig_compares[gidx] == runs,
               $sformatf("%s: collar %0d.%0d compared %0d signature passes of %0d", what,
                         sessions[s].ctrl, k, sig_compares[gidx], runs));
      tb_check(sig_taken[gidx] && sig_ended[gidx],
               $sformatf("%s: collar %0d.%0d was %s", what, sessions[s].ctrl, k,
                         !sig_taken[gidx] ? "never granted" : "granted without a RESULT"));
      tb_check(sig_bus_writes[gidx] == 0 || !only_signature(sessions[s]),
               $sformatf("%s: collar %0d.%0d saw %0d test writes in a session of SIGNATURE pairs",
                         what, sessions[s].ctrl, k, sig_bus_writes[gidx]));
      $display("INFO: %s: collar %0d.%0d %0d test reads, %0d writes, %0d signature compares, pair_na %0d",
               what, sessions[s].ctrl, k, sig_bus_reads[gidx], sig_bus_writes[gidx],
               sig_compares[gidx], sb.collars[gidx].tp == null ? 0 : sb.collars[gidx].tp.pair_na);
    end
  end
endtask

function bit only_signature(session_cfg session);
  foreach (session.pairs[p]) if (session.pairs[p].alg != ALG_SIGNATURE) return 1'b0;
  return 1'b1;
endfunction

// INT_STATUS TRANSP_FAIL and error_o after a run, then cleared
task check_transp_fail(bit expected, string what);
  logic [31:0] data;
  apb_regs.read(hub(HUB_INT_STATUS), data);
  tb_check(data[INT_TRANSP_FAIL] == expected,
           $sformatf("%s: INT_STATUS %h, TRANSP_FAIL expected %0d", what, data, expected));
  if (expected) tb_check(vif.error === 1'b1, $sformatf("%s: error_o low with TRANSP_FAIL set", what));
  apb_regs.write(hub(HUB_INT_STATUS), INT_STATUS_ALL);
  wait_cycles(4);
  tb_check(vif.error === 1'b0, $sformatf("%s: error_o high after INT_STATUS was cleared", what));
endtask

// ============================================================================
// Start
// ============================================================================

function void init_transparent();
  probe_enable = 1'b0;
  cross_watch = 1'b0;
  early_enable = 1'b0;
  sig_enable = 1'b0;
  sig_reset_model();
  foreach (sig_taken[g]) sig_taken[g] = 1'b0;
  sig_count_open();
  sig_rescan      = 1'b0;
  sig_grants_seen = 0;
endfunction

task start_transparent();
  fork
    probe_collar_ops();
    watch_crossing();
    watch_early_pause();
    watch_signature();
  join_none
endtask
