// ============================================================================
// tb_cam_tests.svh : CAM match-line test on CAM collars
// ============================================================================

// ============================================================================
// Shared steps
// ============================================================================

class cam_env extends tb_env;

  function session_cfg cam_session(int unsigned ctrl, int unsigned locals[$], pair_cfg_t pairs[$]);
    session_cfg session;
    session          = new(ctrl);
    session.pairs    = pairs;
    session.scramble = 1'b1;
    session.mask     = '0;
    foreach (locals[i]) session.mask[locals[i]] = 1'b1;
    return session;
  endfunction

  function session_cfg every_collar(int unsigned ctrl, pair_cfg_t pairs[$]);
    int unsigned locals[$];
    for (int k = 0; k < PER_CTRL; k++) locals.push_back(k);
    return cam_session(ctrl, locals, pairs);
  endfunction

  function logic [7:0] session_mask(session_cfg sessions[$]);
    logic [7:0] mask;
    mask = '0;
    foreach (sessions[s]) mask[sessions[s].ctrl] = 1'b1;
    return mask;
  endfunction

  // Every CAM collar ran the whole of CAM-ML, answered every search on the
  // test bus as the macro did and left every entry invalid
  task check_cam_runs(string what);
    collar_track track;
    for (int g = 0; g < N; g++) begin
      track = sb.collars[g];
      if (!track.cam || !track.result_seen || track.cam_na) continue;
      tb_check(track.cam_ops.done && track.ops_seen == cam_ml_length(track.geo.depth, track.geo.width),
               $sformatf("%s: collar %0d made %0d CAM operations, CAM-ML has %0d", what, g,
                         track.ops_seen, cam_ml_length(track.geo.depth, track.geo.width)));
`ifndef SNO_TB_PORTS_ONLY
      tb_check(track.cam_raw_checked == track.cam_searches && track.cam_raw_wrong == 0,
               $sformatf("%s: collar %0d %0d of %0d search responses seen on the test bus, %0d wrong",
                         what, g, track.cam_raw_checked, track.cam_searches, track.cam_raw_wrong));
`endif
      tb_check(sb.cam_valid_entries(g) == 0,
               $sformatf("%s: collar %0d holds %0d valid entries after CAM-ML", what, g,
                         sb.cam_valid_entries(g)));
    end
  endtask

  task run_cam_sessions(session_cfg sessions[$], longint max_cycles, string what);
    run_sessions(apb_regs, sessions, max_cycles);
    foreach (sessions[s]) begin
      check_results(apb_regs, sessions[s]);
      check_fifo(apb_regs, sessions[s].ctrl);
    end
    check_cam_runs(what);
  endtask

  // Records of a collar by background run and element, as M1 to M6
  function string cam_elements(collar_track track);
    bit    seen [4][6];
    string text;
    foreach (seen[r, e]) seen[r][e] = 1'b0;
    foreach (track.fails[i]) seen[track.fails[i].pair][track.fails[i].element] = 1'b1;
    text = "";
    foreach (seen[r, e]) if (seen[r][e]) text = {text, $sformatf(" W%0d.M%0d", r, e + 1)};
    return text == "" ? " none" : text;
  endfunction
endclass

// ============================================================================
// Model
// ============================================================================

