// ============================================================================
// tb_transparent_client_tests.svh : functional clients around transparent runs
// ============================================================================

class test_transp_client extends tb_env;
  virtual task body();
    session_cfg session;
    apb_regs.lock(8'h02);
    tb_check(CFG.collar[sb.gidx_of(1, 6)].port_type == PORT_2P &&
             CFG.collar[sb.gidx_of(1, 8)].port_type == PORT_SP &&
             CFG.collar[sb.gidx_of(1, 9)].port_type == PORT_DP, "collars 1.6, 1.8 and 1.9 are not 2P, SP and DP");
    session             = new(1);
    session.mask        = 16'h0340;
    session.transparent = 1'b1;
    session.pairs       = '{make_pair(ALG_MATS_PLUS), make_pair(ALG_MARCH_CM, BG_SOLID, 1'b1, 1'b1),
                            intra_pair(ALG_MARCH_SS, 2)};
    keep_run(session, 800000, 1'b0, "client on 2P, SP and DP");
  endtask
endclass

class test_transp_client_abort extends tb_env;
  virtual task body();
    session_cfg session;
    apb_regs.lock(8'h02);
    session = one_transparent(1, 9, '{make_pair(ALG_MARCH_CM)});
    keep_run(session, 200000, 1'b1, "client with an abort in the test pass");
    tb_check(sb.collars[sb.gidx_of(1, 9)].result.verdict == VERDICT_ABORTED,
             $sformatf("abort in the test pass: verdict %s", sb.collars[sb.gidx_of(1, 9)].result.verdict.name()));
  endtask
endclass

// The acknowledge falls d cycles after an origin read of the test pass,
// swept so that the stop lands at every phase of the address
class test_transp_pause_origin extends tb_env;
  virtual task body();
    session_cfg  session;
    int unsigned gidx;
    int unsigned between;
    int unsigned trials;
    apb_regs.lock(8'h06);
    between = 0;
    trials  = 0;

    // MATS+ on a dual-port collar at RL 3: r, three idles, w per address
    gidx    = sb.gidx_of(1, 9);
    session = one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)});
    for (int d = 0; d < 7; d++) begin
      pause_trial(session, gidx, CUE_ORIGIN_READS, 11 + 7 * d, d,
                  $sformatf("MATS+ RL 3, %0d cycles after an origin read", d));
      between += origin_between;
      trials++;
    end

    // Seven reads ahead of the write on a single-port collar at RL 3
    gidx                 = sb.gidx_of(2, 10);
    session              = one_transparent(2, 10, '{make_pair(ALG_USER)});
    session.user_program = '{march_word(DIR_EITHER, '{OP_W0}),
                             march_word(DIR_UP, '{OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_R0, OP_W1}),
                             march_word(DIR_DOWN, '{OP_R1, OP_W0}), march_word(DIR_EITHER, '{OP_R0})};
    for (int d = 0; d < 4; d++) begin
      pause_trial(session, gidx, CUE_ORIGIN_READS, 40 + 13 * d, 2 * d,
                  $sformatf("long read run RL 3, %0d cycles after an origin read", 2 * d));
      between += origin_between;
      trials++;
    end
    $display("MEASURE: %0d of %0d pauses stopped issue between an origin read and its write", between,
             trials);
    tb_check(between > 0, "no PAUSE stopped issue between an origin read and its write");
  endtask
endclass

// A PAUSE in a down element of the prediction pass and of the test pass
class test_transp_pause_down extends tb_env;
  virtual task body();
    session_cfg  session;
    int unsigned gidx;
    int unsigned n;
    apb_regs.lock(8'h02);

    // MATS+ form: up, down, either. Prediction reads n, n and n, test pass 2n, 2n and n.
    gidx    = sb.gidx_of(1, 9);
    n       = int'(CFG.collar[gidx].depth);
    session = one_transparent(1, 9, '{make_pair(ALG_MATS_PLUS)});
    pause_trial(session, gidx, CUE_OPS, n + n / 2, 0, "MATS+, down element of the prediction pass");
    tb_check(origin_pause_test_ops == 0 && origin_pause_ops > n && origin_pause_ops < 2 * n,
             $sformatf("PAUSE after %0d operations, not in the down element of the prediction pass",
                       origin_pause_ops));
    pause_trial(session, gidx, CUE_TEST_OPS, 2 * n + n / 2, 0, "MATS+, down element of the test pass");
    tb_check(origin_pause_test_ops > 2 * n && origin_pause_test_ops < 4 * n,
             $sformatf("PAUSE after %0d test pass operations, not in its down element",
                       origin_pause_test_ops));

    // March C- on a single-port collar at RL 2, in its second down element
    gidx    = sb.gidx_of(1, 13);
    n       = int'(CFG.collar[gidx].depth);
    session = one_transparent(1, 13, '{make_pair(ALG_MARCH_CM)});
    pause_trial(session, gidx, CUE_TEST_OPS, 6 * n + n / 3, 0,
                "March C-, second down element of the test pass");
    tb_check(origin_pause_test_ops > 6 * n && origin_pause_test_ops < 8 * n,
             $sformatf("PAUSE after %0d test pass operations, not in the second down element",
                       origin_pause_test_ops));
  endtask
endclass

class test_transp_repair_grant extends tb_env;
  virtual task body();
    session_cfg         session;
    session_cfg         plain;
    sno_repair_t        entry;
    logic [31:0]        words[4];
    logic [CHAIN_W-1:0] stage;
    int unsigned        gidx;
    int unsigned        free_row;
    apb_regs.lock(8'h02);
    gidx     = sb.gidx_of(1, 13);
    free_row = 1;
    session  = one_transparent(1, 13, '{make_pair(ALG_MARCH_CM)});
    plain    = one_collar(1, 13, '{make_pair(ALG_MARCH_CM)});

    // After the power-up load the stage holds the entry with applied clear,
    // as the table does
    repair_trial(session, gidx, 1'b1, "entry without a fused repair");
    tb_check(vif.repair_ready === 1'b1, "repair_ready_o low after a transparent result with held set");

    // Applied set in the stage over a table entry without it
    read_repair_words(gidx, words);
    entry                   = entry_from_words(words);
    stage                   = entry[CHAIN_W-1:0];
    vif.update_flip[gidx]       = 1'b1;
    vif.update_flip_value[gidx] = stage | (CHAIN_W'(1) << (CHAIN_W - 1));
    vif.update_flip_count++;
    wait_cycles(2);
    repair_trial(session, gidx, 1'b0, "stage with applied over a table entry without it");
    tb_check(vif.repair_ready === 1'b0, "repair_ready_o high after a transparent result with held clear");
    vif.update_flip[gidx] = 1'b0;
    vif.update_flip_count++;

    // A spare row over a stuck cell, written by a run that is not transparent
    sb.collars[gidx].mem.add_fault(fault_at(FAULT_SA0, 21, 100));
    expect_bira = 1'b1;
    run_and_check(apb_regs, plain, 400000);
    expect_bira = 1'b0;
    read_repair_words(gidx, words);
    tb_check(words[0][13:12] == SPARE_USED && words[3][0],
             $sformatf("entry %h %h %h %h after the repair run, no spare row 0 applied", words[0],
                       words[1], words[2], words[3]));
    tb_check(vif.repair_ready === 1'b1, "repair_ready_o low after the repair run");

    // The stage holds the entry, and the spare hides the stuck cell
    repair_trial(session, gidx, 1'b1, "stage holding the repair entry");

    // Applied upset before the run
    entry = entry_from_words(words);
    stage = entry[CHAIN_W-1:0];
    vif.update_flip[gidx]       = 1'b1;
    vif.update_flip_value[gidx] = stage ^ (CHAIN_W'(1) << (CHAIN_W - 1));
    vif.update_flip_count++;
    wait_cycles(2);
    repair_trial(session, gidx, 1'b0, "stage with applied upset");

    // Row address of a free spare upset, which enables nothing. The force is
    // applied while repair_ready_o is low, as the pins move with it.
    tb_check(int'(CFG.spare_rows) > free_row && entry.rows[free_row].state == SPARE_FREE,
             "spare row 1 is not free");
    tb_check(vif.repair_ready === 1'b0, "repair_ready_o high before the second upset");
    vif.update_flip_value[gidx] = stage ^ (CHAIN_W'(1) << (free_row * (ROW_W + 2) + 3));
    vif.update_flip_count++;
    wait_cycles(2);
    repair_trial(session, gidx, 1'b0, "free spare row address upset");

    // The next run that is not transparent writes the stage again
    vif.update_flip[gidx] = 1'b0;
    vif.update_flip_count++;
    run_and_check(apb_regs, plain, 400000);
    tb_check(vif.repair_ready === 1'b1, "repair_ready_o low after the run that rewrote the stage");
    repair_trial(session, gidx, 1'b1, "stage rewritten");
    sb.collars[gidx].mem.clear_faults();
  endtask
endclass
