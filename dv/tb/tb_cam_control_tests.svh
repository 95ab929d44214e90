// ============================================================================
// tb_cam_control_tests.svh : stops, pauses, aborts and resets in CAM-ML
// ============================================================================

// ============================================================================
// CAM-ML plan and trace
// ============================================================================

typedef struct {
  bit            write;
  int unsigned   index;
  word_t         word;
  bit            valid;
  sno_cam_mode_e mode;
  bit            flip;
  bit            complement;
  int unsigned   element;
  int unsigned   op;
  int unsigned   pair;
  int unsigned   step;
} cam_plan_step_t;

typedef struct {
  longint            cycle;
  bit                write;
  int unsigned       entry;
  logic [DATA_W-1:0] word;
  logic              valid;
} cam_port_op_t;

typedef struct {
  longint    cycle;
  bit        write;
  int        addr;
  sno_desc_t desc;
} cam_bus_op_t;

typedef struct {
  longint       cycle;
  sno_sb_down_e kind;
  sno_err_e     reason;
} cam_message_t;

typedef enum int {
  CAM_STOP_RUN_ABORT,
  CAM_STOP_WATCHDOG,
  CAM_STOP_QUIESCE
} cam_stop_e;

// What the test does once the invalidate sweep has started
typedef enum int {
  CAM_SWEEP_QUIET,
  CAM_SWEEP_PAUSE,
  CAM_SWEEP_ABORT,
  CAM_SWEEP_ACK_BACK
} cam_sweep_event_e;

