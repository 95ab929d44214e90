// ============================================================================
// tb_transparent_abort_tests.svh : transparent March faults and aborts
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

// ============================================================================
// Transparent schedule of one collar
// ============================================================================

// Scheduled test bus operation, offset from the first of the grant
typedef struct {
  longint      offset;
  bit          we;
  int unsigned addr;
  bit          flip;
  bit          origin;
  bit          test;
  int unsigned pair;
  int unsigned element;
  int unsigned step;
  bit          down;
  bit          col_fast;
  bit          finds;
  bit          leaves;
  bit          address_first;
  bit          address_last;
  bit          pass_first;
  bit          pass_last;
} plan_op_t;

plan_op_t plan_ops [$];

function automatic int unsigned plan_address(macro_geometry geo, bit col_fast, bit scramble,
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

function automatic bit plan_applies(macro_geometry geo, pair_cfg_t pair);
  if (pair.main_b && geo.port_type == PORT_SP) return 1'b0;
  return flip_mask(pair.bg, 4'(pair.intra_k), WIDTH_W'(geo.width)) != '0;
endfunction

// Prediction and test passes of the applicable pairs
function automatic void plan_collar(macro_geometry geo, session_cfg session);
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
function automatic int plan_find(bit test, int unsigned pair, int element, int unsigned step);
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
function automatic int unsigned plan_issued(longint first, longint last);
  int unsigned count;
  count = 0;
  while (count < plan_ops.size() && first + plan_ops[count].offset <= last) count++;
  return count;
endfunction

// ============================================================================
// Test bus and sideband probe of one collar
// ============================================================================

typedef struct {
  longint      cycle;
  bit          we;
  int unsigned addr;
  bit          transp;
  bit          origin;
  bit          invert;
} probe_op_t;

typedef struct {
  sno_sb_down_e kind;
  longint       cycle;
  sno_err_e     reason;
} probe_event_t;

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

initial probe_enable = 1'b0;

task automatic probe_collar(int unsigned ctrl, int unsigned local_index);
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

always @(posedge clk) begin
  sno_tbus_req_t bus;
  sno_sb_down_t  down;
  sno_sb_up_t    up;
  probe_op_t     op;
  probe_event_t  event_seen;
  bit            named;
  bit            functional;
  bit            open;
  if (rst_n === 1'b1 && probe_enable) begin
    bus   = dut.tbus_req[probe_ctrl];
    down  = dut.sb_down[probe_ctrl];
    up    = dut.sb_up[probe_ctrl];
    named = bus.own && int'(bus.collar) == probe_local;
    open  = probe_grant >= 0 && probe_result_taken < 0;

    // Sideband
    if (down.valid && dut.sb_down_ready[probe_ctrl]) begin
      if (down.kind == SB_GRANT && int'(down.collar) == probe_local) begin
        probe_grant = cycle;
        probe_content = new[sb.collars[probe_gidx].geo.depth];
        foreach (probe_content[a]) probe_content[a] = sb.collars[probe_gidx].mem.peek(a);
      end else if (open && (down.kind == SB_ABORT ||
                   (int'(down.collar) == probe_local &&
                    down.kind inside {SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR}))) begin
        event_seen.kind   = down.kind;
        event_seen.cycle  = cycle;
        event_seen.reason = down.reason;
        probe_events.push_back(event_seen);
      end
    end
    if (up.valid && up.kind == SB_RESULT && int'(up.collar) == probe_local && open) begin
      if (probe_result_shown < 0) probe_result_shown = cycle;
      if (dut.sb_up_ready[probe_ctrl]) begin
        probe_result_taken = cycle;
        probe_result       = up.result;
      end
    end

    // Test bus
    if (named && probe_grant >= 0) begin
      if (!probe_named_q) begin
        probe_own_rises++;
        if (probe_own_rise < 0) probe_own_rise = cycle;
      end
      probe_own_last = cycle;
      if (bus.op.en) begin
        op.cycle  = cycle;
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
    functional = (fn_req[probe_gidx].a.req && fn_rsp[probe_gidx].gnt_a) ||
                 (fn_req[probe_gidx].b.req && fn_rsp[probe_gidx].gnt_b);
    if (functional && named) probe_fn_owned++;
    if (functional && !named && probe_own_rise >= 0 && probe_fn_first < 0) probe_fn_first = cycle;
  end
end

// Words changed since the grant
function automatic int unsigned probe_changed(output string first);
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

function automatic int probe_first_event(bit aborts_only);
  foreach (probe_events[i]) begin
    if (!aborts_only || probe_events[i].kind inside {SB_ABORT, SB_ABORT_COLLAR}) return i;
  end
  return -1;
endfunction

// ============================================================================
// Trace against the schedule
// ============================================================================

function automatic string op_difference(probe_op_t seen, plan_op_t expected);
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
function automatic bit fit_cut(int unsigned cut, macro_geometry geo, bit scramble, longint first,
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

// ============================================================================
// Abort placement
// ============================================================================

typedef enum int {
  STOP_RUN_ABORT,
  STOP_WATCHDOG,
  STOP_QUIESCE,
  STOP_PAUSE_ABORT
} stop_kind_e;

typedef enum int {
  SPOT_PREDICT,
  SPOT_ORIGIN,
  SPOT_TEST
} spot_e;

// Where a stop landed, in cycles from the first operation of the grant
typedef struct {
  bit     valid;
  longint stop;
  int     cut;
  bit     sweep;
  longint sweep_read;
  longint result;
} stop_outcome_t;

// Stimulus to message, learnt from every run
longint      aim_latency [3] = '{12, 0, 3};
longint      aim_first_after_start = 40;
int unsigned stop_quiesce_timeout = 64;
int unsigned stop_pause_hold = 200;

function automatic bit stop_by_abort(stop_kind_e kind);
  return kind inside {STOP_RUN_ABORT, STOP_WATCHDOG};
endfunction

// Test bus cycles from the stop message to the first operation it holds back
function automatic longint stop_effect(stop_kind_e kind);
  return stop_by_abort(kind) ? ABORT_LAST_AFTER + 1 : PAUSE_HOLD_AFTER;
endfunction

function automatic int aim_index(stop_kind_e kind);
  case (kind)
    STOP_RUN_ABORT: return 0;
    STOP_WATCHDOG:  return 1;
    default:        return 2;
  endcase
endfunction

function automatic sno_err_e stop_reason(stop_kind_e kind);
  case (kind)
    STOP_WATCHDOG: return ERR_WATCHDOG;
    STOP_QUIESCE:  return ERR_QUIESCE_TIMEOUT;
    default:       return ERR_ABORTED;
  endcase
endfunction

function automatic string stop_name(stop_kind_e kind);
  case (kind)
    STOP_RUN_ABORT: return "RUN_ABORT";
    STOP_WATCHDOG:  return "watchdog";
    STOP_QUIESCE:   return "quiesce timeout";
    default:        return "PAUSE then RUN_ABORT";
  endcase
endfunction

function automatic string plan_where(int cut);
  if (cut < 0 || cut >= plan_ops.size()) return "after the last operation";
  return $sformatf("ahead of %s pass pair %0d element %0d step %0d %s of %0d",
                   plan_ops[cut].test ? "test" : "prediction", plan_ops[cut].pair,
                   plan_ops[cut].element, plan_ops[cut].step, plan_ops[cut].we ? "write" : "read",
                   plan_ops[cut].addr);
endfunction

// Origin read issued, first write not
function automatic bit cut_in_origin_gap(int cut);
  int head;
  if (cut <= 0 || cut >= plan_ops.size() || !plan_ops[cut].test || plan_ops[cut].address_first)
    return 1'b0;
  head = cut - 1;
  while (head > 0 && !plan_ops[head].address_first) head--;
  for (int i = head; i < cut; i++) if (plan_ops[i].we) return 1'b0;
  return 1'b1;
endfunction

// A transparent result leaves the table entry as it was, applied flag too
task automatic check_entry_kept(int unsigned gidx, logic [31:0] previous[4], string name);
  logic [31:0] after[4];
  read_repair_words(gidx, after);
  for (int w = 0; w < 4; w++) begin
    tb_check(after[w] == previous[w],
             $sformatf("%s: REPAIR word %0d is %h after the transparent run, was %h", name, w,
                       after[w], previous[w]));
  end
endtask

// Second RUN_ABORT and acknowledge change during the sweep
task automatic disturb_sweep(int unsigned back, int unsigned margin);
  longint limit;
  int     index;
  limit = cycle + 40000;
  index = probe_first_event(1'b1);
  while (index < 0 && cycle < limit) begin
    @(posedge clk);
    index = probe_first_event(1'b1);
  end
  if (index < 0) return;
  while (cycle < probe_events[index].cycle + margin) @(posedge clk);
  @(negedge clk);
  client_drop_back[probe_gidx] = back;
  if (quiesce_ack[probe_gidx]) client_drop_ack[probe_gidx] = 1'b1;
  apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << probe_ctrl));
endtask

// One aimed stop, checked in full. The first stop message fixes the cut: an
// abort lets the test bus run to m + 4, a PAUSE to m + 3.
task automatic stop_run(string name, session_cfg session, int unsigned local_index,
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
  limit = cycle + 200000;
  while (probe_ops.size() == 0 && cycle < limit) @(posedge clk);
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
    if (fire <= cycle) $display("INFO: %s: stimulus due at +%0d, sent late at +%0d", name,
                                fire - first, cycle - first);
    while (cycle < fire) @(posedge clk);
    fire = cycle;
    if (kind == STOP_RUN_ABORT) begin
      apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
    end else begin
      @(negedge clk);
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
    limit = cycle + 4000;
    while (probe_first_event(1'b0) < 0 && cycle < limit) @(posedge clk);
    wait_cycles(stop_pause_hold);
    apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
  end
  if (disturb) disturb_sweep(disturb_back, 4 * (geo.latency + 2) + 12);
  wait_done(apb_regs, 8'(1 << session.ctrl), 400000, 50);
  limit = cycle + 2000;
  while (!fn_done && cycle < limit) @(posedge clk);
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
task automatic stop_case(string name, session_cfg session, int unsigned local_index,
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

function automatic fault_desc_t random_fault(macro_geometry geo, fault_kind_e kind);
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

function automatic int unsigned fault_bit(macro_geometry geo, fault_desc_t desc);
  int unsigned addr;
  int unsigned bit_index;
  geo.cell_of(desc.row, desc.column, addr, bit_index);
  return bit_index;
endfunction

// ============================================================================
// Signature records and registers
// ============================================================================

// Signature records, counters and SIG registers against the model
task automatic check_signature_records(reg_layer regs, session_cfg session);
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
task automatic check_mismatch_verdicts(session_cfg session);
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

// ============================================================================
// Tests: faults
// ============================================================================

// Every fault class on two or more collars
task automatic test_transparent_fault_classes();
  session_cfg    sessions [$];
  session_cfg    session;
  pair_cfg_t     pairs    [2][$];
  int unsigned   picks    [4][$];
  fault_kind_e   planted  [MAX_COLLARS];
  fault_kind_e   kind;
  fault_desc_t   desc;
  macro_geometry geo;
  collar_track   track;
  word_t         flips;
  string         caught;
  int unsigned   gidx;
  int unsigned   slot;
  int unsigned   runs     [FAULT_INTERMITTENT+1];
  int unsigned   detected [FAULT_INTERMITTENT+1];
  int unsigned   bit_index;
  bit            theory;
  picks[0] = '{3, 6, 8, 14, 15};
  picks[1] = '{4, 6, 9, 11, 15};
  picks[2] = '{2, 5, 6, 9, 14};
  picks[3] = '{2, 6, 10, 11, 14};
  pairs[0] = '{make_pair(ALG_MATS_PLUS), make_pair(ALG_MARCH_CM, BG_SOLID, 1'b1),
               intra_pair(ALG_MARCH_SS, 1), intra_pair(ALG_MARCH_CM, 2)};
  pairs[1] = '{make_pair(ALG_MARCH_CM, BG_SOLID, 1'b0, 1'b1), intra_pair(ALG_MATS_PLUS, 3, 1'b1),
               make_pair(ALG_MARCH_SS), make_pair(ALG_MATS_PLUS)};
  foreach (runs[i]) begin
    runs[i]     = 0;
    detected[i] = 0;
  end
  apb_regs.lock(8'h0F);

  for (int round = 0; round < 2; round++) begin
    sessions.delete();
    slot = 0;
    for (int c = 0; c < NUM_CTRL && c < 4; c++) begin
      session             = new(c);
      session.mask        = '0;
      session.pairs       = pairs[round];
      session.scramble    = 1'($urandom_range(1));
      session.transparent = 1'b1;
      for (int i = 0; i < picks[c].size(); i++) begin
        gidx = sb.gidx_of(c, picks[c][i]);
        session.mask[picks[c][i]] = 1'b1;
        sb.collars[gidx].mem.clear_faults();
        sb.collars[gidx].mem.randomize_contents();
        planted[gidx] = fault_kind_e'((slot + 7 * round) % (int'(FAULT_INTERMITTENT) + 1));
        sb.collars[gidx].mem.add_fault(random_fault(sb.collars[gidx].geo, planted[gidx]));
        slot++;
      end
      sessions.push_back(session);
    end
    run_sessions(apb_regs, sessions, 1500000);

    foreach (sessions[s]) begin
      check_results(apb_regs, sessions[s]);
      check_mismatch_verdicts(sessions[s]);
      check_signature_records(apb_regs, sessions[s]);
      for (int k = 0; k < PER_CTRL; k++) begin
        if (!sessions[s].mask[k]) continue;
        gidx  = sb.gidx_of(sessions[s].ctrl, k);
        track = sb.collars[gidx];
        geo   = track.geo;
        desc  = track.mem.fault_list[0];
        if (track.tp == null) continue;
        caught = "";
        foreach (sessions[s].pairs[p]) caught = {caught, track.tp.mismatched[p] ? "1" : "0"};
        runs[planted[gidx]]++;
        if (track.result.verdict == VERDICT_FAIL) detected[planted[gidx]]++;
        $display("INFO: round %0d collar %0d.%0d %s at row %0d column %0d: pairs caught %s, verdict %s",
                 round, sessions[s].ctrl, k, planted[gidx].name(), desc.row, desc.column, caught,
                 track.result.verdict.name());

        // Stuck-at and transition cells against the flip masks
        if (planted[gidx] inside {FAULT_SA0, FAULT_SA1, FAULT_TF_UP, FAULT_TF_DOWN}) begin
          bit_index = fault_bit(geo, desc);
          foreach (sessions[s].pairs[p]) begin
            flips  = flip_mask(sessions[s].pairs[p].bg, 4'(sessions[s].pairs[p].intra_k),
                               WIDTH_W'(geo.width));
            theory = plan_applies(geo, sessions[s].pairs[p]) && flips[bit_index];
            tb_check(track.tp.mismatched[p] == theory,
                     $sformatf("collar %0d.%0d %s on IO %0d: pair %0d mismatch %0d, the flip mask gives %0d",
                               sessions[s].ctrl, k, planted[gidx].name(), bit_index, p,
                               track.tp.mismatched[p], theory));
          end
        end
        track.mem.clear_faults();
      end
    end
  end
  foreach (runs[i]) begin
    kind = fault_kind_e'(i);
    $display("MEASURE: %s: %0d of %0d transparent runs FAIL", kind.name(), detected[i], runs[i]);
    tb_check(runs[i] >= 2, $sformatf("%s planted on %0d collars", kind.name(), runs[i]));
  end
endtask

// More signature fails than the FIFO holds
task automatic test_transparent_fault_overflow();
  session_cfg    session;
  session_cfg    sessions [$];
  pair_cfg_t     pairs [$];
  macro_geometry geo;
  word_t         flips;
  int unsigned   locals[3];
  int unsigned   gidx;
  int unsigned   expected;
  int unsigned   total;
  bit            theory;
  locals = '{5, 11, 14};
  pairs  = '{make_pair(ALG_MATS_PLUS), make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b1),
             make_pair(ALG_MARCH_CM), intra_pair(ALG_MATS_PLUS, 1), intra_pair(ALG_MATS_PLUS, 2),
             intra_pair(ALG_MATS_PLUS, 3), intra_pair(ALG_MATS_PLUS, 4),
             intra_pair(ALG_MATS_PLUS, 5), make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b0, 1'b1),
             make_pair(ALG_MARCH_SS), make_pair(ALG_MATS_PLUS),
             make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b1), intra_pair(ALG_MARCH_CM, 1),
             make_pair(ALG_MATS_PLUS), intra_pair(ALG_MATS_PLUS, 1, 1'b1), make_pair(ALG_MARCH_CM)};
  apb_regs.lock(8'h04);
  session             = new(2);
  session.mask        = '0;
  session.pairs       = pairs;
  session.transparent = 1'b1;

  // Stuck cells on IO 5 and IO 2, so the intra-word pairs catch one or the other
  expected = 0;
  foreach (locals[i]) begin
    gidx = sb.gidx_of(2, locals[i]);
    geo  = sb.collars[gidx].geo;
    session.mask[locals[i]] = 1'b1;
    sb.collars[gidx].mem.randomize_contents();
    sb.collars[gidx].mem.clear_faults();
    sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA1, $urandom_range(geo.rows - 1),
                                            5 * geo.mux + $urandom_range(geo.mux - 1)));
    sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA0, $urandom_range(geo.rows - 1),
                                            2 * geo.mux + $urandom_range(geo.mux - 1)));
    foreach (pairs[p]) begin
      flips     = flip_mask(pairs[p].bg, 4'(pairs[p].intra_k), WIDTH_W'(geo.width));
      expected += plan_applies(geo, pairs[p]) && (flips[5] || flips[2]);
    end
  end
  tb_check(expected > FIFO_DEPTH, $sformatf("only %0d pairs can mismatch", expected));

  sessions = '{session};
  run_sessions(apb_regs, sessions, 1000000);
  check_results(apb_regs, session);
  check_mismatch_verdicts(session);
  total = 0;
  foreach (locals[i]) begin
    gidx = sb.gidx_of(2, locals[i]);
    geo  = sb.collars[gidx].geo;
    if (sb.collars[gidx].tp == null) continue;
    foreach (pairs[p]) begin
      flips  = flip_mask(pairs[p].bg, 4'(pairs[p].intra_k), WIDTH_W'(geo.width));
      theory = plan_applies(geo, pairs[p]) && (flips[5] || flips[2]);
      total += sb.collars[gidx].tp.mismatched[p];
      tb_check(sb.collars[gidx].tp.mismatched[p] == theory,
               $sformatf("collar 2.%0d pair %0d: mismatch %0d, the stuck IOs give %0d", locals[i], p,
                         sb.collars[gidx].tp.mismatched[p], theory));
    end
    sb.collars[gidx].mem.clear_faults();
  end
  $display("MEASURE: %0d mismatching pairs on controller 2, %0d expected", total, expected);
  check_signature_records(apb_regs, session);
endtask

// A cell that cannot fall from 1 to 0 fails whatever it holds at the grant.
// Held at 1 it keeps its word, and held at 0 it is left at 1.
task automatic test_transparent_falling_transition();
  session_cfg    session;
  session_cfg    sessions [$];
  macro_geometry geo;
  fault_desc_t   desc;
  word_t         word;
  string         name;
  int unsigned   ctrls  [4];
  int unsigned   locals [4];
  int unsigned   gidx;
  int unsigned   addr;
  int unsigned   bit_index;
  ctrls  = '{0, 2, 0, 3};
  locals = '{6, 2, 14, 11};
  apb_regs.lock(8'h0F);
  foreach (ctrls[i]) begin
    for (int value = 1; value >= 0; value--) begin
      gidx = sb.gidx_of(ctrls[i], locals[i]);
      geo  = sb.collars[gidx].geo;
      name = $sformatf("collar %0d.%0d with the cell at %0d", ctrls[i], locals[i], value);
      sb.collars[gidx].mem.clear_faults();
      sb.collars[gidx].mem.randomize_contents();
      desc = fault_at(FAULT_TF_DOWN, $urandom_range(geo.rows - 1),
                      $urandom_range(geo.width * geo.mux - 1));
      geo.cell_of(desc.row, desc.column, addr, bit_index);
      sb.collars[gidx].mem.set_main_bit(addr, bit_index, 1'(value));
      sb.collars[gidx].mem.add_fault(desc);
      session = one_transparent(ctrls[i], locals[i], '{make_pair(ALG_MATS_PLUS)});
      probe_collar(ctrls[i], locals[i]);
      sessions = '{session};
      run_sessions(apb_regs, sessions, 200000);
      probe_enable = 1'b0;
      check_results(apb_regs, session);
      tb_check(sb.collars[gidx].result_seen && sb.collars[gidx].result.verdict == VERDICT_FAIL,
               $sformatf("%s: verdict %s, expected FAIL", name, sb.collars[gidx].result.verdict.name()));
      tb_check(sb.collars[gidx].tp != null && sb.collars[gidx].tp.mismatched[0],
               $sformatf("%s: the model has no signature mismatch", name));
      check_signature_records(apb_regs, session);

      // Content after the run
      foreach (probe_content[a]) begin
        word = probe_content[a];
        if (a == addr) word[bit_index] = 1'b1;
        tb_check(sb.collars[gidx].mem.peek(a) == word,
                 $sformatf("%s: word %0d is %h after the run, expected %h", name, a,
                           sb.collars[gidx].mem.peek(a), word));
      end
      sb.collars[gidx].mem.clear_faults();
    end
  end
endtask

// ============================================================================
// Tests: aborts
// ============================================================================

// RUN_ABORT placements
task automatic test_transparent_abort_run();
  apb_regs.lock(8'h07);
  stop_case("collar 0.6 MATS+ prediction", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
            STOP_RUN_ABORT, SPOT_PREDICT, 0, 2, 40);
  stop_case("collar 0.6 MATS+ up element", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
            STOP_RUN_ABORT, SPOT_ORIGIN, 0, 1, 45);
  stop_case("collar 2.2 March C- up element", one_transparent(2, 2, '{make_pair(ALG_MARCH_CM)}), 2,
            STOP_RUN_ABORT, SPOT_ORIGIN, 0, 2, 100);
  stop_case("collar 0.14 MATS+ down element", one_transparent(0, 14, '{make_pair(ALG_MATS_PLUS)}),
            14, STOP_RUN_ABORT, SPOT_ORIGIN, 0, 2, 70);
  stop_case("collar 2.6 March C- down element on port b",
            one_transparent(2, 6, '{make_pair(ALG_MARCH_CM, BG_SOLID, 1'b0, 1'b1)}), 6,
            STOP_RUN_ABORT, SPOT_ORIGIN, 0, 4, 30);
  stop_case("collar 1.9 March SS column-fast down element",
            one_transparent(1, 9, '{make_pair(ALG_MARCH_SS, BG_SOLID, 1'b1)}), 9, STOP_RUN_ABORT,
            SPOT_ORIGIN, 0, 3, 77);
  stop_case("collar 0.14 March SS intra-word up element",
            one_transparent(0, 14, '{intra_pair(ALG_MARCH_SS, 2)}), 14, STOP_RUN_ABORT, SPOT_ORIGIN,
            0, 1, 150);
  stop_case("collar 0.6 MATS+ last element", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
            STOP_RUN_ABORT, SPOT_TEST, 0, 3, 64);
  stop_case("collar 2.2 second pair test pass",
            one_transparent(2, 2, '{intra_pair(ALG_MATS_PLUS, 1),
                                   make_pair(ALG_MARCH_CM, BG_SOLID, 1'b1)}),
            2, STOP_RUN_ABORT, SPOT_ORIGIN, 1, 3, 200);
endtask

// Watchdog placements
task automatic test_transparent_abort_watchdog();
  apb_regs.lock(8'h07);
  stop_case("collar 2.2 March C- prediction", one_transparent(2, 2, '{make_pair(ALG_MARCH_CM)}), 2,
            STOP_WATCHDOG, SPOT_PREDICT, 0, 3, 10);
  stop_case("collar 0.14 March C- down element", one_transparent(0, 14, '{make_pair(ALG_MARCH_CM)}),
            14, STOP_WATCHDOG, SPOT_ORIGIN, 0, 3, 120);
  stop_case("collar 0.6 MATS+ column-fast up element",
            one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS, BG_SOLID, 1'b1)}), 6, STOP_WATCHDOG,
            SPOT_ORIGIN, 0, 1, 90);
  stop_case("collar 1.9 MATS+ down element", one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)}), 9,
            STOP_WATCHDOG, SPOT_ORIGIN, 0, 2, 11);
  apb_regs.read_check(hub(HUB_WATCHDOG), 32'h0, "WATCHDOG after the runs");
endtask

// Acknowledge drops ended by the timeout or by RUN_ABORT
task automatic test_transparent_abort_quiesce();
  session_cfg session;
  apb_regs.lock(8'h07);
  stop_quiesce_timeout = 64;
  stop_case("collar 0.6 MATS+ prediction", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
            STOP_QUIESCE, SPOT_PREDICT, 0, 1, 80);
  stop_case("collar 0.6 MATS+ up element", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
            STOP_QUIESCE, SPOT_ORIGIN, 0, 1, 33);
  stop_case("collar 1.9 March C- down element", one_transparent(1, 9, '{make_pair(ALG_MARCH_CM)}),
            9, STOP_QUIESCE, SPOT_ORIGIN, 0, 4, 140);
  session      = one_transparent(2, 2, '{make_pair(ALG_MARCH_SS, BG_SOLID, 1'b1)});
  session.mask = 16'h0024;
  stop_case("collar 2.2 March SS column-fast, then collar 2.5", session, 2, STOP_QUIESCE,
            SPOT_ORIGIN, 0, 2, 60);

  // Timeout long after the PAUSE
  stop_quiesce_timeout = 400;
  stop_case("collar 0.14 MATS+ down element, long PAUSE",
            one_transparent(0, 14, '{make_pair(ALG_MATS_PLUS)}), 14, STOP_QUIESCE, SPOT_ORIGIN, 0,
            2, 200);
  stop_quiesce_timeout = 64;

  // RUN_ABORT while the PAUSE holds
  stop_case("collar 2.2 March C- up element", one_transparent(2, 2, '{make_pair(ALG_MARCH_CM)}), 2,
            STOP_PAUSE_ABORT, SPOT_ORIGIN, 0, 1, 180);
  stop_case("collar 0.14 March SS down element",
            one_transparent(0, 14, '{make_pair(ALG_MARCH_SS)}), 14, STOP_PAUSE_ABORT, SPOT_ORIGIN,
            0, 4, 12);
  stop_case("collar 1.9 MATS+ prediction", one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)}), 9,
            STOP_PAUSE_ABORT, SPOT_PREDICT, 0, 3, 20);
endtask

// Aborts and acknowledge changes during the sweep
task automatic test_transparent_abort_sweep();
  apb_regs.lock(8'h07);
  stop_case("collar 0.6 MATS+ prediction", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
            STOP_RUN_ABORT, SPOT_PREDICT, 0, 2, 60);
  stop_case("collar 0.6 MATS+ prediction", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
            STOP_QUIESCE, SPOT_PREDICT, 0, 3, 30);
  stop_case("collar 0.6 MATS+ up element", one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS)}), 6,
            STOP_RUN_ABORT, SPOT_ORIGIN, 0, 1, 50, 1'b1, 0);
  stop_case("collar 2.2 March C- down element", one_transparent(2, 2, '{make_pair(ALG_MARCH_CM)}),
            2, STOP_WATCHDOG, SPOT_ORIGIN, 0, 3, 90, 1'b1, 40);
  stop_case("collar 0.14 March SS up element", one_transparent(0, 14, '{make_pair(ALG_MARCH_SS)}),
            14, STOP_QUIESCE, SPOT_ORIGIN, 0, 2, 100, 1'b1, 40);
  stop_case("collar 1.9 March C- column-fast down element",
            one_transparent(1, 9, '{make_pair(ALG_MARCH_CM, BG_SOLID, 1'b1)}), 9, STOP_PAUSE_ABORT,
            SPOT_ORIGIN, 0, 4, 160, 1'b1, 30);
endtask

// Stop aimed at the first operation of the second pair
task automatic pair_boundary(session_cfg session, stop_kind_e kind, int second);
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

// Aborts across the end of the first pair
task automatic test_transparent_abort_pairs();
  session_cfg    session;
  stop_outcome_t outcome;
  int            last;
  int            second;
  int            late_sweep;
  int            early_none;
  int            between;
  string         name;
  apb_regs.lock(8'h01);
  session = one_transparent(0, 6, '{make_pair(ALG_MATS_PLUS), intra_pair(ALG_MATS_PLUS, 1)});
  plan_collar(sb.collars[sb.gidx_of(0, 6)].geo, session);
  last       = plan_find(1'b1, 0, -1, 0);
  second     = last + 1;
  late_sweep = -1;
  early_none = 32'h7FFF_FFFF;
  between    = 0;

  // Latency run
  stop_run("collar 0.6 pair 0 test pass", session, 6, STOP_RUN_ABORT, plan_ops[last].offset - 60,
           1'b0, 0, outcome);
  for (int delta = -4; delta <= 3; delta++) begin
    name = $sformatf("collar 0.6 end of pair 0, aimed %0d", delta);
    stop_run(name, session, 6, STOP_RUN_ABORT, plan_ops[second].offset + delta, 1'b0, 0, outcome);
    if (!outcome.valid) continue;
    $display("INFO: %s: %0d operations issued past the end of pair 0, sweep %0d", name,
             outcome.cut - second, outcome.sweep);
    if (outcome.sweep && outcome.cut > late_sweep) late_sweep = outcome.cut;
    if (!outcome.sweep && outcome.cut < early_none) early_none = outcome.cut;
    if (!outcome.sweep && outcome.cut == second) between++;
    tb_check(outcome.sweep == (outcome.cut < second),
             $sformatf("%s: sweep %0d with the abort %s", name, outcome.sweep,
                       plan_where(outcome.cut)));
  end
  $display("MEASURE: latest cut with a sweep %0d, earliest without %0d, pair 1 starts at %0d, %0d runs stopped between the pairs",
           late_sweep, early_none, second, between);
  tb_check(late_sweep < early_none, "an abort with a sweep came after one without");
  tb_check(between > 0, "no abort landed between the pairs");

  // Watchdog and quiesce timeout, latency first
  stop_case("collar 0.6 pair 0 prediction", session, 6, STOP_WATCHDOG, SPOT_PREDICT, 0, 2, 40);
  pair_boundary(session, STOP_WATCHDOG, second);
  stop_case("collar 0.6 pair 0 prediction", session, 6, STOP_QUIESCE, SPOT_PREDICT, 0, 2, 40);
  pair_boundary(session, STOP_QUIESCE, second);
endtask

`TB_TEST(transparent_fault_classes)
`TB_TEST(transparent_fault_overflow)
`TB_TEST(transparent_falling_transition)
`TB_TEST(transparent_abort_run)
`TB_TEST(transparent_abort_watchdog)
`TB_TEST(transparent_abort_quiesce)
`TB_TEST(transparent_abort_sweep)
`TB_TEST(transparent_abort_pairs)

`endif
