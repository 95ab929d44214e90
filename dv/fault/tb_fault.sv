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

  logic                 clk;
  logic                 rst_n;
  sno_otp_req_t         otp_req;
  sno_otp_rsp_t         otp_rsp;
  logic                 irq;
  logic                 busy;
  logic                 error;
  logic                 repair_ready;
  logic                 tdo;
  logic                 tdo_en;
  sno_fn_req_t  [N-1:0] fn_req;
  sno_fn_rsp_t  [N-1:0] fn_rsp;
  logic         [N-1:0] quiesce_req;
  logic         [N-1:0] quiesce_ack;
  sno_mem_req_t [N-1:0] mem_req;
  sno_mem_rsp_t [N-1:0] mem_rsp;
  longint               cycle;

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
    fault_macro #(
        .CFG (CFG),
        .GIDX(g)
    ) u_macro (
        .clk(clk),
        .req(mem_req[g]),
        .rsp(mem_rsp[g])
    );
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

  typedef struct {
    int unsigned fails;
    int unsigned overflow;
  } outcome_t;

  int unsigned sessions;
  int unsigned mask_now     [NUM_CTRL];
  bit          scramble_now [NUM_CTRL];
  int unsigned records_read;
  int unsigned unexplained;

  // Faults that must explain a record before the FIFO is left alone
  function automatic bit all_found(bit wanted[$], bit hit[$]);
    foreach (wanted[i]) if (wanted[i] && !hit[i]) return 1'b0;
    return 1'b1;
  endfunction

  // Pops up to count records, until each wanted fault explains one. A record
  // that no injected fault explains is an error.
  task automatic pop_records(int unsigned ctrl, int unsigned count, placed_fault faults[$],
                             bit wanted[$], bit scramble, ref bit hit[$], ref int unsigned popped,
                             input string what);
    logic [31:0] low;
    bit          explained;
    for (int r = 0; r < int'(count) && !all_found(wanted, hit); r++) begin
      regs.read(ctrl_reg(ctrl, CTRL_FIFO_POP), low);
      records_read++;
      popped++;
      explained = 1'b0;
      foreach (faults[i]) begin
        if (faults[i].explains(low, scramble)) begin
          hit[i]    = 1'b1;
          explained = 1'b1;
        end
      end
      if (!explained) begin
        unexplained++;
        tb_fail($sformatf("%s: record row %0d col %0d bits %0d..%0d explained by no injected fault",
                          what, low[11:0], low[15:12], low[23:16], low[31:24]));
        foreach (faults[i]) $display("INFO:   injected %s", faults[i].describe());
      end
    end
  endtask

  // Runs one pair on one collar and drains the FIFO while it runs
  task automatic run_session(int unsigned ctrl, int unsigned local_index, run_pair_t pair,
                             bit scramble, int unsigned ops_per_word, placed_fault faults[$],
                             bit wanted[$], output outcome_t outcome, output bit hit[$]);
    int unsigned gidx;
    int unsigned expected;
    int unsigned gap;
    int unsigned popped;
    logic [31:0] data;
    logic [31:0] count;
    longint      start;
    bit          done;
    string       what;
    gidx     = ctrl * PER_CTRL + local_index;
    expected = ops_per_word * int'(CFG.collar[gidx].depth);
    gap      = expected / 2 < 1000 ? 1000 : (expected / 2 > 12000 ? 12000 : expected / 2);
    popped   = 0;
    what     = $sformatf("collar %0d pair %h scramble %0d", gidx, run_pair_word(pair), scramble);
    hit.delete();
    foreach (faults[i]) hit.push_back(1'b0);
    if (mask_now[ctrl] != local_index) begin
      regs.write(ctrl_reg(ctrl, CTRL_MASK), 32'(1) << local_index);
      mask_now[ctrl] = local_index;
    end
    if (scramble_now[ctrl] != scramble) begin
      regs.write(ctrl_reg(ctrl, CTRL_SESSION), 32'(scramble));
      scramble_now[ctrl] = scramble;
    end
    regs.write(ctrl_reg(ctrl, CTRL_PAIR_BASE), run_pair_word(pair));
    regs.write({4'h0, HUB_RUN_START}, 32'(1) << ctrl);
    sessions++;

    start = cycle;
    done  = 1'b0;
    while (!done) begin
      wait_cycles(gap);
      if (cycle - start < expected && !all_found(wanted, hit)) begin
        regs.read(ctrl_reg(ctrl, CTRL_FIFO_COUNT), count);
        pop_records(ctrl, count, faults, wanted, scramble, hit, popped, what);
      end
      if (cycle - start >= expected) begin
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
    pop_records(ctrl, count, faults, wanted, scramble, hit, popped, what);
    regs.read(ctrl_reg(ctrl, CTRL_RESULT_BASE + 12'(4 * local_index)), data);
    tb_check(data[2:0] == (outcome.fails != 0 ? VERDICT_FAIL : VERDICT_PASS),
             $sformatf("%s: verdict %0d after %0d fails", what, data[2:0], outcome.fails));
  endtask

  // ==========================================================================
  // Detection campaign
  // ==========================================================================

  fault_tally  tally;
  int unsigned fault_target;
  int unsigned faults_per_run;
  int unsigned placed;
  int unsigned alone_runs;

  function automatic run_pair_t algo_pair(algo_e algo, sno_bg_e bg, bit col_fast);
    case (algo)
      ALGO_MATS_PLUS:     return make_run(ALG_MATS_PLUS, bg, col_fast);
      ALGO_MATS_PLUS_SIX: return make_run(ALG_USER, bg, col_fast);
      ALGO_MARCH_CM:      return make_run(ALG_MARCH_CM, bg, col_fast);
      default:            return make_run(ALG_MARCH_SS, bg, col_fast);
    endcase
  endfunction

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

  task automatic campaign_batch(int unsigned ctrl, int unsigned local_index, fault_placer placer,
                                fault_kind_e pool[$]);
    placed_fault faults [$];
    outcome_t    outcome;
    bit          hit    [$];
    bit          wanted [$];
    sno_bg_e     bg;
    bit          col_fast;
    run_pair_t   pair;
    macro_model  mem;
    int unsigned gidx;
    gidx = ctrl * PER_CTRL + local_index;
    mem  = memories[gidx];
    placer.batch(pool, batch_size(gidx), faults);
    while (placed + faults.size() > fault_target && faults.size() > 1) void'(faults.pop_back());
    placed += faults.size();
    mem.clear_faults();
    foreach (faults[i]) mem.add_fault(faults[i].desc);

    for (int a = 0; a < NUM_ALGOS; a++) begin
      wanted.delete();
      foreach (faults[i]) wanted.push_back(credited(algo_e'(a), faults[i].desc.kind));
      if (!(1'b1 inside {wanted})) continue;
      bg       = sno_bg_e'($urandom_range(2));
      col_fast = $urandom_range(1);
      pair     = algo_pair(algo_e'(a), bg, col_fast);
      run_session(ctrl, local_index, pair, 1'b1, algo_cost(algo_e'(a)), faults, wanted, outcome,
                  hit);
      foreach (faults[i]) begin
        if (!wanted[i]) continue;
        faults[i].tried[a]    = 1'b1;
        faults[i].bg[a]       = bg;
        faults[i].col_fast[a] = col_fast;
        faults[i].detected[a] = hit[i];
      end

      // Records lost to overflow: each fault not yet seen runs again alone,
      // where any fail at all is its own
      if (outcome.overflow == 0 || all_found(wanted, hit)) continue;
      foreach (faults[i]) begin
        placed_fault alone [$];
        bit          alone_hit [$];
        if (!wanted[i] || faults[i].detected[a]) continue;
        faults[i].overflowed[a] = 1'b1;
        alone = '{faults[i]};
        mem.clear_faults();
        mem.add_fault(faults[i].desc);
        run_session(ctrl, local_index, pair, 1'b1, algo_cost(algo_e'(a)), alone, '{1'b1}, outcome,
                    alone_hit);
        alone_runs++;
        faults[i].detected[a] = alone_hit[0] || outcome.overflow != 0;
        faults[i].by_count[a] = !alone_hit[0] && outcome.overflow != 0;
      end
      mem.clear_faults();
      foreach (faults[i]) mem.add_fault(faults[i].desc);
    end
    foreach (faults[i]) tally.add(faults[i]);
  endtask

  // ==========================================================================
  // Bridge coverage
  // ==========================================================================

  // Variants: 0 March C- solid, 1 March C- checkerboard, 2 checkerboard test
  localparam int unsigned VARIANTS = 3;

  int unsigned bridge_target;
  int unsigned bridges_placed;
  int unsigned bridge_tried;
  int unsigned bridge_same_word;
  int unsigned bridge_hits      [2][VARIANTS];
  int unsigned bridge_march     [2];
  int unsigned bridge_word_hits [2][VARIANTS];

  task automatic bridge_batch(int unsigned ctrl, int unsigned local_index, fault_placer placer);
    placed_fault faults  [$];
    outcome_t    outcome;
    bit          hit     [$];
    bit          march   [$];
    bit          wanted  [$];
    bit          same;
    run_pair_t   pair;
    macro_model  mem;
    int unsigned gidx;
    fault_kind_e pool    [$];
    gidx = ctrl * PER_CTRL + local_index;
    mem  = memories[gidx];
    pool = '{FAULT_BRIDGE_AND, FAULT_BRIDGE_OR};
    placer.batch(pool, batch_size(gidx), faults);
    while (bridges_placed + faults.size() > bridge_target && faults.size() > 1) begin
      void'(faults.pop_back());
    end
    bridges_placed += faults.size();
    bridge_tried   += faults.size();
    mem.clear_faults();
    foreach (faults[i]) mem.add_fault(faults[i].desc);
    foreach (faults[i]) begin
      if (faults[i].words[0] == faults[i].words[1]) bridge_same_word++;
      wanted.push_back(1'b1);
    end

    for (int scramble = 1; scramble >= 0; scramble--) begin
      march.delete();
      foreach (faults[i]) march.push_back(1'b0);
      for (int v = 0; v < VARIANTS; v++) begin
        case (v)
          0:       pair = make_run(ALG_MARCH_CM, BG_SOLID);
          1:       pair = make_run(ALG_MARCH_CM, BG_CHECKER);
          default: pair = make_run(ALG_USER, BG_CHECKER);
        endcase
        run_session(ctrl, local_index, pair, 1'(scramble), v == 2 ? 4 : 10, faults, wanted,
                    outcome, hit);
        foreach (faults[i]) begin
          same = faults[i].words[0] == faults[i].words[1];
          if (hit[i]) begin
            bridge_hits[scramble][v]++;
            if (same) bridge_word_hits[scramble][v]++;
            if (v < 2) march[i] = 1'b1;
          end
        end
      end
      foreach (faults[i]) if (march[i]) bridge_march[scramble]++;
    end
  endtask

  function automatic string percent(int unsigned part, int unsigned whole);
    if (whole == 0) return "n/a";
    return $sformatf("%0.2f%%", 100.0 * part / whole);
  endfunction

  // ==========================================================================
  // Controller threads
  // ==========================================================================

  task automatic controller_thread(int unsigned ctrl, fault_kind_e pool[$]);
    fault_placer   placers [$];
    fault_placer   placer;
    macro_geometry geo;
    int unsigned   turn;
    for (int k = 0; k < PER_CTRL; k++) begin
      geo    = new(CFG.collar[ctrl*PER_CTRL+k]);
      placer = new(geo, ctrl * PER_CTRL + k);
      placers.push_back(placer);
    end
    load_program(ctrl, mats_plus_six());
    turn = 0;
    while (placed < fault_target) begin
      campaign_batch(ctrl, turn % PER_CTRL, placers[turn%PER_CTRL], pool);
      turn++;
    end
    load_program(ctrl, checkerboard_test());
    while (bridges_placed < bridge_target) begin
      bridge_batch(ctrl, turn % PER_CTRL, placers[turn%PER_CTRL]);
      turn++;
    end
  endtask

  // A collar without faults must pass every algorithm
  task automatic clean_check(int unsigned ctrl);
    outcome_t    outcome;
    placed_fault none   [$];
    bit          wanted [$];
    bit          hit    [$];
    run_session(ctrl, 0, make_run(ALG_MARCH_SS, BG_CHECKER), 1'b1, 22, none, wanted, outcome, hit);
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
    int unsigned by_count;

    rst_n   = 1'b1;
    cycle   = 0;
    apb.req = '0;
    if (!$value$plusargs("faults=%d", fault_target)) fault_target = 4000;
    if (!$value$plusargs("bridges=%d", bridge_target)) bridge_target = 400;
    if (!$value$plusargs("per_run=%d", faults_per_run)) faults_per_run = 12;
    pool = '{FAULT_SA0, FAULT_SA1, FAULT_TF_UP, FAULT_TF_DOWN, FAULT_SOF, FAULT_CFIN, FAULT_CFID,
             FAULT_CFST, FAULT_AF_NONE, FAULT_AF_MULTI, FAULT_AF_SHARED, FAULT_AF_REMAP,
             FAULT_RDF, FAULT_DRDF, FAULT_WDF};

    for (int g = 0; g < N; g++) begin
      macro_geometry geo;
      geo         = new(CFG.collar[g]);
      memories[g] = new(geo);
      memories[g].randomize_contents();
    end
    tally    = new();
    apb_port = new(apb);
    regs     = new(apb_port);
    foreach (bridge_hits[s, v]) begin
      bridge_hits[s][v]      = 0;
      bridge_word_hits[s][v] = 0;
    end
    bridge_march = '{0, 0};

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
      mask_now[c]     = 0;
      scramble_now[c] = 1'b1;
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
        controller_thread(ctrl, pool);
      join_none
    end
    wait fork;

    // Detection figure
    detected        = tally.total_detected();
    credited_trials = tally.total_tried();
    by_count        = 0;
    tally.print_table();
    foreach (tally.misses[i]) $display("INFO: miss: %s", tally.misses[i]);
    $display("INFO: %0d faults placed in %0d sessions, %0d records read, %0d alone reruns after overflow",
             tally.faults, sessions, records_read, alone_runs);
    $display("INFO: %0d clk cycles from the first session to the last, %0d register accesses taking %0d cycles",
             cycle - start, apb_port.accesses, apb_port.busy_cycles);
    $display("fault detection: %0d of %0d credited faults detected (%s)", detected, credited_trials,
             percent(detected, credited_trials));
    tb_check(credited_trials != 0 && 100 * detected >= 99 * credited_trials,
             $sformatf("fault detection %s is below 99%%", percent(detected, credited_trials)));

    // Bridge figures
    $display("INFO: %0d physical-neighbor bridges, %0d of them inside one word", bridge_tried,
             bridge_same_word);
    for (int s = 1; s >= 0; s--) begin
      $display("bridge coverage, March C- solid and checkerboard, scramble %s: %0d of %0d (%s)",
               s ? "on" : "off", bridge_march[s], bridge_tried, percent(bridge_march[s], bridge_tried));
    end
    for (int s = 1; s >= 0; s--) begin
      $display("INFO: scramble %s  March C- solid %0d (%0d in one word), March C- checkerboard %0d (%0d), checkerboard test %0d (%0d)",
               s ? "on" : "off", bridge_hits[s][0], bridge_word_hits[s][0], bridge_hits[s][1],
               bridge_word_hits[s][1], bridge_hits[s][2], bridge_word_hits[s][2]);
    end

    if (tb_errors == 0) $display("PASS: fault detection");
    else begin
      $display("FAIL: fault detection with %0d errors", tb_errors);
      $error("fault detection failed");
    end
    $finish;
  end

endmodule