// The CAM-ML list of the reference model against the one of the core model's
// package, the expected words against the package function of the design,
// and CAM-ML run on the core model with and without a stuck match line
class test_cam_model extends cam_env;
  virtual function bit uses_design();
    return 1'b0;
  endfunction

  function int unsigned run_list(collar_track track, cam_model core);
    cam_step_t   step;
    word_t       seen;
    int unsigned wrong;
    wrong = 0;
    track.cam_ops.restart();
    while (track.cam_ops.next(step)) begin
      if (step.we) core.write(step.addr, step.word, step.valid);
      else begin
        seen = cam_response(core.search(step.key), track.geo.depth);
        if (seen != sb.cam_good_word(step, track.geo.depth)) wrong++;
      end
    end
    return wrong;
  endfunction

  virtual task body();
    collar_track  track;
    cam_op_t      other [$];
    cam_step_t    step;
    cam_model     core;
    cam_fault     fault;
    int unsigned  n;
    int unsigned  w;
    int unsigned  differ;
    int unsigned  wrong;
    int unsigned  cams;
    cams = 0;
    for (int g = 0; g < N; g++) begin
      track = sb.collars[g];
      if (!track.cam) continue;
      cams++;
      n = track.geo.depth;
      w = track.geo.width;
      cam_ml_ops(n, w, other);
      tb_check(track.cam_ops.list.size() == cam_ml_length(n, w) && other.size() == cam_ml_length(n, w),
               $sformatf("collar %0d: CAM-ML lists of %0d and %0d operations, 20n + 4w + 4 = %0d", g,
                         track.cam_ops.list.size(), other.size(), cam_ml_length(n, w)));
      differ = 0;
      foreach (track.cam_ops.list[i]) begin
        step = track.cam_ops.list[i];
        if (i >= other.size()) break;
        if (step.we == other[i].search || step.addr != other[i].addr ||
            step.element != other[i].element || step.op_index != other[i].op ||
            step.run != other[i].run || step.bg != other[i].bg ||
            (step.we ? (step.word != other[i].word || step.valid != other[i].valid) :
                       (step.key != other[i].word || step.mode != other[i].mode ||
                        step.flip != other[i].flip)))
          differ++;
        if (!step.we && sb.cam_good_word(step, n) !=
            word_t'(cam_expect(step.mode, ADDR_W'(step.addr), DEPTH_W'(n))))
          differ++;
      end
      tb_check(differ == 0, $sformatf("collar %0d: %0d CAM-ML operations or expected words differ", g,
                                      differ));

      // Fault-free core, then a match line stuck high in the middle
      core = new(n, w);
      core.randomize_contents();
      wrong = run_list(track, core);
      tb_check(wrong == 0, $sformatf("collar %0d: %0d searches of a good CAM wrong", g, wrong));
      for (int e = 0; e < int'(n); e++) begin
        word_t word;
        bit    valid;
        core.peek(e, word, valid);
        tb_check(!valid, $sformatf("collar %0d: entry %0d valid after CAM-ML", g, e));
      end
      fault = new(CAM_ML_SA1, n / 2);
      core.add_fault(fault);
      wrong = run_list(track, core);
      $display("INFO: collar %0d CAM %0d x %0d: %0d operations, %0d wrong searches with a match line stuck high",
               g, n, w, track.cam_ops.list.size(), wrong);
      tb_check(wrong != 0, $sformatf("collar %0d: a stuck match line changed no search", g));
    end
    tb_check(cams != 0, "the build has no CAM collar");
  endtask
endclass

// ============================================================================
// Sessions
// ============================================================================

// Every collar of every controller with March C- and MATS+ pairs. The RAM
// and ROM collars run their usual tests and each CAM runs CAM-ML once.
class test_cam_mixed extends cam_env;
  virtual task body();
    session_cfg sessions [$];
    apb_regs.lock(8'((1 << NUM_CTRL) - 1));
    for (int c = 0; c < NUM_CTRL; c++) begin
      sessions.push_back(every_collar(c, '{make_pair(ALG_MARCH_CM), make_pair(ALG_MATS_PLUS)}));
    end
    run_cam_sessions(sessions, 1500000, "mixed session");
    for (int g = 0; g < N; g++) begin
      if (!sb.collars[g].cam) continue;
      tb_check(sb.collars[g].result_seen && sb.collars[g].result.verdict == VERDICT_PASS &&
               sb.collars[g].result.bira == BIRA_NONE && sb.collars[g].fails.size() == 0,
               $sformatf("collar %0d: CAM RESULT %s BIRA %s with %0d records", g,
                         sb.collars[g].result.verdict.name(), sb.collars[g].result.bira.name(),
                         sb.collars[g].fails.size()));
    end
  endtask
endclass

// Power-on run from the strap with the reset session on every collar
class test_cam_por extends cam_env;
  virtual task body();
    logic [31:0] data;
    logic [7:0]  every;
    bit          ok;
    session_cfg  sessions [$];
    every = 8'((1 << NUM_CTRL) - 1);
    for (int c = 0; c < NUM_CTRL; c++) sessions.push_back(every_collar(c, '{make_pair(ALG_MATS_PLUS)}));
    fork
      power_up(1'b1);
      begin
        @(posedge vif.rst_n);
        foreach (sessions[s]) sb.expect_session(sessions[s]);
      end
    join
    apb_regs.poll(hub(HUB_RUN_STATUS), 32'h0000_FFFF, {16'h0, every, 8'h00}, 60000, ok, data);
    tb_check(ok, $sformatf("RUN_STATUS %h after the power-on run", data));
    tb_check(data[23:16] == 0, $sformatf("RUN_STATUS %h has error bits", data));
    foreach (sessions[s]) check_results(apb_regs, sessions[s]);
    apb_regs.lock(every);
    foreach (sessions[s]) check_fifo(apb_regs, sessions[s].ctrl);
    check_cam_runs("power-on run");
    for (int g = 0; g < N; g++) begin
      if (!sb.collars[g].cam) continue;
      tb_check(sb.collars[g].result_seen && sb.collars[g].result.verdict == VERDICT_PASS,
               $sformatf("collar %0d: CAM not PASS in the power-on run", g));
    end
  endtask
endclass

// A transparent session on every collar, or the same sessions as an
// in-field run. The CAMs are not applicable and no operation reaches them.
class test_cam_transparent extends cam_env;
  bit infield = 1'b0;

  virtual task body();
    session_cfg  sessions [$];
    logic [31:0] data;
    logic [7:0]  every;
    int unsigned locals[$];
    every = 8'((1 << NUM_CTRL) - 1);
    apb_regs.lock(every);
    for (int k = 0; k < PER_CTRL; k++) locals.push_back(k);
    for (int c = 0; c < NUM_CTRL; c++) begin
      sessions.push_back(transparent_session(c, locals, '{intra_pair(ALG_MATS_PLUS, 1)}));
    end
    for (int g = 0; g < N; g++) client_traffic[g] = 1'b1;
    wait_cycles(400);
    foreach (client_traffic[g]) client_traffic[g] = 1'b0;
    wait_cycles(20);

    foreach (sessions[s]) begin
      configure(apb_regs, sessions[s]);
      sb.expect_session(sessions[s]);
    end
    apb_regs.write(hub(HUB_RUN_START), 32'(every) | (infield ? 32'(1 << RUN_START_INFIELD) : 32'h0));
    wait_done(apb_regs, every, 800000);
    foreach (sessions[s]) begin
      check_results(apb_regs, sessions[s]);
      check_fifo(apb_regs, sessions[s].ctrl);
    end
    for (int g = 0; g < N; g++) begin
      if (!sb.collars[g].cam) continue;
      tb_check(sb.collars[g].result_seen && sb.collars[g].result.pair_na &&
               sb.collars[g].result.verdict == VERDICT_PASS && sb.collars[g].ops_seen == 0,
               $sformatf("collar %0d: %s CAM RESULT %s pair_na %0d after %0d operations", g,
                         infield ? "in-field" : "transparent", sb.collars[g].result.verdict.name(),
                         sb.collars[g].result.pair_na, sb.collars[g].ops_seen));
    end
    apb_regs.read(hub(HUB_INT_STATUS), data);
    tb_check(!data[INT_TRANSP_FAIL], $sformatf("INT_STATUS %h after a clean transparent run", data));
  endtask
endclass

class test_cam_infield extends test_cam_transparent;
  function new();
    super.new();
    infield = 1'b1;
  endfunction
endclass

// ============================================================================
// Functional client
// ============================================================================

// The CAM clients write and search before, between and after two runs and
// keep requesting while their collar is quiesced and owned. Each run leaves
// the CAM empty for its client.
class test_cam_client extends cam_env;
  virtual task body();
    session_cfg sessions [$];
    apb_regs.lock(8'((1 << NUM_CTRL) - 1));
    for (int c = 0; c < NUM_CTRL; c++) sessions.push_back(every_collar(c, '{make_pair(ALG_MATS_PLUS)}));
    for (int g = 0; g < N; g++) begin
      client_traffic[g]   = 1'b1;
      client_cam_press[g] = sb.collars[g].cam;
    end
    wait_cycles(300);
    for (int run = 0; run < 2; run++) begin
      run_sessions(apb_regs, sessions, 1500000);
      wait_cycles(600);
    end
    foreach (client_traffic[g]) begin
      client_traffic[g]   = 1'b0;
      client_cam_press[g] = 1'b0;
    end
    wait_cycles(20);
    foreach (sessions[s]) begin
      check_results(apb_regs, sessions[s]);
      check_fifo(apb_regs, sessions[s].ctrl);
    end
    for (int g = 0; g < N; g++) begin
      if (!sb.collars[g].cam) continue;
      $display("INFO: collar %0d CAM client: %0d writes, %0d searches, %0d checked with %0d hits, %0d held off, %0d RAM requests without a grant, %0d errors",
               g, client_cam_writes[g], client_cam_searches[g], client_cam_checked[g],
               client_cam_hits[g], client_cam_held[g], client_cam_refused[g], client_cam_errors[g]);
      tb_check(sb.collars[g].cam_runs_ended == 2,
               $sformatf("collar %0d: %0d CAM runs ended, expected 2", g, sb.collars[g].cam_runs_ended));
      tb_check(client_cam_checked[g] > 50 && client_cam_hits[g] > 10 && client_cam_held[g] > 0 &&
               client_cam_refused[g] > 0 && client_cam_errors[g] == 0,
               $sformatf("collar %0d: CAM client %0d checked searches, %0d hits, %0d held off, %0d refused, %0d errors",
                         g, client_cam_checked[g], client_cam_hits[g], client_cam_held[g],
                         client_cam_refused[g], client_cam_errors[g]));
    end
  endtask
endclass

// ============================================================================
// Cycles
// ============================================================================

// The 128 x 144 CAM at SL 2 alone, grant to result against 20n + 4w + 32
class test_cam_cycles extends cam_env;
  virtual task body();
    collar_track track;
    session_cfg  sessions [$];
    longint      took;
    longint      bound;
    int unsigned gidx;
    gidx = 0;
    for (int g = 0; g < N; g++) begin
      if (CFG.collar[g].port_type == PORT_CAM && CFG.collar[g].depth == 128 &&
          CFG.collar[g].width == 144 && CFG.collar[g].latency == 2)
        gidx = g;
    end
    track = sb.collars[gidx];
    tb_check(track.cam, "the build has no 128 x 144 CAM at SL 2");
    apb_regs.lock(8'(1 << track.ctrl));
    sessions.push_back(cam_session(track.ctrl, '{track.local_index}, '{make_pair(ALG_MARCH_CM)}));
    run_cam_sessions(sessions, 100000, "cycles");
    took  = result_cycle[gidx] - grant_cycle[gidx];
    bound = 20 * longint'(track.geo.depth) + 4 * longint'(track.geo.width) + 32;
    $display("INFO: CAM %0d x %0d SL %0d: grant to result %0d cycles, 20n + 4w + 32 = %0d, %0d operations in %0d cycles, %0d idle",
             track.geo.depth, track.geo.width, track.geo.latency, took, bound, track.ops_seen,
             track.last_op_cycle - track.first_op_cycle + 1, track.idle_cycles);
    tb_check(took <= bound, $sformatf("grant to result %0d cycles, bound %0d", took, bound));
    tb_check(track.idle_cycles == 0 &&
             track.last_op_cycle - track.first_op_cycle + 1 == longint'(track.ops_seen),
             $sformatf("%0d idle cycles between the first and the last of %0d CAM operations",
                       track.idle_cycles, track.ops_seen));
  endtask
endclass

// ============================================================================
// Response word
// ============================================================================

// A match line stuck high on the 16-entry CAM (SL 1), an encoder bit stuck
// high on the 48-entry CAM (SL 3) and multi-hit stuck low on the 128-entry
// CAM (SL 2). Each response word is compared raw on the test bus and each
// record's bits span the response word.
class test_cam_rsp_sl extends cam_env;
  virtual task body();
    session_cfg  sessions [$];
    collar_track track;
    cam_fault    fault;
    int unsigned n;
    int unsigned abits;
    bit          kinds [3];
    for (int c = 0; c < NUM_CTRL; c++) begin
      int unsigned locals[$];
      for (int k = 0; k < PER_CTRL; k++) if (sb.collars[sb.gidx_of(c, k)].cam) locals.push_back(k);
      if (locals.size() != 0) sessions.push_back(cam_session(c, locals, '{make_pair(ALG_MATS_PLUS)}));
    end
    for (int g = 0; g < N; g++) begin
      track = sb.collars[g];
      if (!track.cam) continue;
      n = track.geo.depth;
      case (track.geo.latency)
        1:       fault = new(CAM_ML_SA1, n / 2 - 3);
        3:       fault = new(CAM_ENC_SA1, 0, 2);
        default: fault = new(CAM_MULTI_SA0);
      endcase
      track.cam_mem.add_fault(fault);
      $display("INFO: collar %0d CAM %0d x %0d SL %0d: %s", g, n, track.geo.width, track.geo.latency,
               fault.describe());
    end
    apb_regs.lock(session_mask(sessions));
    run_cam_sessions(sessions, 200000, "response word");

    // Records over the match lines, the address, hit and multi-hit
    for (int g = 0; g < N; g++) begin
      track = sb.collars[g];
      if (!track.cam) continue;
      n     = track.geo.depth;
      abits = cam_addr_bits(n);
      foreach (kinds[i]) kinds[i] = 1'b0;
      foreach (track.fails[i]) begin
        if (track.fails[i].first_bit < n) kinds[0] = 1'b1;
        if (track.fails[i].last_bit >= n && track.fails[i].last_bit < n + abits) kinds[1] = 1'b1;
        if (track.fails[i].last_bit >= n + abits) kinds[2] = 1'b1;
      end
      $display("INFO: collar %0d SL %0d: %0d records, match lines %0d, address %0d, hit or multi-hit %0d, elements%s",
               g, track.geo.latency, track.fails.size(), kinds[0], kinds[1], kinds[2],
               cam_elements(track));
      tb_check(track.result.verdict == VERDICT_FAIL && track.fails.size() != 0,
               $sformatf("collar %0d: faulty CAM gave %s with %0d predicted records", g,
                         track.result.verdict.name(), track.fails.size()));
      case (track.geo.latency)
        1: tb_check(kinds[0] && kinds[1] && kinds[2],
                    $sformatf("collar %0d: a stuck match line must show in lines, address and hit", g));
        3: tb_check(!kinds[0] && kinds[1], $sformatf("collar %0d: an encoder bit must show in the address only", g));
        default: begin
          foreach (track.fails[i]) begin
            tb_check(track.fails[i].first_bit == n + abits + 1 && track.fails[i].last_bit == n + abits + 1 &&
                     track.fails[i].bit_count == 1,
                     $sformatf("collar %0d record %0d: bits %0d..%0d count %0d, multi-hit is bit %0d", g,
                               i, track.fails[i].first_bit, track.fails[i].last_bit,
                               track.fails[i].bit_count, n + abits + 1));
          end
        end
      endcase
      track.cam_mem.clear_faults();
    end
  endtask
endclass

// ============================================================================
// Search-line bridges
// ============================================================================

// AND and OR bridges between the complement line of bit b and the true line
// of bit b + 1, in the interleaved layout and in the split one, on every CAM
class test_cam_sl_bridge extends cam_env;
  virtual task body();
    session_cfg      sessions [$];
    collar_track     track;
    cam_fault        fault;
    cam_fault_kind_e kind;
    cam_layout_e     layout;
    int unsigned     b;
    int unsigned     w;
    string           what;
    for (int c = 0; c < NUM_CTRL; c++) begin
      int unsigned locals[$];
      for (int k = 0; k < PER_CTRL; k++) if (sb.collars[sb.gidx_of(c, k)].cam) locals.push_back(k);
      if (locals.size() != 0) sessions.push_back(cam_session(c, locals, '{make_pair(ALG_MATS_PLUS)}));
    end
    apb_regs.lock(session_mask(sessions));
    for (int round = 0; round < 4; round++) begin
      kind   = round % 2 ? CAM_SL_OR : CAM_SL_AND;
      layout = round < 2 ? CAM_INTERLEAVED : CAM_SPLIT;
      for (int g = 0; g < N; g++) begin
        track = sb.collars[g];
        if (!track.cam) continue;
        w = track.geo.width;
        b = w / 2 - 1;
        if (layout == CAM_INTERLEAVED) fault = new(kind, 0, 2 * b + 1, 2 * b + 2, w, layout);
        else fault = new(kind, 0, w + b, b + 1, w, layout);
        track.cam_mem.clear_faults();
        track.cam_mem.add_fault(fault);
      end
      what = $sformatf("%s bridge, %s layout", kind == CAM_SL_AND ? "AND" : "OR",
                       layout == CAM_INTERLEAVED ? "interleaved" : "split");
      run_cam_sessions(sessions, 200000, what);
      for (int g = 0; g < N; g++) begin
        track = sb.collars[g];
        if (!track.cam) continue;
        b = track.geo.width / 2 - 1;
        $display("INFO: %s: collar %0d %0d x %0d, complement %0d and true %0d: %s with %0d records, caught by%s",
                 what, g, track.geo.depth, track.geo.width, b, b + 1, track.result.verdict.name(),
                 track.fails.size(), cam_elements(track));
        tb_check(track.result.verdict == VERDICT_FAIL && track.fails.size() != 0,
                 $sformatf("%s: collar %0d not detected, RESULT %s", what, g, track.result.verdict.name()));

        // The AND bridge needs a word whose bits b and b + 1 differ
        if (kind == CAM_SL_AND) begin
          bit alternating;
          alternating = 1'b0;
          foreach (track.fails[i]) if (track.fails[i].pair < 2) alternating = 1'b1;
          tb_check(alternating, $sformatf("%s: collar %0d caught by no search of 0101... or 1010...", what, g));
        end
      end
    end
    for (int g = 0; g < N; g++) if (sb.collars[g].cam) sb.collars[g].cam_mem.clear_faults();
  endtask
endclass

// ============================================================================
// Refused session
// ============================================================================

// A normal session that names SIGNATURE beside March pairs, on a controller
// with a CAM collar, is refused at START and no collar is admitted
class test_cam_sig_refused extends cam_env;
  virtual task body();
    int unsigned gidx;
    int unsigned ctrl;
    gidx = cam_collar(0);
    ctrl = gidx / PER_CTRL;
    apb_regs.lock(8'(1 << ctrl));
    signature_refusal(ctrl, '{pair_word(make_pair(ALG_MARCH_CM)), pair_word(signature_pair())}, 2, 1'b0,
                      "March C- and SIGNATURE beside a CAM");
    tb_check(!sb.collars[gidx].result_seen && sb.collars[gidx].ops_seen == 0,
             $sformatf("collar %0d: CAM RESULT %0d after %0d operations in a refused session", gidx,
                       sb.collars[gidx].result_seen, sb.collars[gidx].ops_seen));

    // The controller then runs a plain session with CAM-ML
    run_cam_sessions('{every_collar(ctrl, '{make_pair(ALG_MATS_PLUS)})}, 800000, "after the refusal");
    tb_check(sb.collars[gidx].result_seen && sb.collars[gidx].result.verdict == VERDICT_PASS,
             $sformatf("collar %0d: no PASS after the refused session", gidx));
  endtask
endclass