class cam_control_env extends tb_env;

  // Trace of the collar under watch, restarted by each GRANT
  bit             cam_on;
  int unsigned    cam_gidx;
  int unsigned    cam_ctrl;
  int unsigned    cam_local;
  cam_port_op_t   cam_port     [$];
  cam_bus_op_t    cam_bus      [$];
  cam_message_t   cam_messages [$];
  cam_plan_step_t cam_current  [$];
  longint         cam_unowned  [$];
  longint         cam_ack_rise [$];
  longint         cam_ack_fall [$];
  longint         cam_grant;
  longint         cam_own;
  longint         cam_result;
  sno_result_t    cam_result_value;
  int unsigned    cam_fn_grants;
  int unsigned    cam_double_ops;
  logic           cam_ack_q;

  // Cycles from RUN_START to the first CAM operation, for the watchdog aim
  longint         cam_first_offset;
  int             cam_lead [3];

  function new();
    super.new();
    cam_on           = 1'b0;
    cam_first_offset = -1;
    cam_lead         = '{10, 10, 10};
  endfunction

  // ==========================================================================
  // Plan
  // ==========================================================================

  function int unsigned cam_entries(int unsigned gidx);
    return int'(CFG.collar[gidx].depth);
  endfunction

  function int unsigned cam_width(int unsigned gidx);
    return int'(CFG.collar[gidx].width);
  endfunction

  function word_t cam_mask(int unsigned width);
    word_t mask;
    mask = '0;
    for (int b = 0; b < int'(width); b++) mask[b] = 1'b1;
    return mask;
  endfunction

  // Background word of run p: 0101..., 1010..., zeros, ones
  function word_t cam_word(int unsigned pair, int unsigned width);
    word_t word;
    word = '0;
    for (int b = 0; b < int'(width); b++) begin
      case (pair)
        0:       word[b] = b[0];
        1:       word[b] = !b[0];
        2:       word[b] = 1'b0;
        default: word[b] = 1'b1;
      endcase
    end
    return word;
  endfunction

  function cam_plan_step_t cam_write(int unsigned entry, word_t word, bit valid, bit complement,
                                int unsigned element, int unsigned pair);
    cam_plan_step_t step;
    step.write      = 1'b1;
    step.index      = entry;
    step.word       = word;
    step.valid      = valid;
    step.mode       = CAM_NONE;
    step.flip       = 1'b0;
    step.complement = complement;
    step.element    = element;
    step.op         = 0;
    step.pair       = pair;
    step.step       = entry;
    return step;
  endfunction

  // LOW(-1) and HIGH(n) go out as NONE with the loop index in the address
  function cam_plan_step_t cam_search(sno_cam_mode_e mode, int index, word_t key, bit complement,
                                 int unsigned element, int unsigned op, int unsigned pair,
                                 int unsigned step_index, int unsigned n);
    cam_plan_step_t step;
    step.write      = 1'b0;
    step.index      = index < 0 ? 0 : int'(index);
    step.word       = key;
    step.valid      = 1'b0;
    step.mode       = mode;
    step.flip       = 1'b0;
    step.complement = complement;
    step.element    = element;
    step.op         = op;
    step.pair       = pair;
    step.step       = step_index;
    if ((mode == CAM_LOW && index < 0) || (mode == CAM_HIGH && index >= int'(n))) begin
      step.mode  = CAM_NONE;
      step.index = step_index;
    end
    return step;
  endfunction

  function void cam_plan(int unsigned n, int unsigned width, ref cam_plan_step_t plan[$]);
    word_t word;
    word_t other;
    plan.delete();
    for (int unsigned pair = 0; pair < 4; pair++) begin
      word  = cam_word(pair, width);
      other = word ^ cam_mask(width);

      // M1 to M3
      for (int i = 0; i < int'(n); i++) plan.push_back(cam_write(i, word, 1'b1, 1'b0, 0, pair));
      plan.push_back(cam_search(CAM_ALL, 0, word, 1'b0, 1, 0, pair, 0, n));
      for (int b = 0; b < int'(width); b++) begin
        cam_plan_step_t step;
        step      = cam_search(CAM_NONE, b, word ^ (word_t'(1) << b), 1'b0, 2, 0, pair, b, n);
        step.flip = 1'b1;
        plan.push_back(step);
      end
      if (pair < 2) continue;

      // M4 to M6 of the solid words
      for (int i = 0; i < int'(n); i++) begin
        plan.push_back(cam_write(i, other, 1'b1, 1'b1, 3, pair));
        plan.push_back(cam_search(CAM_LOW, i, other, 1'b1, 3, 1, pair, i, n));
        plan.push_back(cam_search(CAM_HIGH, i + 1, word, 1'b0, 3, 2, pair, i, n));
      end
      for (int i = int'(n) - 1; i >= 0; i--) begin
        plan.push_back(cam_write(i, word, 1'b1, 1'b0, 4, pair));
        plan.push_back(cam_search(CAM_HIGH, i, word, 1'b0, 4, 1, pair, i, n));
        plan.push_back(cam_search(CAM_LOW, i - 1, other, 1'b1, 4, 2, pair, i, n));
      end
      for (int i = 0; i < int'(n); i++) begin
        cam_plan_step_t step;
        step    = cam_write(i, word, 1'b0, 1'b0, 5, pair);
        step.op = 0;
        plan.push_back(step);
        step    = cam_search(CAM_HIGH, i + 1, word, 1'b0, 5, 1, pair, i, n);
        plan.push_back(step);
      end
    end
  endfunction

  // First step of an element in a run
  function int cam_find(cam_plan_step_t plan[$], int unsigned pair, int unsigned element);
    foreach (plan[j]) if (plan[j].pair == pair && plan[j].element == element) return j;
    tb_fail($sformatf("CAM-ML plan has no element M%0d in run %0d", element + 1, pair));
    return 0;
  endfunction

  function int unsigned cam_element_length(cam_plan_step_t plan[$], int unsigned pair,
                                           int unsigned element);
    int unsigned count;
    count = 0;
    foreach (plan[j]) count += plan[j].pair == pair && plan[j].element == element;
    return count;
  endfunction

  function string cam_where(cam_plan_step_t plan[$], int index);
    if (index < 0) return "before the first operation";
    if (index >= plan.size()) return $sformatf("after the last of %0d operations", plan.size());
    return $sformatf("operation %0d (run %0d M%0d op %0d step %0d)", index, plan[index].pair,
                     plan[index].element + 1, plan[index].op, plan[index].step);
  endfunction

  // ==========================================================================
  // Trace
  // ==========================================================================

  function void cam_clear();
    cam_port.delete();
    cam_bus.delete();
    cam_messages.delete();
    cam_unowned.delete();
    cam_ack_rise.delete();
    cam_ack_fall.delete();
    cam_grant      = -1;
    cam_own        = -1;
    cam_result     = -1;
    cam_fn_grants  = 0;
    cam_double_ops = 0;
  endfunction

  task cam_watch(int unsigned gidx);
    cam_gidx  = gidx;
    cam_ctrl  = gidx / PER_CTRL;
    cam_local = gidx % PER_CTRL;
    cam_clear();
    if (!cam_on) begin
      cam_on = 1'b1;
      fork
        cam_monitor();
      join_none
    end
  endtask

  task cam_monitor();
    sno_sb_down_t  down;
    sno_sb_up_t    up;
    sno_tbus_req_t bus;
    sno_tbus_rsp_t response;
    sno_cam_req_t  port;
    cam_port_op_t  seen;
    cam_bus_op_t   issued;
    cam_message_t  message;
    bit            functional;
    bit            open;
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) continue;
      down     = vif.sb_down[cam_ctrl];
      up       = vif.sb_up[cam_ctrl];
      bus      = vif.tbus_req[cam_ctrl];
      response = vif.tbus_rsp[cam_ctrl];
      port     = vif.mem_req[cam_gidx].cam;

      // Sideband
      if (down.valid && vif.sb_down_ready[cam_ctrl]) begin
        if (down.kind == SB_GRANT && int'(down.collar) == cam_local) begin
          cam_clear();
          cam_grant = vif.cycle;
        end else if (down.kind == SB_ABORT ||
                     (int'(down.collar) == cam_local &&
                      down.kind inside {SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR})) begin
          message.cycle  = vif.cycle;
          message.kind   = down.kind;
          message.reason = down.reason;
          if (cam_grant >= 0 && cam_result < 0) cam_messages.push_back(message);
        end
      end
      if (up.valid && vif.sb_up_ready[cam_ctrl] && up.kind == SB_RESULT &&
          int'(up.collar) == cam_local && cam_grant >= 0 && cam_result < 0) begin
        cam_result       = vif.cycle;
        cam_result_value = up.result;
      end
      open = cam_grant >= 0 && cam_result < 0;

      // Test bus
      if (bus.own && int'(bus.collar) == cam_local) begin
        if (response.own_gnt && cam_own < 0 && open) cam_own = vif.cycle;
        if (bus.op.en) begin
          issued.cycle = vif.cycle;
          issued.write = bus.op.we;
          issued.addr  = int'(bus.op.addr);
          issued.desc  = bus.op.desc;
          cam_bus.push_back(issued);
        end
      end

      // Macro port
      functional = (vif.fn_req[cam_gidx].cam.we && vif.fn_rsp[cam_gidx].gnt_a) ||
                   (vif.fn_req[cam_gidx].cam.se && vif.fn_rsp[cam_gidx].gnt_b);
      if (functional && open) cam_fn_grants++;
      if (!functional && (port.we || port.se)) begin
        if (port.we && port.se) cam_double_ops++;
        seen.cycle = vif.cycle;
        seen.write = port.we;
        seen.entry = int'(port.entry);
        seen.word  = port.we ? port.word : port.key;
        seen.valid = port.valid;
        cam_port.push_back(seen);
      end
      if (cam_own >= 0 && open && vif.owned[cam_gidx] !== 1'b1) cam_unowned.push_back(vif.cycle);

      // Quiesce acknowledge
      if (vif.quiesce_ack[cam_gidx] === 1'b1 && cam_ack_q === 1'b0) cam_ack_rise.push_back(vif.cycle);
      if (vif.quiesce_ack[cam_gidx] === 1'b0 && cam_ack_q === 1'b1) cam_ack_fall.push_back(vif.cycle);
      cam_ack_q = vif.quiesce_ack[cam_gidx];
    end
  endtask

  task cam_wait_bus(int unsigned count, string what);
    longint limit;
    limit = vif.cycle + 200000;
    while (cam_bus.size() < count && cam_result < 0 && vif.cycle < limit) @(posedge vif.clk);
    tb_check(cam_bus.size() >= count, $sformatf("%s: %0d of %0d CAM operations issued", what,
                                                 cam_bus.size(), count));
  endtask

  // First operation off the plan, when it is a write with the valid bit
  // clear after an abort message. M6 writes entries invalid too, so the
  // plan tells them from the sweep.
  function int cam_sweep_start();
    int abort_index;
    abort_index = cam_first_message(SB_ABORT, SB_ABORT_COLLAR);
    if (abort_index < 0) return -1;
    foreach (cam_bus[j]) begin
      if (j < cam_current.size() && cam_bus_matches(cam_bus[j], cam_current[j])) continue;
      if (cam_bus[j].cycle > cam_messages[abort_index].cycle && cam_bus[j].write &&
          !cam_bus[j].desc.cam_valid)
        return j;
      return -1;
    end
    return -1;
  endfunction

  task cam_wait_sweep(string what);
    longint limit;
    limit = vif.cycle + 20000;
    while (cam_sweep_start() < 0 && cam_result < 0 && vif.cycle < limit) @(posedge vif.clk);
    tb_check(cam_sweep_start() >= 0, $sformatf("%s: no invalidate sweep started", what));
  endtask

  function int cam_first_message(sno_sb_down_e kind, sno_sb_down_e other);
    foreach (cam_messages[i]) begin
      if (cam_messages[i].kind == kind || cam_messages[i].kind == other) return i;
    end
    return -1;
  endfunction

  function int unsigned cam_count_messages(sno_sb_down_e kind, longint from, longint to);
    int unsigned count;
    count = 0;
    foreach (cam_messages[i]) begin
      count += cam_messages[i].kind == kind && cam_messages[i].cycle >= from &&
               cam_messages[i].cycle <= to;
    end
    return count;
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================

  function bit cam_port_matches(cam_port_op_t seen, cam_plan_step_t step);
    if (seen.write != step.write) return 1'b0;
    if (!step.write) return seen.word === step.word;
    return seen.entry == step.index && seen.word === step.word && seen.valid === step.valid;
  endfunction

  function string cam_port_string(cam_port_op_t seen);
    if (!seen.write) return $sformatf("search key %h at %0d", seen.word, seen.cycle);
    return $sformatf("write entry %0d word %h valid %b at %0d", seen.entry, seen.word, seen.valid,
                     seen.cycle);
  endfunction

  function string cam_step_string(cam_plan_step_t step);
    if (!step.write) return $sformatf("search key %h", step.word);
    return $sformatf("write entry %0d word %h valid %b", step.index, step.word, step.valid);
  endfunction

  // Descriptor of the word of run p, or of its complement
  function bit cam_desc_matches(sno_desc_t desc, int unsigned pair, bit complement);
    bit invert;
    invert = (pair == 1 || pair == 3) ^ complement;
    if (desc.invert != invert) return 1'b0;
    if (pair < 2) return desc.bg == BG_INTRA && desc.intra_k == 4'd1;
    return desc.bg == BG_SOLID;
  endfunction

  function bit cam_bus_matches(cam_bus_op_t issued, cam_plan_step_t step);
    if (issued.write != step.write || issued.addr != int'(step.index)) return 1'b0;
    if (!cam_desc_matches(issued.desc, step.pair, step.complement)) return 1'b0;
    if (step.write) return issued.desc.cam_valid == step.valid;
    return issued.desc.cam_mode == step.mode && issued.desc.cam_flip == step.flip;
  endfunction

  // Number of leading operations at the macro port that follow the plan
  function int unsigned cam_prefix(cam_plan_step_t plan[$]);
    int unsigned count;
    count = 0;
    while (count < cam_port.size() && count < plan.size() &&
           cam_port_matches(cam_port[count], plan[count])) count++;
    return count;
  endfunction

  // Test bus and macro port carry the same operations, and the bus fields
  // follow the plan for the first count of them
  function void cam_check_bus(string name, cam_plan_step_t plan[$], int unsigned count);
    int unsigned wrong;
    wrong = 0;
    tb_check(cam_bus.size() == cam_port.size(),
             $sformatf("%s: %0d operations on the test bus, %0d at the macro", name, cam_bus.size(),
                       cam_port.size()));
    for (int j = 0; j < int'(count) && j < cam_bus.size() && j < plan.size(); j++) begin
      if (!cam_bus_matches(cam_bus[j], plan[j])) begin
        if (wrong < 4) begin
          tb_fail($sformatf("%s: test bus operation %0d we %b addr %0d valid %b mode %0d flip %b bg %0d k %0d invert %b, plan has %s",
                            name, j, cam_bus[j].write, cam_bus[j].addr,
                            cam_bus[j].desc.cam_valid, cam_bus[j].desc.cam_mode,
                            cam_bus[j].desc.cam_flip, cam_bus[j].desc.bg,
                            cam_bus[j].desc.intra_k, cam_bus[j].desc.invert,
                            cam_where(plan, j)));
        end
        wrong++;
      end
    end
    tb_check(wrong == 0, $sformatf("%s: %0d test bus operations off the plan", name, wrong));
  endfunction

  function void cam_check_whole(string name, cam_plan_step_t plan[$]);
    int unsigned count;
    count = cam_prefix(plan);
    if (count < cam_port.size() && count < plan.size()) begin
      tb_fail($sformatf("%s: macro operation %0d is %s, the plan has %s at %s", name, count,
                        cam_port_string(cam_port[count]), cam_step_string(plan[count]),
                        cam_where(plan, count)));
    end
    tb_check(count == plan.size() && cam_port.size() == plan.size(),
             $sformatf("%s: %0d macro operations, %0d follow the plan of %0d", name,
                       cam_port.size(), count, plan.size()));
    cam_check_bus(name, plan, plan.size());
    tb_check(cam_double_ops == 0, $sformatf("%s: %0d cycles with a write and a search", name,
                                            cam_double_ops));
  endfunction

  // The collar is owned from own_gnt to its last operation
  function void cam_check_owned(string name);
    longint last;
    int unsigned gaps;
    last = cam_port.size() != 0 ? cam_port[cam_port.size()-1].cycle : cam_result;
    gaps = 0;
    foreach (cam_unowned[i]) gaps += cam_unowned[i] <= last;
    tb_check(cam_own >= 0, $sformatf("%s: no own_gnt for the CAM collar", name));
    tb_check(gaps == 0, $sformatf("%s: collar not owned in %0d cycles before its last operation",
                                  name, gaps));
    tb_check(cam_fn_grants == 0, $sformatf("%s: %0d functional grants while tested", name,
                                           cam_fn_grants));
  endfunction

  // RESULT register and sideband result of a CAM collar
  task cam_check_result(string name, int unsigned gidx, sno_verdict_e verdict, sno_err_e error);
    logic [31:0] data;
    logic [31:0] expected;
    int unsigned ctrl;
    int unsigned local_index;
    ctrl        = gidx / PER_CTRL;
    local_index = gidx % PER_CTRL;
    apb_regs.read(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * local_index)), data);
    expected      = '0;
    expected[2:0] = verdict;
    expected[4:3] = BIRA_NONE;
    expected[8:5] = error;
    tb_check(data[14:0] == expected[14:0],
             $sformatf("%s: CAM RESULT register %h, expected %h (verdict %s, BIRA NONE, error %s)",
                       name, data, expected, verdict.name(), error.name()));
    if (gidx == cam_gidx) begin
      tb_check(cam_result >= 0, $sformatf("%s: no RESULT of the CAM collar on the sideband", name));
      tb_check(cam_result_value.verdict == verdict && cam_result_value.error == error &&
               cam_result_value.bira == BIRA_NONE,
               $sformatf("%s: sideband RESULT verdict %s error %s BIRA %s", name,
                         cam_result_value.verdict.name(), cam_result_value.error.name(),
                         cam_result_value.bira.name()));
    end
  endtask

  task cam_read_entry(int unsigned gidx, output logic [31:0] words[4]);
    for (int w = 0; w < 4; w++) apb_regs.read(hub(HUB_REPAIR_BASE + 12'(16 * gidx + 4 * w)), words[w]);
  endtask

  task cam_check_entry(string name, int unsigned gidx, logic [31:0] saved[4]);
    logic [31:0] after[4];
    cam_read_entry(gidx, after);
    for (int w = 0; w < 4; w++) begin
      tb_check(after[w] == saved[w], $sformatf("%s: repair entry word %0d of the CAM %h, was %h",
                                                name, w, after[w], saved[w]));
    end
  endtask

  // ==========================================================================
  // Sessions
  // ==========================================================================

  function session_cfg cam_session(int unsigned gidx, int unsigned count = 1);
    session_cfg session;
    session      = one_collar(gidx / PER_CTRL, gidx % PER_CTRL, '{make_pair(ALG_MARCH_CM)});
    session.mask = 16'(((1 << count) - 1) << (gidx % PER_CTRL));
    return session;
  endfunction

  function int unsigned cam_by_entries(int unsigned entries);
    for (int g = 0; g < N; g++) begin
      if (CFG.collar[g].port_type == PORT_CAM && int'(CFG.collar[g].depth) == entries) return g;
    end
    tb_fail($sformatf("the build has no CAM collar of %0d entries", entries));
    return 0;
  endfunction

  // A clean run of the collar, which also gives the cycles from RUN_START to
  // its first operation
  task cam_clean_run(string name, int unsigned gidx);
    session_cfg     session;
    cam_plan_step_t plan [$];
    longint         started;
    cam_plan(cam_entries(gidx), cam_width(gidx), plan);
    session = cam_session(gidx);
    cam_watch(gidx);
    configure(apb_regs, session);
    sb.expect_session(session);
    apb_regs.write(hub(HUB_RUN_START), 32'(1 << session.ctrl));
    started = vif.cycle;
    wait_done(apb_regs, 8'(1 << session.ctrl), 200000, 100);
    if (cam_bus.size() != 0) cam_first_offset = cam_bus[0].cycle - started;
    cam_check_whole(name, plan);
    cam_check_owned(name);
    cam_check_result(name, gidx, VERDICT_PASS, ERR_NONE);
    check_results(apb_regs, session);
    check_fifo(apb_regs, session.ctrl);
    $display("INFO: %s: %0d operations, first %0d cycles after RUN_START, grant to result %0d cycles",
             name, cam_port.size(), cam_first_offset, cam_result - cam_grant);
  endtask

  // ==========================================================================
  // Abort inside CAM-ML
  // ==========================================================================

  function int unsigned cam_aim(cam_plan_step_t plan[$], int unsigned pair, int unsigned element);
    return cam_find(plan, pair, element) + cam_element_length(plan, pair, element) / 2;
  endfunction

  function sno_err_e cam_reason(cam_stop_e kind);
    case (kind)
      CAM_STOP_WATCHDOG: return ERR_WATCHDOG;
      CAM_STOP_QUIESCE:  return ERR_QUIESCE_TIMEOUT;
      default:           return ERR_ABORTED;
    endcase
  endfunction

  // One abort of the given kind aimed at the middle of element M(element+1)
  // of run pair, then an event during the invalidate sweep. Collars after
  // the aborted one in count are run by the same session.
  task cam_abort_case(string name, int unsigned gidx, cam_stop_e kind, int unsigned pair,
                      int unsigned element, cam_sweep_event_e sweep_event = CAM_SWEEP_QUIET,
                      int unsigned count = 1);
    session_cfg     session;
    cam_plan_step_t plan  [$];
    logic [31:0]    saved [4];
    logic [31:0]    data;
    int unsigned    n;
    int unsigned    width;
    int unsigned    aim;
    int unsigned    fired_at;
    int unsigned    ack_back;
    bit             ended;
    n     = cam_entries(gidx);
    ended = kind != CAM_STOP_QUIESCE || sweep_event == CAM_SWEEP_ABORT;
    width = cam_width(gidx);
    cam_plan(n, width, plan);
    cam_current = plan;
    aim         = cam_aim(plan, pair, element);
    cam_read_entry(gidx, saved);
    session = cam_session(gidx, count);

    // Hub registers of the stop
    if (kind == CAM_STOP_WATCHDOG) begin
      if (cam_first_offset < 0) begin
        tb_fail($sformatf("%s: no clean run to aim the watchdog", name));
        return;
      end
      apb_regs.write(hub(HUB_WATCHDOG), 32'(cam_first_offset + longint'(aim) - longint'(cam_lead[kind])));
    end
    if (kind == CAM_STOP_QUIESCE) apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'd64);

    // Start, then the stimulus
    cam_watch(gidx);
    configure(apb_regs, session);
    sb.expect_session(session);
    apb_regs.write(hub(HUB_RUN_START), 32'(1 << session.ctrl));
    fired_at = int'(aim) - cam_lead[kind];
    if (kind != CAM_STOP_WATCHDOG) begin
      cam_wait_bus(fired_at, name);
      fired_at = cam_bus.size();
      if (kind == CAM_STOP_RUN_ABORT) begin
        apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
      end else begin
        // For CAM_SWEEP_ACK_BACK the acknowledge returns long after the
        // timeout of 64 cycles, in the middle of the sweep
        ack_back = sweep_event == CAM_SWEEP_ACK_BACK ? 64 + 12 + n / 2 : 0;
        @(negedge vif.clk);
        client_drop_back[gidx] = ack_back;
        client_drop_ack[gidx]  = 1'b1;
      end
    end

    // Event during the sweep
    cam_wait_sweep(name);
    case (sweep_event)
      CAM_SWEEP_PAUSE: begin
        if (vif.quiesce_ack[gidx] === 1'b1) begin
          @(negedge vif.clk);
          client_drop_back[gidx] = 6;
          client_drop_ack[gidx]  = 1'b1;
        end else begin
          tb_fail($sformatf("%s: acknowledge already low when the sweep started", name));
        end
      end
      CAM_SWEEP_ABORT: apb_regs.write(hub(HUB_RUN_ABORT), 32'(1 << session.ctrl));
      default: ;
    endcase

    wait_done(apb_regs, 8'(1 << session.ctrl), 400000, 50);
    client_drop_ack[gidx]  = 1'b0;
    client_drop_back[gidx] = 0;
    if (kind == CAM_STOP_WATCHDOG) apb_regs.write(hub(HUB_WATCHDOG), 32'h0);
    apb_regs.write(hub(HUB_QUIESCE_TIMEOUT), 32'(QUIESCE_TIMEOUT_RESET));
    apb_regs.write(hub(HUB_INT_STATUS), 32'h7F);

    cam_check_abort(name, plan, kind, pair, element, sweep_event, fired_at);
    cam_check_result(name, gidx, VERDICT_ABORTED, cam_reason(kind));
    check_results(apb_regs, ended ? only_collar(session, cam_local) : session);
    check_fifo(apb_regs, session.ctrl);
    cam_check_entry(name, gidx, saved);
    cam_check_empty(name, gidx);

    // Collars after a quiesce timeout run on. An ABORT ends the session, so
    // a later collar is never reached or ends ABORTED or DENIED.
    for (int k = 1; k < int'(count); k++) begin
      apb_regs.read(ctrl_reg(session.ctrl, CTRL_RESULT_BASE + 12'(4 * (cam_local + k))), data);
      if (!ended) begin
        tb_check(data[2:0] == VERDICT_PASS && data[8:5] == ERR_NONE,
                 $sformatf("%s: collar after the aborted CAM has RESULT %h, expected PASS", name,
                           data));
      end else begin
        tb_check(data[2:0] inside {VERDICT_NONE, VERDICT_ABORTED, VERDICT_DENIED},
                 $sformatf("%s: collar after an aborted session has RESULT %h", name, data));
      end
    end
    apb_regs.read_check(hub(HUB_WEIGHT_SUM), 32'h0, {name, ": WEIGHT_SUM after the run"});
    tb_check(vif.quiesce_req[gidx] === 1'b0, $sformatf("%s: quiesce request high after the run", name));
  endtask

  function void cam_check_abort(string name, cam_plan_step_t plan[$], cam_stop_e kind, int unsigned pair,
                                int unsigned element, cam_sweep_event_e sweep_event,
                                int unsigned fired_at);
    tb_cam_pkg::cam_op_t sweep [$];
    int unsigned n;
    int unsigned cut;
    int unsigned wrong;
    int          abort_index;
    int          pause_index;
    int unsigned bound;
    longint      taken;
    longint      sweep_first;
    longint      sweep_last;
    n = cam_entries(cam_gidx);

    // Operations of CAM-ML up to the cut
    cut = cam_prefix(plan);
    $display("INFO: %s: cut after %s, aimed at run %0d M%0d, stimulus after %0d operations",
             name, cam_where(plan, int'(cut) - 1), pair, element + 1, fired_at);
    if (cut == 0 || cut >= plan.size()) begin
      tb_fail($sformatf("%s: CAM-ML not cut, %0d of %0d operations", name, cut, plan.size()));
      return;
    end
    tb_check(plan[cut-1].pair == pair && plan[cut-1].element == element,
             $sformatf("%s: cut in run %0d M%0d, aimed at run %0d M%0d", name, plan[cut-1].pair,
                       plan[cut-1].element + 1, pair, element + 1));
    if (kind != CAM_STOP_WATCHDOG && int'(cut) >= int'(fired_at)) begin
      cam_lead[kind] = int'(cut) - int'(fired_at) + 2;
    end
    if (kind == CAM_STOP_WATCHDOG) begin
      cam_lead[kind] = cam_lead[kind] + int'(cut) - int'(cam_aim(plan, pair, element));
    end

    // Stop timing from the first abort taken, and from the PAUSE before it
    abort_index = cam_first_message(SB_ABORT, SB_ABORT_COLLAR);
    pause_index = cam_first_message(SB_PAUSE, SB_PAUSE);
    if (abort_index < 0) begin
      tb_fail($sformatf("%s: no ABORT or ABORT_COLLAR reached the controller", name));
      return;
    end
    taken = cam_messages[abort_index].cycle;
    tb_check(cam_messages[abort_index].reason == cam_reason(kind),
             $sformatf("%s: first abort carries %s", name, cam_messages[abort_index].reason.name()));
    tb_check(cam_bus[cut-1].cycle <= taken + 4,
             $sformatf("%s: last CAM-ML operation on the test bus %0d cycles after the abort", name,
                       cam_bus[cut-1].cycle - taken));
    if (kind == CAM_STOP_QUIESCE) begin
      tb_check(pause_index >= 0 && cam_messages[pause_index].cycle < taken,
               $sformatf("%s: no PAUSE ahead of the ABORT_COLLAR", name));
      if (pause_index >= 0) begin
        tb_check(cam_bus[cut-1].cycle <= cam_messages[pause_index].cycle + 3,
                 $sformatf("%s: last CAM-ML operation %0d cycles after the PAUSE", name,
                           cam_bus[cut-1].cycle - cam_messages[pause_index].cycle));
      end
    end

    // Sweep: every entry written once, in order, one write a cycle at the
    // macro and on the test bus, with the model's word and valid bit
    tb_cam_pkg::cam_sweep_ops(n, cam_width(cam_gidx), plan[cut-1].pair, sweep);
    tb_check(cam_port.size() == cut + n,
             $sformatf("%s: %0d operations after the cut, the sweep has %0d", name,
                       cam_port.size() - cut, n));
    wrong = 0;
    for (int j = 0; j < int'(n) && cut + j < cam_port.size(); j++) begin
      cam_port_op_t seen;
      seen = cam_port[cut+j];
      if (!seen.write || seen.entry != sweep[j].addr || seen.word !== word_t'(sweep[j].word) ||
          seen.valid !== sweep[j].valid ||
          (j != 0 && seen.cycle != cam_port[cut+j-1].cycle + 1)) begin
        if (wrong < 4) begin
          tb_fail($sformatf("%s: sweep operation %0d is %s, expected entry %0d word %h valid %b on the next cycle",
                            name, j, cam_port_string(seen), sweep[j].addr, sweep[j].word,
                            sweep[j].valid));
        end
        wrong++;
      end
      if (cut + j < cam_bus.size()) begin
        cam_bus_op_t issued;
        issued = cam_bus[cut+j];
        if (!issued.write || issued.addr != sweep[j].addr || issued.desc.cam_valid != sweep[j].valid ||
            issued.desc.bg != sweep[j].bg || issued.desc.invert != sweep[j].invert ||
            (j != 0 && issued.cycle != cam_bus[cut+j-1].cycle + 1)) begin
          if (wrong < 4) begin
            tb_fail($sformatf("%s: sweep write %0d on the test bus has addr %0d we %b valid %b bg %0d invert %b in cycle %0d, expected addr %0d valid %b bg %0d invert %b",
                              name, j, issued.addr, issued.write, issued.desc.cam_valid,
                              issued.desc.bg, issued.desc.invert, issued.cycle, sweep[j].addr,
                              sweep[j].valid, sweep[j].bg, sweep[j].invert));
          end
          wrong++;
        end
      end
    end
    tb_check(wrong == 0, $sformatf("%s: %0d sweep operations wrong", name, wrong));
    cam_check_bus(name, plan, cut);
    if (cam_bus.size() < cut + n) return;
    sweep_first = cam_bus[cut].cycle;
    sweep_last  = cam_bus[cut+n-1].cycle;
    bound       = tb_cam_pkg::cam_sweep_bound(n);
    $display("MEASURE: %s: sweep of %0d entries in cycles %0d to %0d after the abort, bound n + 8 = %0d, RESULT %0d cycles after the abort",
             name, n, sweep_first - taken, sweep_last - taken, bound, cam_result - taken);
    tb_check(sweep_last - taken <= longint'(bound),
             $sformatf("%s: last sweep write %0d cycles after the abort, over n + 8 = %0d", name,
                       sweep_last - taken, bound));
    tb_check(cam_result >= 0 && cam_result - taken <= longint'(bound),
             $sformatf("%s: ABORTED RESULT %0d cycles after the abort, over n + 8 = %0d", name,
                       cam_result - taken, bound));
    tb_check(cam_result > cam_port[cam_port.size()-1].cycle,
             $sformatf("%s: RESULT at %0d before the last sweep write at the macro at %0d", name,
                       cam_result, cam_port[cam_port.size()-1].cycle));
    cam_check_owned(name);

    // Events during the sweep
    case (sweep_event)
      CAM_SWEEP_PAUSE: begin
        bit fell;
        fell = 1'b0;
        foreach (cam_ack_fall[i]) fell |= cam_ack_fall[i] >= sweep_first && cam_ack_fall[i] < sweep_last;
        tb_check(fell, $sformatf("%s: the acknowledge did not fall during the sweep (cycles %0d to %0d), falls at %p",
                                 name, sweep_first, sweep_last, cam_ack_fall));
        cam_check_sweep_pause(name, taken, sweep_first, sweep_last);
      end
      // The hub may hold back a RUN_ABORT for a controller it already
      // aborted, but an ABORT after ABORT_COLLAR must still end the session
      CAM_SWEEP_ABORT: begin
        if (kind == CAM_STOP_QUIESCE) begin
          tb_check(cam_count_messages(SB_ABORT, sweep_first, sweep_last) != 0,
                   $sformatf("%s: the ABORT did not reach the controller during the sweep", name));
        end
        $display("INFO: %s: %0d ABORT taken during the sweep", name,
                 cam_count_messages(SB_ABORT, sweep_first, sweep_last));
      end
      CAM_SWEEP_ACK_BACK: begin
        bit rose;
        rose = 1'b0;
        foreach (cam_ack_rise[i]) rose |= cam_ack_rise[i] >= sweep_first && cam_ack_rise[i] < sweep_last;
        tb_check(rose, $sformatf("%s: the acknowledge did not return during the sweep", name));
      end
      default: ;
    endcase
  endfunction

  function string cam_cycle_string(longint at, longint taken);
    if (at < 0) return "none";
    return $sformatf("in cycle %0d (+%0d)", at, at - taken);
  endfunction

  // The PAUSE and RESUME of the sweep reach the controller while it runs,
  // early enough that a sweep obeying them would show a gap (PAUSE in cycle
  // m holds issue from m + 4) or a late write (RESUME in m' issues in m' + 4)
  function void cam_check_sweep_pause(string name, longint taken, longint first, longint last);
    longint pause_at;
    longint resume_at;
    pause_at  = -1;
    resume_at = -1;
    foreach (cam_messages[i]) begin
      if (cam_messages[i].cycle < first) continue;
      if (cam_messages[i].kind == SB_PAUSE && pause_at < 0) pause_at = cam_messages[i].cycle;
      if (cam_messages[i].kind == SB_RESUME && pause_at >= 0 && resume_at < 0)
        resume_at = cam_messages[i].cycle;
    end
    $display("MEASURE: %s: sweep writes on the test bus in cycles %0d to %0d (+%0d to +%0d), PAUSE at the controller %s, RESUME %s",
             name, first, last, first - taken, last - taken, cam_cycle_string(pause_at, taken),
             cam_cycle_string(resume_at, taken));
    tb_check(pause_at >= first && pause_at + 4 <= last,
             $sformatf("%s: no PAUSE between the first sweep write (%0d) and four cycles before the last (%0d), first PAUSE at %0d",
                       name, first, last, pause_at));
    tb_check(resume_at > pause_at && resume_at + 4 <= last,
             $sformatf("%s: no RESUME after the PAUSE and at least four cycles before the last sweep write (%0d), first RESUME at %0d",
                       name, last, resume_at));
  endfunction

  // ==========================================================================
  // Macro content and faults
  // ==========================================================================

  function int unsigned cam_valid_entries(int unsigned gidx);
    tb_cam_pkg::cam_word_t word;
    bit                    valid;
    int unsigned           count;
    count = 0;
    for (int e = 0; e < int'(cam_entries(gidx)); e++) begin
      sb.collars[gidx].cam_mem.peek(e, word, valid);
      count += valid;
    end
    return count;
  endfunction

  // Every entry of the macro model is invalid and holds the sweep's word
  // after the run, and the functional client then finds none with the
  // words of CAM-ML
  task cam_check_empty(string name, int unsigned gidx);
    tb_cam_pkg::cam_word_t word;
    bit                    valid;
    int unsigned           count;
    int unsigned           checked;
    int unsigned           errors;
    int unsigned           other;
    longint                limit;
    count = cam_valid_entries(gidx);
    tb_check(count == 0, $sformatf("%s: %0d valid entries left in the CAM after the run", name, count));
    other = 0;
    for (int e = 0; e < int'(cam_entries(gidx)); e++) begin
      sb.collars[gidx].cam_mem.peek(e, word, valid);
      other += word != tb_cam_pkg::cam_sweep_write(0, e, cam_width(gidx)).word;
    end
    tb_check(other == 0, $sformatf("%s: %0d entries hold a word other than the sweep's after the run",
                                   name, other));
    checked              = client_cam_checked[gidx];
    errors               = client_cam_errors[gidx];
    client_traffic[gidx] = 1'b1;
    limit                = vif.cycle + 4000;
    while (client_cam_checked[gidx] < checked + 8 && vif.cycle < limit) @(posedge vif.clk);
    client_traffic[gidx] = 1'b0;
    wait_cycles(10);
    tb_check(client_cam_checked[gidx] >= checked + 8,
             $sformatf("%s: the client checked %0d searches after the run", name,
                       client_cam_checked[gidx] - checked));
    tb_check(client_cam_errors[gidx] == errors,
             $sformatf("%s: %0d functional searches wrong after the run", name,
                       client_cam_errors[gidx] - errors));
  endtask

  // A core reset leaves the entries as they were
  task cam_check_undefined(string name, int unsigned gidx);
    int unsigned count;
    count = cam_valid_entries(gidx);
    $display("INFO: %s: %0d of %0d entries still valid", name, count, cam_entries(gidx));
    tb_check(count != 0, $sformatf("%s: no valid entry left, as if a sweep had run", name));
  endtask

  function void cam_fault_match_low(int unsigned gidx, int unsigned entry);
    tb_cam_pkg::cam_fault fault;
    fault = new(tb_cam_pkg::CAM_ML_SA0, entry);
    sb.collars[gidx].cam_mem.add_fault(fault);
    $display("INFO: collar %0d: %s", gidx, fault.describe());
  endfunction

  // True search line of the key bit stuck high: no entry storing 0 in that
  // bit can match
  function void cam_fault_search_line(int unsigned gidx, int unsigned key_bit);
    tb_cam_pkg::cam_fault fault;
    fault = new(tb_cam_pkg::CAM_SL_SA1, 0, 2 * key_bit, 0, cam_width(gidx),
                tb_cam_pkg::CAM_INTERLEAVED);
    sb.collars[gidx].cam_mem.add_fault(fault);
    $display("INFO: collar %0d: %s", gidx, fault.describe());
  endfunction

  // ==========================================================================
  // Pause and resume
  // ==========================================================================

  // PAUSE from a lost acknowledge ahead of each target operation, RESUME
  // when it returns. The acknowledge falls eight operations ahead, which is
  // the drop to PAUSE latency of the client and hub plus three operations.
  task cam_pause_run(string name, int unsigned gidx, int unsigned targets[$]);
    session_cfg     session;
    cam_plan_step_t plan   [$];
    logic [31:0]    saved  [4];
    int unsigned    landed [$];
    int unsigned    resumes;
    longint         limit;
    cam_plan(cam_entries(gidx), cam_width(gidx), plan);
    cam_read_entry(gidx, saved);
    session = cam_session(gidx);
    cam_watch(gidx);
    start_session(apb_regs, session);
    foreach (targets[i]) begin
      cam_wait_bus(targets[i] - 8, name);
      resumes = cam_count_messages(SB_RESUME, 0, vif.cycle + 1000000);
      @(negedge vif.clk);
      client_drop_back[gidx] = 40 + 20 * i;
      client_drop_ack[gidx]  = 1'b1;
      limit = vif.cycle + 4000;
      while (cam_count_messages(SB_RESUME, 0, vif.cycle + 1000000) == resumes && vif.cycle < limit) begin
        @(posedge vif.clk);
      end
      tb_check(cam_count_messages(SB_RESUME, 0, vif.cycle + 1000000) > resumes,
               $sformatf("%s: no RESUME after the acknowledge came back, pause %0d", name, i));
    end
    wait_done(apb_regs, 8'(1 << session.ctrl), 200000, 100);
    client_drop_back[gidx] = 0;

    cam_check_whole(name, plan);
    cam_check_owned(name);
    cam_check_pauses(name, plan, targets.size(), landed);
    foreach (targets[i]) begin
      if (i >= landed.size()) break;
      tb_check(plan[landed[i]].pair == plan[targets[i]].pair &&
               plan[landed[i]].element == plan[targets[i]].element,
               $sformatf("%s: pause %0d held issue at %s, aimed at %s", name, i,
                         cam_where(plan, landed[i]), cam_where(plan, targets[i])));
    end
    cam_check_result(name, gidx, VERDICT_PASS, ERR_NONE);
    cam_check_entry(name, gidx, saved);
    check_results(apb_regs, session);
    check_fifo(apb_regs, session.ctrl);
  endtask

  // Issue stops within three cycles of each PAUSE and starts again exactly
  // four cycles after its RESUME, and no other cycle is idle
  function void cam_check_pauses(string name, cam_plan_step_t plan[$], int unsigned expected,
                                 ref int unsigned landed[$]);
    longint pauses  [$];
    longint resumes [$];
    int     matched;
    foreach (cam_messages[i]) begin
      if (cam_messages[i].kind == SB_PAUSE) pauses.push_back(cam_messages[i].cycle);
      if (cam_messages[i].kind == SB_RESUME) resumes.push_back(cam_messages[i].cycle);
    end
    tb_check(pauses.size() == expected && resumes.size() == expected,
             $sformatf("%s: %0d PAUSE and %0d RESUME for %0d acknowledge drops", name,
                       pauses.size(), resumes.size(), expected));
    for (int j = 1; j < cam_bus.size(); j++) begin
      if (cam_bus[j].cycle == cam_bus[j-1].cycle + 1) continue;
      matched = -1;
      foreach (pauses[i]) begin
        if (i < resumes.size() && cam_bus[j-1].cycle <= pauses[i] + 3 &&
            cam_bus[j].cycle == resumes[i] + 4)
          matched = i;
      end
      tb_check(matched >= 0,
               $sformatf("%s: idle cycles %0d to %0d before %s, not explained by a PAUSE and RESUME",
                         name, cam_bus[j-1].cycle + 1, cam_bus[j].cycle - 1, cam_where(plan, j)));
      if (matched >= 0) begin
        landed.push_back(j);
        $display("INFO: %s: PAUSE at %0d held issue from %s until %0d, RESUME at %0d", name,
                 pauses[matched], cam_where(plan, j), cam_bus[j].cycle, resumes[matched]);
      end
    end
  endfunction

  // ==========================================================================
  // Diagnosis stop
  // ==========================================================================

  // Searches whose pattern holds the entry, which fail on its stuck-low
  // match line
  function void cam_failing_searches(cam_plan_step_t plan[$], int unsigned entry, int unsigned n,
                                     ref int unsigned failing[$]);
    bit held;
    failing.delete();
    foreach (plan[j]) begin
      if (plan[j].write) continue;
      case (plan[j].mode)
        CAM_ALL:  held = 1'b1;
        CAM_LOW:  held = entry <= plan[j].index;
        CAM_HIGH: held = entry >= plan[j].index;
        default:  held = 1'b0;
      endcase
      if (held) failing.push_back(j);
    end
  endfunction

  // Stopped by DIAG_STOP: the resume point names the first operation not
  // issued, nothing moves while stopped, and the collar stays owned
  task cam_check_stopped(string name, cam_plan_step_t plan[$], int unsigned stop_at,
                         output int unsigned issued);
    logic [31:0]    fails;
    logic [31:0]    point;
    logic [31:0]    sweep;
    logic [31:0]    expected;
    cam_plan_step_t next;
    diag_wait_state(apb_regs, cam_ctrl, 2'd2, 4000);
    apb_regs.read(ctrl_reg(cam_ctrl, CTRL_FAIL_COUNT), fails);
    apb_regs.read(ctrl_reg(cam_ctrl, CTRL_RESUME_POINT), point);
    apb_regs.read(ctrl_reg(cam_ctrl, CTRL_RESUME_ADDR), sweep);
    issued = cam_prefix(plan);
    tb_check(issued == cam_port.size() && issued == cam_bus.size() && issued < plan.size(),
             $sformatf("%s: %0d macro and %0d test bus operations at the stop, %0d follow the plan",
                       name, cam_port.size(), cam_bus.size(), issued));
    tb_check(fails == sb.fail_total(cam_ctrl) && fails >= stop_at,
             $sformatf("%s: FAIL_COUNT %0d at the stop, the model gives %0d for the operations issued, DIAG_STOP %0d",
                       name, fails, sb.fail_total(cam_ctrl), stop_at));
    if (issued >= plan.size()) return;
    next     = plan[issued];
    expected = {17'h0, 3'(next.op), 4'h0, 4'(next.element), 4'(next.pair)};
    $display("INFO: %s: stopped with %0d fails before %s, RESUME_POINT %h RESUME_ADDR %0d", name,
             fails, cam_where(plan, issued), point, sweep);
    tb_check(point == expected && sweep == 32'(next.step),
             $sformatf("%s: RESUME_POINT %h RESUME_ADDR %0d, the next operation gives %h and %0d",
                       name, point, sweep, expected, next.step));
    tb_check(cam_result < 0, $sformatf("%s: RESULT sent while stopped", name));
    wait_cycles(200);
    tb_check(cam_port.size() == issued && cam_result < 0,
             $sformatf("%s: %0d operations or a RESULT while stopped", name, cam_port.size() - issued));
    tb_check(vif.owned[cam_gidx] === 1'b1, $sformatf("%s: CAM not owned while stopped", name));

    // The stop is the one gap the scoreboard may see in the pass
    sb.stop_gap(cam_gidx);
  endtask

endclass

// ============================================================================
// Tests
// ============================================================================

// DIAG_STOP of 5 on the 48-entry CAM with a stuck-low match line: the stop
// comes after the fifth failing search, RESUME goes on with the next
// operation, and the records match the model
class test_cam_diag_stop extends cam_control_env;
  virtual task body();
    session_cfg     session;
    cam_plan_step_t plan    [$];
    int unsigned    failing [$];
    int unsigned    gidx;
    int unsigned    issued;
    int unsigned    entry;
    int unsigned    fifth;
    longint         stopped_at;
    gidx  = cam_by_entries(48);
    entry = 20;
    cam_plan(48, cam_width(gidx), plan);
    cam_failing_searches(plan, entry, 48, failing);
    fifth = failing[4];
    apb_regs.lock(8'(1 << (gidx / PER_CTRL)));
    cam_fault_match_low(gidx, entry);

    session = cam_session(gidx);
    cam_watch(gidx);
    configure(apb_regs, session);
    sb.expect_session(session);
    apb_regs.write(ctrl_reg(session.ctrl, CTRL_DIAG_STOP), 32'd5);
    apb_regs.write(hub(HUB_RUN_START), 32'(1 << session.ctrl));

    // Stopped after the fifth failing search
    cam_check_stopped("stop", plan, 5, issued);
    tb_check(issued > fifth && issued <= fifth + 16,
             $sformatf("fifth failing search is %s, issue stopped before %s", cam_where(plan, fifth),
                       cam_where(plan, issued)));
    stopped_at = cam_bus[cam_bus.size()-1].cycle;

    // Resume
    apb_regs.write(ctrl_reg(session.ctrl, CTRL_DIAG_CTRL), DIAG_RESUME);
    wait_done(apb_regs, 8'(1 << session.ctrl), 200000, 100);
    apb_regs.read_check(ctrl_reg(session.ctrl, CTRL_DIAG_CTRL), 32'h0, "DIAG_CTRL after the resume");
    apb_regs.write(ctrl_reg(session.ctrl, CTRL_DIAG_STOP), 32'h0);
    cam_check_whole("resumed", plan);
    cam_check_owned("resumed");
    tb_check(cam_bus.size() > issued && cam_bus[issued].cycle > stopped_at + 200,
             "no gap of the stop between the last operation before it and the first after it");
    cam_check_result("resumed", gidx, VERDICT_FAIL, ERR_NONE);
    tb_check(sb.fail_total(session.ctrl) == failing.size(),
             $sformatf("model has %0d records, %0d searches hold entry %0d", sb.fail_total(session.ctrl),
                       failing.size(), entry));
    check_results(apb_regs, session);
    check_fifo(apb_regs, session.ctrl);
  endtask
endclass

// A stuck search line fails far more searches than the FIFO holds
class test_cam_fifo_overflow extends cam_control_env;
  virtual task body();
    session_cfg     session;
    cam_plan_step_t plan [$];
    logic [31:0]    count;
    logic [31:0]    fails;
    logic [31:0]    overflow;
    logic [31:0]    pops;
    int unsigned    gidx;
    gidx = cam_by_entries(128);
    cam_plan(128, cam_width(gidx), plan);
    apb_regs.lock(8'(1 << (gidx / PER_CTRL)));
    cam_fault_search_line(gidx, 5);

    session = cam_session(gidx);
    cam_watch(gidx);
    start_session(apb_regs, session);
    wait_done(apb_regs, 8'(1 << session.ctrl), 200000, 100);
    cam_check_whole("overflow", plan);
    cam_check_result("overflow", gidx, VERDICT_FAIL, ERR_NONE);

    apb_regs.read(ctrl_reg(session.ctrl, CTRL_FIFO_COUNT), count);
    apb_regs.read(ctrl_reg(session.ctrl, CTRL_FAIL_COUNT), fails);
    apb_regs.read(ctrl_reg(session.ctrl, CTRL_OVERFLOW_COUNT), overflow);
    apb_regs.read(ctrl_reg(session.ctrl, CTRL_POP_COUNT), pops);
    $display("INFO: FAIL_COUNT %0d FIFO_COUNT %0d POP_COUNT %0d OVERFLOW_COUNT %0d, model %0d records",
             fails, count, pops, overflow, sb.fail_total(session.ctrl));
    tb_check(fails > FIFO_DEPTH && count == FIFO_DEPTH && fails == count + pops + overflow,
             $sformatf("FAIL_COUNT %0d, FIFO_COUNT %0d, POP_COUNT %0d, OVERFLOW_COUNT %0d", fails,
                       count, pops, overflow));
    foreach (sb.ctrl_fails[session.ctrl][i]) begin
      if (i >= FIFO_DEPTH) break;
      tb_check(sb.ctrl_fails[session.ctrl][i].cam && sb.ctrl_fails[session.ctrl][i].position == 0,
               $sformatf("model record %0d without the CAM flag or with a column", i));
    end
    check_results(apb_regs, session);
    check_fifo(apb_regs, session.ctrl);
  endtask
endclass

// PAUSE and RESUME in M3 of 1010..., M4 of zeros and M5 and M6 of ones on
// the 48-entry CAM, and in M1 and M4 on the 128-entry CAM, with issue held
// ahead of each operation index of a step
class test_cam_pause extends cam_control_env;
  virtual task body();
    cam_plan_step_t plan [$];
    int unsigned    gidx;
    gidx = cam_by_entries(48);
    apb_regs.lock(8'(1 << (gidx / PER_CTRL)));
    cam_plan(48, cam_width(gidx), plan);
    cam_pause_run("48 entries", gidx, '{cam_find(plan, 1, 2) + 4, cam_aim(plan, 2, 3) + 1,
                                         cam_aim(plan, 3, 4) + 2, cam_aim(plan, 3, 5) + 1});
    gidx = cam_by_entries(128);
    apb_regs.lock(8'(1 << (gidx / PER_CTRL)));
    cam_plan(128, cam_width(gidx), plan);
    cam_pause_run("128 entries", gidx, '{cam_aim(plan, 0, 0), cam_aim(plan, 2, 3) + 2});
  endtask
endclass

// RUN_ABORT in M1, M4 and M6, with a PAUSE and RESUME and a second
// RUN_ABORT during two of the sweeps
class test_cam_abort extends cam_control_env;
  virtual task body();
    int unsigned cam48;
    int unsigned cam128;
    cam48 = cam_by_entries(48);
    cam128 = cam_by_entries(128);
    apb_regs.lock(8'(1 << (cam48 / PER_CTRL)) | 8'(1 << (cam128 / PER_CTRL)));
    cam_abort_case("RUN_ABORT 48 entries M1", cam48, CAM_STOP_RUN_ABORT, 0, 0);
    cam_abort_case("RUN_ABORT 48 entries M4", cam48, CAM_STOP_RUN_ABORT, 2, 3, CAM_SWEEP_PAUSE);
    cam_abort_case("RUN_ABORT 48 entries M6", cam48, CAM_STOP_RUN_ABORT, 3, 5);
    cam_abort_case("RUN_ABORT 128 entries M1", cam128, CAM_STOP_RUN_ABORT, 1, 0, CAM_SWEEP_ABORT);
    cam_abort_case("RUN_ABORT 128 entries M6", cam128, CAM_STOP_RUN_ABORT, 2, 5, CAM_SWEEP_PAUSE);
    cam_clean_run("clean run after the aborts", cam48);
  endtask
endclass

// Quiesce timeouts on the 48-entry CAM with the 128-entry CAM next in the
// session: the acknowledge returns in the middle of the sweep, or a
// RUN_ABORT arrives there
class test_cam_abort_collar extends cam_control_env;
  virtual task body();
    int unsigned gidx;
    gidx = cam_by_entries(48);
    tb_check(cam_by_entries(128) == gidx + 1, "the 128-entry CAM does not follow the 48-entry CAM");
    apb_regs.lock(8'(1 << (gidx / PER_CTRL)));
    cam_abort_case("ABORT_COLLAR M1, acknowledge back in the sweep", gidx, CAM_STOP_QUIESCE, 0, 0,
                   CAM_SWEEP_ACK_BACK, 2);
    cam_abort_case("ABORT_COLLAR M4, RUN_ABORT in the sweep", gidx, CAM_STOP_QUIESCE, 2, 3,
                   CAM_SWEEP_ABORT, 2);
    cam_abort_case("ABORT_COLLAR M6, acknowledge back in the sweep", gidx, CAM_STOP_QUIESCE, 3, 5,
                   CAM_SWEEP_ACK_BACK, 2);
  endtask
endclass

// Watchdog expiry in M1, M4 and M6 of the 128-entry CAM
class test_cam_watchdog extends cam_control_env;
  virtual task body();
    int unsigned gidx;
    gidx = cam_by_entries(128);
    apb_regs.lock(8'(1 << (gidx / PER_CTRL)));
    cam_clean_run("clean run", gidx);
    cam_abort_case("watchdog M1", gidx, CAM_STOP_WATCHDOG, 0, 0);
    cam_abort_case("watchdog M4", gidx, CAM_STOP_WATCHDOG, 2, 3, CAM_SWEEP_ABORT);
    cam_abort_case("watchdog M6", gidx, CAM_STOP_WATCHDOG, 3, 5, CAM_SWEEP_PAUSE);
    apb_regs.read_check(hub(HUB_WATCHDOG), 32'h0, "WATCHDOG after the runs");
  endtask
endclass

// Acknowledge lost for good in M1, M4 and M6: PAUSE, ABORT_COLLAR with
// QUIESCE_TIMEOUT, the sweep, and the next collar of the session passes
class test_cam_quiesce_timeout extends cam_control_env;
  virtual task body();
    int unsigned cam48;
    int unsigned cam16;
    cam48 = cam_by_entries(48);
    cam16  = cam_by_entries(16);
    apb_regs.lock(8'(1 << (cam48 / PER_CTRL)) | 8'(1 << (cam16 / PER_CTRL)));
    cam_abort_case("quiesce timeout 48 entries M1", cam48, CAM_STOP_QUIESCE, 1, 0, CAM_SWEEP_QUIET, 2);
    cam_abort_case("quiesce timeout 48 entries M4", cam48, CAM_STOP_QUIESCE, 3, 3, CAM_SWEEP_QUIET, 2);
    cam_abort_case("quiesce timeout 48 entries M6", cam48, CAM_STOP_QUIESCE, 2, 5, CAM_SWEEP_QUIET, 2);
    cam_abort_case("quiesce timeout 16 entries M4", cam16, CAM_STOP_QUIESCE, 2, 3, CAM_SWEEP_QUIET, 2);
  endtask
endclass

// Core reset in M4 of the 48-entry CAM: no sweep and no operation until the
// next session, which passes
class test_cam_core_reset extends cam_control_env;
  virtual task body();
    session_cfg     session;
    cam_plan_step_t plan [$];
    int unsigned    gidx;
    int unsigned    issued;
    int unsigned    late;
    longint         released;
    gidx = cam_by_entries(48);
    cam_plan(48, cam_width(gidx), plan);
    apb_regs.lock(8'(1 << (gidx / PER_CTRL)));
    session = cam_session(gidx);
    cam_watch(gidx);
    start_session(apb_regs, session);
    cam_wait_bus(cam_aim(plan, 2, 3), "core reset");
    tb_check(plan[cam_bus.size()-1].element == 3, $sformatf("reset due in %s",
                                                           cam_where(plan, cam_bus.size() - 1)));

    // Reset, then watch the macro port through the power-up load
    @(negedge vif.clk);
    vif.rst_n = 1'b0;
    issued    = cam_port.size();
    late      = 0;
    // The inner fork keeps disable fork off the trace monitor
    fork
      begin
        fork
          begin
            wait_cycles(20);
            @(negedge vif.clk);
            vif.rst_n = 1'b1;
            released  = vif.cycle;
            wait_repair_ready();
            wait_cycles(300);
          end
          forever begin
            @(posedge vif.clk);
            if (vif.mem_req[gidx].cam.we !== 1'b0 || vif.mem_req[gidx].cam.se !== 1'b0) late++;
          end
        join_any
        disable fork;
      end
    join
    tb_check(vif.quiesce_req[gidx] === 1'b0, "quiesce request high after the core reset");
    tb_check(late == 0 && cam_port.size() == issued,
             $sformatf("%0d cycles with a CAM write or search after the core reset", late));
    $display("INFO: core reset after %s, no CAM operation in the %0d cycles after its release",
             cam_where(plan, int'(issued) - 1), vif.cycle - released);
    cam_check_undefined("core reset", gidx);

    // Next session
    apb_regs.lock(8'(1 << (gidx / PER_CTRL)));
    cam_clean_run("session after the core reset", gidx);
  endtask
endclass

// Restart enable, restart point and the repeat-read filter set: the resume
// from DIAG_STOP is a plain resume and every search goes out once
class test_cam_restart extends cam_control_env;
  virtual task body();
    session_cfg     session;
    cam_plan_step_t plan [$];
    logic [31:0]    settings;
    logic [31:0]    data;
    int unsigned    gidx;
    int unsigned    issued;
    gidx = cam_by_entries(48);
    cam_plan(48, cam_width(gidx), plan);
    apb_regs.lock(8'(1 << (gidx / PER_CTRL)));
    cam_fault_match_low(gidx, 7);

    session  = cam_session(gidx);
    settings = DIAG_RESTART_EN | (32'd2 << 1);
    cam_watch(gidx);
    configure(apb_regs, session);
    sb.expect_session(session);
    apb_regs.write(ctrl_reg(session.ctrl, CTRL_DIAG_CTRL), settings);
    apb_regs.write(ctrl_reg(session.ctrl, CTRL_RESTART_ELEM), 32'd3);
    apb_regs.write(ctrl_reg(session.ctrl, CTRL_RESTART_ADDR), 32'd2);
    apb_regs.write(ctrl_reg(session.ctrl, CTRL_DIAG_STOP), 32'd6);
    apb_regs.write(hub(HUB_RUN_START), 32'(1 << session.ctrl));

    cam_check_stopped("restart stop", plan, 6, issued);
    apb_regs.write(ctrl_reg(session.ctrl, CTRL_DIAG_CTRL), settings | DIAG_RESUME);
    wait_done(apb_regs, 8'(1 << session.ctrl), 200000, 100);
    apb_regs.write(ctrl_reg(session.ctrl, CTRL_DIAG_STOP), 32'h0);
    apb_regs.write(ctrl_reg(session.ctrl, CTRL_DIAG_CTRL), 32'h0);
    cam_check_whole("restart", plan);
    cam_check_owned("restart");
    cam_check_result("restart", gidx, VERDICT_FAIL, ERR_NONE);
    apb_regs.read(ctrl_reg(session.ctrl, CTRL_RESULT_BASE + 12'(4 * (gidx % PER_CTRL))), data);
    tb_check(!data[11], $sformatf("RESULT %h marked DIAGNOSTIC after a plain resume", data));
    check_results(apb_regs, session);
    check_fifo(apb_regs, session.ctrl);
  endtask
endclass
