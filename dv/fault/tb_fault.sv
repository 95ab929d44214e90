// ============================================================================
// tb_fault.sv : fault detection and bridge coverage measurement
// ============================================================================

`timescale 1ns / 1ps

`ifndef SNO_TOP_CFG
`define SNO_TOP_CFG SNO_CFG_DEFAULT
`endif

module tb_fault;
  import sno_pkg::*;
  import fault_pkg::*;

  localparam sno_cfg_t CFG = `SNO_TOP_CFG;
  localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl);
  localparam int unsigned PER_CTRL = int'(CFG.collars_per_ctrl);
  localparam int unsigned N = NUM_CTRL * PER_CTRL;

  // ==========================================================================
  // Clocks, resets and pins
  // ==========================================================================

  localparam int unsigned NUM_MEM = mem_slots(CFG);

  logic                       clk;
  logic                       rst_n;
  sno_otp_req_t               otp_req;
  sno_otp_rsp_t               otp_rsp;
  logic                       irq;
  logic                       busy;
  logic                       error;
  logic                       repair_ready;
  logic                       tdo;
  logic                       tdo_en;
  sno_fn_req_t  [NUM_MEM-1:0] fn_req;
  sno_fn_rsp_t  [NUM_MEM-1:0] fn_rsp;
  logic         [      N-1:0] quiesce_req;
  logic         [      N-1:0] quiesce_ack;
  sno_mem_req_t [NUM_MEM-1:0] mem_req;
  sno_mem_rsp_t [NUM_MEM-1:0] mem_rsp;
  longint                     cycle;

  initial begin
    clk = 1'b0;
    forever #1.5 clk = ~clk;
  end

  tb_apb_if apb (.clk(clk));

  assign fn_req = '0;

  // Clients give up their memories one cycle after being asked
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) quiesce_ack <= '0;
    else quiesce_ack <= quiesce_req;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ==========================================================================
  // Design, memories and OTP
  // ==========================================================================

  sno_top #(
      .CFG(CFG)
  ) dut (
      .clk_i         (clk),
      .rst_n_i       (rst_n),
      .tck_i         (1'b0),
      .trst_n_i      (1'b0),
      .tms_i         (1'b1),
      .tdi_i         (1'b0),
      .tdo_o         (tdo),
      .tdo_en_o      (tdo_en),
      .apb_req_i     (apb.req),
      .apb_rsp_o     (apb.rsp),
      .otp_req_o     (otp_req),
      .otp_rsp_i     (otp_rsp),
      .por_run_i     (1'b0),
      .irq_o         (irq),
      .busy_o        (busy),
      .error_o       (error),
      .repair_ready_o(repair_ready),
      .fn_req_i      (fn_req),
      .fn_rsp_o      (fn_rsp),
      .quiesce_req_o (quiesce_req),
      .quiesce_ack_i (quiesce_ack),
      .mem_req_o     (mem_req),
      .mem_rsp_i     (mem_rsp)
  );

  for (genvar g = 0; g < N; g++) begin : g_collar
    localparam int unsigned SLOT = slot_of(CFG, g);

    fault_macro #(
        .CFG (CFG),
        .GIDX(g)
    ) u_macro (
        .clk(clk),
        .req(mem_req[SLOT]),
        .rsp(mem_rsp[SLOT])
    );
  end

  // The bench models RAM and ROM macros only
  if (cam_slots(CFG) != 0) begin : g_no_cam
    $fatal(1, "the build has CAM collars, which this bench does not model");
  end

  tb_otp u_otp (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (otp_req),
      .rsp  (otp_rsp)
  );

  // ==========================================================================
  // Register access
  // ==========================================================================

  // With +apb_idle=N the port rests N cycles after every access. This moves
  // every session in time but must not change the plan.
  int unsigned apb_idle;

  // The controller threads share the one APB port
  class shared_apb extends apb_driver;
    bit     in_use;
    longint busy_cycles;

    function new(virtual tb_apb_if vif);
      super.new(vif);
      in_use      = 1'b0;
      busy_cycles = 0;
    endfunction

    virtual task access(bit write, logic [15:0] addr, logic [31:0] wdata,
                        output sno_status_e status, output logic [31:0] rdata);
      longint start;
      while (in_use) @(posedge vif.clk);
      in_use = 1'b1;
      start  = cycle;
      super.access(write, addr, wdata, status, rdata);
      repeat (apb_idle) @(posedge vif.clk);
      busy_cycles += cycle - start;
      in_use = 1'b0;
    endtask
  endclass

  shared_apb apb_port;
  reg_layer  regs;

  function automatic logic [15:0] ctrl_reg(int unsigned ctrl, logic [11:0] offset);
    return reg_layer::ctrl_addr(ctrl, offset);
  endfunction

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // ==========================================================================
  // One session
  // ==========================================================================

  // settle_overflow is OVERFLOW_COUNT when the last wanted fault was
  // explained, or at the end when one never was
  typedef struct {
    int unsigned fails;
    int unsigned overflow;
    int unsigned settle_overflow;
    bit          aborted;
  } outcome_t;

  // pair is the pair of the first record that a fault explains, -1 if none
  typedef struct {
    bit hit       [$];
    bit first_hit [$];
    int pair      [$];
  } hits_t;

  int unsigned sessions;
  int unsigned aborts;
  int unsigned mask_now         [NUM_CTRL];
  bit          scramble_now     [NUM_CTRL];
  int unsigned pair_count_now   [NUM_CTRL];
  logic [31:0] pair_word_now    [NUM_CTRL][MAX_PAIRS];
  int unsigned records_read;
  int unsigned pair_reads;
  int unsigned unexplained;

  // Faults that must explain a record before the FIFO is left alone
  function automatic bit all_found(bit wanted[$], bit hit[$]);
    foreach (wanted[i]) if (wanted[i] && !hit[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Pops up to count records, until each wanted fault explains one. A record
  // that no injected fault explains is an error.
  //
  // The first record that explains a fault also gives the pair that caught
  // it. Records come out in issue order, and pair 1 cannot issue before
  // first_cost cycles after the start write, so a record popped earlier is
  // from pair 0. For a later one the pair field of word 1 is read.
  task automatic pop_records(int unsigned ctrl, int unsigned count, placed_fault faults[$],
                             bit wanted[$], bit scramble, longint start, int unsigned first_cost,
                             int unsigned pair_count, ref hits_t hits, ref int unsigned popped,
                             input string what);
    logic [31:0] low;
    logic [31:0] high;
    bit          explained;
    bit          fresh;
    int          pair;
    for (int r = 0; r < int'(count) && !all_found(wanted, hits.hit); r++) begin
      regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
      records_read++;
      popped++;
      explained = 1'b0;
      fresh     = 1'b0;
      foreach (faults[i]) begin
        if (faults[i].explains(low, scramble)) begin
          if (!hits.hit[i]) fresh = 1'b1;
          explained = 1'b1;
        end
      end
      if (!explained) begin
        unexplained++;
        tb_fail($sformatf("%s: record row %0d col %0d bits %0d..%0d explained by no injected fault",
                          what, low[11:0], low[15:12], low[23:16], low[31:24]));
        foreach (faults[i]) $display("INFO:   injected %s", faults[i].describe());
      end

      pair = 0;
      if (fresh && cycle - start >= longint'(first_cost)) begin
        regs.read(ctrl_reg(ctrl, CTRL_FIFO_HIGH), high);
        pair_reads++;
        tb_check(high[31] && int'(high[22:19]) < int'(pair_count),
                 $sformatf("%s: popped record word 1 %h, not valid or pair outside the list",
                           what, high));
        pair = int'(high[22:19]);
      end
      foreach (faults[i]) begin
        if (hits.hit[i] || !faults[i].explains(low, scramble)) continue;
        hits.hit[i]       = 1'b1;
        hits.first_hit[i] = pair == 0;
        hits.pair[i]      = pair;
      end
    end
  endtask

  task automatic load_pairs(int unsigned ctrl, pair_list_t pairs);
    logic [31:0] word;
    foreach (pairs[p]) begin
      word = run_pair_word(pairs[p]);
      if (pair_word_now[ctrl][p] !== word) begin
        regs.write(ctrl_reg(ctrl, CTRL_PAIR_BASE + 12'(4 * p)), word);
        pair_word_now[ctrl][p] = word;
      end
    end
    if (pair_count_now[ctrl] != pairs.size()) begin
      regs.write(ctrl_reg(ctrl, CTRL_PAIR_COUNT), pairs.size());
      pair_count_now[ctrl] = pairs.size();
    end
  endtask

  // Runs a pair list on one collar and drains the FIFO while it runs. Once
  // every wanted fault has explained a record the session is aborted,
  // because the pairs still to come cannot change its outcome.
  task automatic run_session(int unsigned ctrl, int unsigned local_index, pair_list_t pairs,
                             bit scramble, int unsigned ops_per_word, placed_fault faults[$],
                             bit wanted[$], output outcome_t outcome, output hits_t hits);
    int unsigned gidx;
    int unsigned first_cost;
    int unsigned expected;
    int unsigned gap;
    int unsigned popped;
    logic [31:0] data;
    logic [31:0] count;
    longint      start;
    bit          done;
    bit          settled;
    string       what;
    gidx       = ctrl * PER_CTRL + local_index;
    first_cost = ops_per_word * int'(CFG.collar[gidx].depth);
    expected   = first_cost * pairs.size();
    gap        = first_cost / 2 < 1000 ? 1000 : (first_cost / 2 > 12000 ? 12000 : first_cost / 2);
    popped     = 0;
    what       = $sformatf("collar %0d pair 0 %h of %0d, scramble %0d", gidx,
                           run_pair_word(pairs[0]), pairs.size(), scramble);
    hits.hit.delete();
    hits.first_hit.delete();
    hits.pair.delete();
    foreach (faults[i]) begin
      hits.hit.push_back(1'b0);
      hits.first_hit.push_back(1'b0);
      hits.pair.push_back(-1);
    end
    outcome.aborted         = 1'b0;
    outcome.settle_overflow = 0;
    if (mask_now[ctrl] != local_index) begin
      regs.write(ctrl_reg(ctrl, CTRL_MASK), 32'(1) << local_index);
      mask_now[ctrl] = local_index;
    end
    if (scramble_now[ctrl] != scramble) begin
      regs.write(ctrl_reg(ctrl, CTRL_SESSION), 32'(scramble));
      scramble_now[ctrl] = scramble;
    end
    load_pairs(ctrl, pairs);
    start = cycle;
    regs.write({4'h0, HUB_RUN_START}, 32'(1) << ctrl);
    sessions++;

    done    = 1'b0;
    settled = 1'b0;
    while (!done) begin
      wait_cycles(settled ? 200 : gap);
      if (!settled) begin
        regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), count);
        pop_records(ctrl, count, faults, wanted, scramble, start, first_cost, pairs.size(), hits,
                    popped, what);
        if ((1'b1 inside {wanted}) && all_found(wanted, hits.hit)) begin
          settled = 1'b1;
          regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), data);
          outcome.settle_overflow = int'(data);
          regs.write({4'h0, HUB_RUN_ABORT}, 32'(1) << ctrl);
          outcome.aborted = 1'b1;
          aborts++;
        end
      end
      if (settled || cycle - start >= expected) begin
        regs.read({4'h0, HUB_RUN_STATUS}, data);
        done = data[8+ctrl] && !data[ctrl];
      end
      if (!done && cycle - start > 4 * expected + 20000) begin
        tb_fail($sformatf("%s: session not done, RUN_STATUS %h", what, data));
        break;
      end
    end

    // Counters, the rest of the records and the verdict
    regs.read(ctrl_reg(ctrl, CTRL_FAIL_COUNT), data);
    outcome.fails = int'(data);
    regs.read(ctrl_reg(ctrl, CTRL_OVERFLOW_COUNT), data);
    outcome.overflow = int'(data);
    regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), count);
    tb_check(count + popped + outcome.overflow == outcome.fails,
             $sformatf("%s: FIFO %0d + pops %0d + overflow %0d != fails %0d", what, count, popped,
                       outcome.overflow, outcome.fails));
    pop_records(ctrl, count, faults, wanted, scramble, start, first_cost, pairs.size(), hits,
                popped, what);
    if (!settled) outcome.settle_overflow = outcome.overflow;

    // An abort that crosses the result leaves the result standing
    regs.read(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * local_index)), data);
    if (outcome.aborted && data[2:0] == VERDICT_ABORTED) begin
      tb_check(data[8:5] == ERR_ABORTED,
               $sformatf("%s: aborted result with error %0d", what, data[8:5]));
    end else begin
      tb_check(data[2:0] == (outcome.fails != 0 ? VERDICT_FAIL : VERDICT_PASS),
               $sformatf("%s: verdict %0d after %0d fails", what, data[2:0], outcome.fails));
    end
  endtask

  // ==========================================================================
  // Detection campaign
  // ==========================================================================

  fault_tally  tally;
  int unsigned fault_target;
  int unsigned faults_per_run;
  int unsigned alone_runs;
  int unsigned count_detections;

  function automatic int unsigned algo_cost(algo_e algo);
    case (algo)
      ALGO_MATS_PLUS:     return 5;
      ALGO_MATS_PLUS_SIX: return 6;
      ALGO_MARCH_CM:      return 10;
      default:            return 22;
    endcase
  endfunction

  task automatic load_program(int unsigned ctrl, element_list_t elements);
    logic [31:0] data;
    foreach (elements[e]) regs.write(ctrl_reg(ctrl, CTRL_PROG_BASE + 12'(4 * e)), elements[e]);
    regs.write(ctrl_reg(ctrl, CTRL_PROG_LEN), elements.size());
    regs.write(ctrl_reg(ctrl, CTRL_PROG_COMMIT), 32'h1);
    regs.read(ctrl_reg(ctrl, CTRL_STATUS), data);
    tb_check(data[13:12] == PROG_COMMITTED,
             $sformatf("controller %0d: program state %0d after commit", ctrl, data[13:12]));
  endtask

  // Faults per run by collar size, so that their cells stay apart
  function automatic int unsigned batch_size(int unsigned gidx);
    int unsigned rows;
    rows = collar_rows(CFG.collar[gidx]) / 8;
    if (rows < 1) rows = 1;
    return rows < faults_per_run ? rows : faults_per_run;
  endfunction

  // Runs one fault alone on the collar. With no other fault present, a fail
  // count that overflows again can only be its own.
  task automatic run_alone(int unsigned ctrl, int unsigned local_index, pair_list_t pairs,
                           algo_e algo, placed_fault fault, output bit found,
                           output string caught);
    placed_fault alone [$];
    outcome_t    outcome;
    hits_t       hits;
    macro_model  mem;
    mem = memories[ctrl*PER_CTRL+local_index];
    mem.clear_faults();
    mem.add_fault(fault.desc);
    alone = '{fault};
    run_session(ctrl, local_index, pairs, 1'b1, algo_cost(algo), alone, '{1'b1}, outcome, hits);
    alone_runs++;
    found  = hits.hit[0] || outcome.overflow != 0;
    caught = "";
    if (hits.pair[0] > 0) caught = bg_name(pairs[hits.pair[0]].bg, pairs[hits.pair[0]].intra_k);
    if (!hits.hit[0] && outcome.overflow != 0) begin
      fault.by_count[algo] = 1'b1;
      caught               = "fail count";
      count_detections++;
    end
  endtask

  task automatic campaign_batch(int unsigned ctrl, int unsigned local_index, fault_batch batch);
    placed_fault faults [$];
    outcome_t    outcome;
    hits_t       hits;
    bit          wanted [$];
    bit          found;
    string       caught;
    bit          rerun;
    pair_list_t  pairs;
    pair_list_t  first_pair;
    macro_model  mem;
    int unsigned gidx;
    gidx   = batch.gidx;
    mem    = memories[gidx];
    faults = batch.faults;
    mem.clear_faults();
    foreach (faults[i]) mem.add_fault(faults[i].desc);

    for (int a = 0; a < NUM_ALGOS; a++) begin
      wanted.delete();
      foreach (faults[i]) wanted.push_back(credited(algo_e'(a), faults[i].desc.kind));
      if (!(1'b1 inside {wanted})) continue;
      pairs = session_pairs(algo_e'(a), batch.first_bg[a], batch.col_fast[a],
                            int'(CFG.collar[gidx].width));
      first_pair = '{pairs[0]};
      run_session(ctrl, local_index, pairs, 1'b1, algo_cost(algo_e'(a)), faults, wanted, outcome,
                  hits);
      foreach (faults[i]) begin
        if (!wanted[i]) continue;
        faults[i].tried[a]     = 1'b1;
        faults[i].bg[a]        = batch.first_bg[a];
        faults[i].col_fast[a]  = batch.col_fast[a];
        faults[i].pair_text[a] = list_name(pairs);
        faults[i].detected[a]  = hits.hit[i];
        faults[i].first_hit[a] = hits.first_hit[i];
        if (hits.pair[i] > 0) begin
          faults[i].caught_by[a] = bg_name(pairs[hits.pair[i]].bg, pairs[hits.pair[i]].intra_k);
        end
      end

      // Records lost to overflow before the session settled leave a fault
      // that no record explains, or one first seen after pair 0, in doubt.
      // Each such fault runs again alone, first on pair 0 and then, if still
      // unseen, on the whole list.
      if (outcome.settle_overflow == 0) continue;
      rerun = 1'b0;
      foreach (faults[i]) begin
        if (!wanted[i] || faults[i].first_hit[a]) continue;
        faults[i].overflowed[a] = 1'b1;
        rerun = 1'b1;
        run_alone(ctrl, local_index, first_pair, algo_e'(a), faults[i], found, caught);
        faults[i].first_hit[a] = found;
        if (found) faults[i].detected[a] = 1'b1;
        if (faults[i].detected[a]) continue;
        run_alone(ctrl, local_index, pairs, algo_e'(a), faults[i], found, caught);
        faults[i].detected[a]  = found;
        faults[i].caught_by[a] = caught;
      end
      if (rerun) begin
        mem.clear_faults();
        foreach (faults[i]) mem.add_fault(faults[i].desc);
      end
    end
  endtask

  // ==========================================================================
  // Bridge coverage
  // ==========================================================================

  int unsigned bridge_target;

  task automatic bridge_batch(int unsigned ctrl, int unsigned local_index, fault_batch batch);
    placed_fault faults [$];
    outcome_t    outcome;
    hits_t       hits;
    bit          wanted [$];
    run_pair_t   pair;
    macro_model  mem;
    mem    = memories[batch.gidx];
    faults = batch.faults;
    mem.clear_faults();
    foreach (faults[i]) begin
      mem.add_fault(faults[i].desc);
      wanted.push_back(1'b1);
    end

    for (int scramble = 1; scramble >= 0; scramble--) begin
      for (int v = 0; v < BRIDGE_RUNS; v++) begin
        case (v)
          0:       pair = make_run(ALG_MARCH_CM, BG_SOLID);
          1:       pair = make_run(ALG_MARCH_CM, BG_CHECKER);
          default: pair = make_run(ALG_USER, BG_CHECKER);
        endcase
        run_session(ctrl, local_index, '{pair}, 1'(scramble), v == 2 ? 4 : 10, faults, wanted,
                    outcome, hits);
        foreach (faults[i]) faults[i].bridge_hit[scramble][v] = hits.hit[i];
      end
    end
  endtask

  function automatic string percent(int unsigned part, int unsigned whole);
    if (whole == 0) return "n/a";
    return $sformatf("%0.2f%%", 100.0 * part / whole);
  endfunction

  // ==========================================================================
  // Fault plan
  // ==========================================================================

  // Every fault, bridge and session setting is drawn here from the seed,
  // before the first clock edge, so the timing of the design cannot change
  // what is measured. Each batch goes to the collar with the least estimated
  // work so far, which keeps the controllers busy for similar times.
  localparam int unsigned SESSION_CYCLES = 1500;

  fault_batch plan [$];

  function automatic longint batch_cycles(fault_batch batch);
    longint      total;
    int unsigned depth;
    bit          any;
    depth = int'(CFG.collar[batch.gidx].depth);
    if (batch.bridges) return 2 * (3 * SESSION_CYCLES + 24 * depth);
    total = 0;
    for (int a = 0; a < NUM_ALGOS; a++) begin
      any = 1'b0;
      foreach (batch.faults[i]) if (credited(algo_e'(a), batch.faults[i].desc.kind)) any = 1'b1;
      if (any) total += SESSION_CYCLES + algo_cost(algo_e'(a)) * depth;
    end
    return total;
  endfunction

  function automatic void draw_plan(fault_kind_e pool[$]);
    fault_placer   placers     [N];
    longint        load        [N];
    fault_batch    batch;
    fault_kind_e   bridge_pool [$];
    int unsigned   placed;
    int unsigned   target;
    int unsigned   gidx;
    bit            bridges;
    macro_geometry geo;
    for (int g = 0; g < N; g++) begin
      geo        = new(CFG.collar[g]);
      placers[g] = new(geo, g);
      load[g]    = 0;
    end
    bridge_pool = '{FAULT_BRIDGE_AND, FAULT_BRIDGE_OR};
    plan.delete();

    for (int phase = 0; phase < 2; phase++) begin
      bridges = phase == 1;
      target  = bridges ? bridge_target : fault_target;
      placed  = 0;
      while (placed < target) begin
        gidx = 0;
        for (int g = 1; g < N; g++) if (load[g] < load[gidx]) gidx = g;
        batch = new(gidx, bridges);
        if (bridges) placers[gidx].batch(bridge_pool, batch_size(gidx), batch.faults);
        else placers[gidx].batch(pool, batch_size(gidx), batch.faults);
        while (placed + batch.faults.size() > target && batch.faults.size() > 1) begin
          void'(batch.faults.pop_back());
        end
        placed += batch.faults.size();
        load[gidx] += batch_cycles(batch);
        plan.push_back(batch);
      end
    end
  endfunction

  // The split of the plan over the collars
  function automatic void print_plan();
    int unsigned faults  [N];
    int unsigned bridges [N];
    int unsigned batches [N];
    int unsigned digest;
    foreach (faults[g]) begin
      faults[g]  = 0;
      bridges[g] = 0;
      batches[g] = 0;
    end
    digest = 0;
    foreach (plan[b]) begin
      batches[plan[b].gidx]++;
      if (plan[b].bridges) bridges[plan[b].gidx] += plan[b].faults.size();
      else faults[plan[b].gidx] += plan[b].faults.size();
      digest = digest * 16777619 ^ plan[b].signature();
    end
    $display("INFO: fault plan of %0d batches, digest %h", plan.size(), digest);
    $display("INFO:   collar  depth  width  batches  faults  bridges");
    for (int g = 0; g < N; g++) begin
      $display("INFO:   %6d %6d %6d %8d %7d %8d", g, CFG.collar[g].depth, CFG.collar[g].width,
               batches[g], faults[g], bridges[g]);
    end
  endfunction

  `include "tb_fault_transparent.svh"

  // ==========================================================================
  // Controller threads
  // ==========================================================================

  // A controller runs the batches of its collars in plan order, faults first
  task automatic controller_thread(int unsigned ctrl);
    bit bridges_loaded;
    load_program(ctrl, mats_plus_six());
    bridges_loaded = 1'b0;
    foreach (plan[b]) begin
      if (plan[b].gidx / PER_CTRL != ctrl) continue;
      if (plan[b].bridges && !bridges_loaded) begin
        load_program(ctrl, checkerboard_test());
        bridges_loaded = 1'b1;
      end
      if (plan[b].bridges) bridge_batch(ctrl, plan[b].gidx % PER_CTRL, plan[b]);
      else campaign_batch(ctrl, plan[b].gidx % PER_CTRL, plan[b]);
    end
  endtask

  // A collar without faults must pass the longest pair list
  task automatic clean_check(int unsigned ctrl);
    outcome_t    outcome;
    hits_t       hits;
    placed_fault none   [$];
    bit          wanted [$];
    pair_list_t  pairs;
    pairs = session_pairs(ALGO_MARCH_SS, BG_CHECKER, 1'b0, int'(CFG.collar[ctrl*PER_CTRL].width));
    run_session(ctrl, 0, pairs, 1'b1, 22, none, wanted, outcome, hits);
    tb_check(outcome.fails == 0, $sformatf("controller %0d: %0d fails on a fault-free collar", ctrl,
                                           outcome.fails));
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    fault_kind_e pool [$];
    longint      start;
    int unsigned detected;
    int unsigned credited_trials;
    int unsigned first_detected;
    int unsigned bridge_tried;
    int unsigned bridge_same_word;
    int unsigned bridge_hits      [2][BRIDGE_RUNS];
    int unsigned bridge_word_hits [2][BRIDGE_RUNS];
    int unsigned bridge_march     [2];
    string       bridge_misses    [2][$];
    bit          same;
    bit          march;
    int unsigned transparent;

    rst_n   = 1'b1;
    cycle   = 0;
    apb.req = '0;
    if (!$value$plusargs("faults=%d", fault_target)) fault_target = 4000;
    if (!$value$plusargs("bridges=%d", bridge_target)) bridge_target = 400;
    if (!$value$plusargs("per_run=%d", faults_per_run)) faults_per_run = 12;
    if (!$value$plusargs("apb_idle=%d", apb_idle)) apb_idle = 0;
    if (!$value$plusargs("transparent=%d", transparent)) transparent = 0;
    if (!$value$plusargs("parts=%d", plan_parts)) plan_parts = 1;
    if (!$value$plusargs("part=%d", plan_part)) plan_part = 1;
    pool = '{FAULT_SA0, FAULT_SA1, FAULT_TF_UP, FAULT_TF_DOWN, FAULT_SOF, FAULT_CFIN, FAULT_CFID,
             FAULT_CFST, FAULT_AF_NONE, FAULT_AF_MULTI, FAULT_AF_SHARED, FAULT_AF_REMAP,
             FAULT_RDF, FAULT_DRDF, FAULT_WDF};

    if (transparent != 0) begin
      draw_transp_plan(pool);
      print_transp_plan();
    end else begin
      draw_plan(pool);
      print_plan();
    end

    for (int g = 0; g < N; g++) begin
      macro_geometry geo;
      geo         = new(CFG.collar[g]);
      memories[g] = new(geo);
      memories[g].randomize_contents();
    end
    tally    = new();
    apb_port = new(apb);
    regs     = new(apb_port);

    // Reset falls after time zero, so that a random start state sees an edge
    #0.5 rst_n = 1'b0;
    wait_cycles(20);
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 200000 && repair_ready !== 1'b1; i++) @(posedge clk);
    tb_check(repair_ready === 1'b1, "repair_ready_o not raised after reset");
    regs.lock(8'(~0));
    for (int c = 0; c < NUM_CTRL; c++) begin
      regs.write(ctrl_reg(c, CTRL_PAIR_COUNT), 32'h1);
      regs.write(ctrl_reg(c, CTRL_MASK), 32'h1);
      regs.write(ctrl_reg(c, CTRL_SESSION), 32'h1);
      mask_now[c]       = 0;
      scramble_now[c]   = 1'b1;
      pair_count_now[c] = 1;
      for (int p = 0; p < MAX_PAIRS; p++) pair_word_now[c][p] = 'x;
    end

    if (transparent != 0) begin
      transparent_campaign();
      if (tb_errors == 0) $display("PASS: transparent fault detection");
      else begin
        $display("FAIL: transparent fault detection with %0d errors", tb_errors);
        $error("transparent fault detection failed");
      end
      $finish;
    end

    start = cycle;
    for (int c = 0; c < NUM_CTRL; c++) begin
      fork
        automatic int unsigned ctrl = c;
        clean_check(ctrl);
      join_none
    end
    wait fork;
    for (int c = 0; c < NUM_CTRL; c++) begin
      fork
        automatic int unsigned ctrl = c;
        controller_thread(ctrl);
      join_none
    end
    wait fork;

    // Tally in plan order, so that the report does not depend on which
    // controller finished first
    foreach (plan[b]) if (!plan[b].bridges) foreach (plan[b].faults[i]) tally.add(plan[b].faults[i]);

    // Detection figures
    detected        = tally.total_detected();
    credited_trials = tally.total_tried();
    first_detected  = tally.total_first();
    tally.print_table(1'b1);
    foreach (tally.trial_misses[i]) begin
      $display("INFO: single-background miss: %s", tally.trial_misses[i]);
    end
    $display("INFO: single-background trials (pair 0 of each session): %0d of %0d detected (%s)",
             first_detected, credited_trials, percent(first_detected, credited_trials));
    tally.print_table(1'b0);
    foreach (tally.misses[i]) $display("INFO: miss: %s", tally.misses[i]);
    $display("INFO: %0d misses of %0d credited faults", tally.misses.size(), credited_trials);
    $display("INFO: %0d faults placed in %0d sessions, %0d of them aborted once settled",
             tally.faults, sessions, aborts);
    $display("INFO: %0d records read, %0d pair fields read, %0d alone reruns after overflow (%0d detections by count)",
             records_read, pair_reads, alone_runs, count_detections);
    $display("INFO: %0d clk cycles from the first session to the last, %0d register accesses taking %0d cycles",
             cycle - start, apb_port.accesses, apb_port.busy_cycles);
    $display("fault detection: %0d of %0d credited faults detected (%s)", detected, credited_trials,
             percent(detected, credited_trials));
    tb_check(tally.faults == fault_target,
             $sformatf("%0d faults tallied, %0d planned", tally.faults, fault_target));
    tb_check(credited_trials != 0 && 100 * detected >= 99 * credited_trials,
             $sformatf("fault detection %s is below 99%%", percent(detected, credited_trials)));

    // Bridge figures
    bridge_tried     = 0;
    bridge_same_word = 0;
    bridge_march     = '{0, 0};
    foreach (bridge_hits[s, v]) begin
      bridge_hits[s][v]      = 0;
      bridge_word_hits[s][v] = 0;
    end
    foreach (plan[b]) begin
      if (!plan[b].bridges) continue;
      foreach (plan[b].faults[i]) begin
        placed_fault fault;
        fault = plan[b].faults[i];
        same  = fault.words[0] == fault.words[1];
        bridge_tried++;
        if (same) bridge_same_word++;
        for (int s = 0; s < 2; s++) begin
          for (int v = 0; v < BRIDGE_RUNS; v++) begin
            if (!fault.bridge_hit[s][v]) continue;
            bridge_hits[s][v]++;
            if (same) bridge_word_hits[s][v]++;
          end
          march = fault.bridge_hit[s][0] || fault.bridge_hit[s][1];
          if (march) bridge_march[s]++;
          else bridge_misses[s].push_back({fault.describe(), same ? ", inside one word" : ""});
        end
      end
    end
    $display("INFO: %0d physical-neighbor bridges, %0d of them inside one word", bridge_tried,
             bridge_same_word);
    for (int s = 1; s >= 0; s--) begin
      for (int i = 0; i < bridge_misses[s].size(); i++) begin
        $display("INFO: bridge miss, scramble %s: %s", s ? "on" : "off", bridge_misses[s][i]);
      end
    end
    for (int s = 1; s >= 0; s--) begin
      $display("bridge coverage, March C- solid and checkerboard, scramble %s: %0d of %0d (%s)",
               s ? "on" : "off", bridge_march[s], bridge_tried, percent(bridge_march[s], bridge_tried));
    end
    for (int s = 1; s >= 0; s--) begin
      $display("INFO: scramble %s  March C- solid %0d (%0d in one word), March C- checkerboard %0d (%0d), checkerboard test %0d (%0d)",
               s ? "on" : "off", bridge_hits[s][0], bridge_word_hits[s][0], bridge_hits[s][1],
               bridge_word_hits[s][1], bridge_hits[s][2], bridge_word_hits[s][2]);
    end
    tb_check(bridge_tried == bridge_target,
             $sformatf("%0d bridges run, %0d planned", bridge_tried, bridge_target));

    if (tb_errors == 0) $display("PASS: fault detection");
    else begin
      $display("FAIL: fault detection with %0d errors", tb_errors);
      $error("fault detection failed");
    end
    $finish;
  end

endmodule
