// ============================================================================
// sno_ctrl.sv : March controller with its ring node
// ============================================================================

module sno_ctrl
  import sno_pkg::*;
#(
    parameter sno_cfg_t CFG = SNO_CFG_DEFAULT,
    parameter int unsigned IDX = 0,
    parameter type flit_t = sno_flit_t,
    parameter type sb_down_t = sno_sb_down_t,
    parameter type sb_up_t = sno_sb_up_t,
    parameter type tbus_req_t = sno_tbus_req_t,
    parameter type tbus_rsp_t = sno_tbus_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_n_i,
    input  flit_t     ring_i,
    output flit_t     ring_o,
    input  sb_down_t  sb_down_i,
    output logic      sb_down_ready_o,
    output sb_up_t    sb_up_o,
    input  logic      sb_up_ready_i,
    output tbus_req_t tbus_req_o,
    input  tbus_rsp_t tbus_rsp_i
);

  // ==========================================================================
  // Ring node
  // ==========================================================================

  logic                       reg_req_valid;
  sno_reg_req_t               reg_req;
  logic                       reg_rsp_valid;
  sno_acc_rsp_t               reg_rsp;
  logic         [COUNT_W-1:0] node_drop;
  logic         [COUNT_W-1:0] node_stale;
  logic         [COUNT_W-1:0] node_replay;

  sno_net_node #(
      .CFG   (CFG),
      .IDX   (IDX),
      .flit_t(flit_t)
  ) u_node (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .ring_i         (ring_i),
      .ring_o         (ring_o),
      .reg_req_valid_o(reg_req_valid),
      .reg_req_o      (reg_req),
      .reg_rsp_valid_i(reg_rsp_valid),
      .reg_rsp_i      (reg_rsp),
      .drop_count_o   (node_drop),
      .stale_count_o  (node_stale),
      .replay_count_o (node_replay)
  );

  // ==========================================================================
  // Register block
  // ==========================================================================

  logic            [MAX_COLLARS_PER_CTRL-1:0] mask;
  logic                                       scramble_en;
  logic                                       transparent;
  logic            [                     4:0] pair_count;
  logic            [                     4:0] prog_len;
  logic                                       prog_we;
  logic            [              ELEM_W-1:0] prog_index;
  logic            [          REG_DATA_W-1:0] prog_wdata;
  logic                                       prog_word_ok;
  logic            [          REG_DATA_W-1:0] prog_rdata;
  logic                                       pair_we;
  logic            [              PAIR_W-1:0] pair_index;
  logic            [          REG_DATA_W-1:0] pair_wdata;
  logic                                       pair_word_ok;
  logic            [          REG_DATA_W-1:0] pair_rdata;
  logic                                       prog_len_we;
  logic                                       commit;
  logic                                       commit_busy;
  sno_prog_state_e                            prog_state;
  sno_reject_e                                reject;
  logic                                       transp_ok;
  sno_trule_e                                 transp_rule;
  sno_refusal_e                               transp_refusal;
  sno_refusal_e                               refusal;
  logic                                       needs_program;
  logic                                       running;
  logic                                       finished;
  sno_err_e                                   session_error;
  logic                                       result_we;
  logic            [            COLLAR_W-1:0] result_index;
  sno_result_t                                result;
  logic            [          REG_DATA_W-1:0] resume_point;
  logic            [          REG_DATA_W-1:0] resume_addr;
  logic                                       pop;
  logic                                       pop_valid;
  sno_fail_rec_t                              pop_rec;
  logic                                       pop_hit;
  logic            [                     5:0] fifo_count;
  logic            [             COUNT_W-1:0] fail_count;
  logic            [             COUNT_W-1:0] overflow_count;
  logic            [             COUNT_W-1:0] pop_count;
  logic                                       sig_valid;
  logic            [            COLLAR_W-1:0] sig_collar;
  logic            [              PAIR_W-1:0] sig_pair;
  sno_bg_e                                    sig_bg;
  logic            [          MISR_MAX_W-1:0] sig_pred;
  logic            [          MISR_MAX_W-1:0] sig_seen;
  logic                                       sig_last_valid;
  logic                                       sig_last_mismatch;
  logic            [            COLLAR_W-1:0] sig_last_collar;
  logic            [              PAIR_W-1:0] sig_last_pair;
  logic            [          MISR_MAX_W-1:0] sig_last;
  logic                                       expect_we;
  logic                                       expect_re;
  logic            [            COLLAR_W-1:0] expect_entry;
  logic            [                     2:0] expect_word;
  logic            [          REG_DATA_W-1:0] expect_wdata;
  logic            [          MISR_MAX_W-1:0] expect_value;
  logic            [MAX_COLLARS_PER_CTRL-1:0] expect_valid;
  logic                                       expect_hold;
  logic                                       sig_named;
  logic                                       cmp_clear;
  logic            [            COLLAR_W-1:0] collar;
  logic                                       stopped;
  logic            [                    15:0] diag_stop;
  logic            [                     1:0] read_copies_m1;
  logic                                       restart_en;
  logic            [              ELEM_W-1:0] restart_element;
  logic            [              ADDR_W-1:0] restart_sweep;
  logic                                       resume;

  sno_ctrl_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_n_i          (rst_n_i),
      .reg_req_valid_i  (reg_req_valid),
      .reg_req_i        (reg_req),
      .reg_rsp_valid_o  (reg_rsp_valid),
      .reg_rsp_o        (reg_rsp),
      .mask_o           (mask),
      .scramble_en_o    (scramble_en),
      .transparent_o    (transparent),
      .pair_count_o     (pair_count),
      .prog_len_o       (prog_len),
      .prog_we_o        (prog_we),
      .prog_index_o     (prog_index),
      .prog_wdata_o     (prog_wdata),
      .prog_word_ok_i   (prog_word_ok),
      .prog_rdata_i     (prog_rdata),
      .pair_we_o        (pair_we),
      .pair_index_o     (pair_index),
      .pair_wdata_o     (pair_wdata),
      .pair_word_ok_i   (pair_word_ok),
      .pair_rdata_i     (pair_rdata),
      .prog_len_we_o    (prog_len_we),
      .commit_o         (commit),
      .commit_busy_i    (commit_busy),
      .prog_state_i     (prog_state),
      .reject_i         (reject),
      .transp_ok_i      (transp_ok),
      .transp_rule_i    (transp_rule),
      .refusal_i        (refusal),
      .running_i        (running),
      .stopped_i        (stopped),
      .finished_i       (finished),
      .session_error_i  (session_error),
      .collar_i         (collar),
      .results_clear_i  (cmp_clear),
      .result_we_i      (result_we),
      .result_index_i   (result_index),
      .result_i         (result),
      .resume_point_i   (resume_point),
      .resume_addr_i    (resume_addr),
      .diag_stop_o      (diag_stop),
      .read_copies_m1_o (read_copies_m1),
      .restart_en_o     (restart_en),
      .restart_element_o(restart_element),
      .restart_sweep_o  (restart_sweep),
      .resume_o         (resume),
      .pop_o            (pop),
      .pop_valid_i      (pop_valid),
      .pop_rec_i        (pop_rec),
      .pop_hit_i        (pop_hit),
      .fifo_count_i     (fifo_count),
      .fail_count_i     (fail_count),
      .overflow_count_i (overflow_count),
      .pop_count_i      (pop_count),
      .sig_valid_i      (sig_valid),
      .sig_collar_i     (sig_collar),
      .sig_pair_i       (sig_pair),
      .sig_bg_i         (sig_bg),
      .sig_pred_i       (sig_pred),
      .sig_seen_i       (sig_seen),
      .last_valid_i     (sig_last_valid),
      .last_mismatch_i  (sig_last_mismatch),
      .last_collar_i    (sig_last_collar),
      .last_pair_i      (sig_last_pair),
      .last_sig_i       (sig_last),
      .expect_we_o      (expect_we),
      .expect_re_o      (expect_re),
      .expect_entry_o   (expect_entry),
      .expect_word_o    (expect_word),
      .expect_wdata_o   (expect_wdata),
      .expect_entry_i   (expect_value),
      .expect_valid_i   (expect_valid),
      .expect_hold_i    (expect_hold),
      .node_drop_i      (node_drop),
      .node_stale_i     (node_stale),
      .node_replay_i    (node_replay)
  );

  // ==========================================================================
  // Expected signatures
  // ==========================================================================

  // Collar kinds
  localparam logic [MAX_COLLARS-1:0] ROM_COLLARS = rom_collars(CFG);
  localparam logic [MAX_COLLARS-1:0] CAM_COLLARS = cam_collars(CFG);
  localparam logic [MAX_COLLARS-1:0] NOREPAIR_COLLARS = norepair_collars(CFG);

  logic [MAX_COLLARS_PER_CTRL-1:0] collar_rom;
  logic [MAX_COLLARS_PER_CTRL-1:0] collar_cam;
  logic [MAX_COLLARS_PER_CTRL-1:0] collar_norepair;

  for (genvar index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin : g_kind
    localparam int unsigned GIDX = IDX * int'(CFG.collars_per_ctrl) + index;
    localparam bit IN_BUILD = index < int'(CFG.collars_per_ctrl);

    assign collar_rom[index]      = IN_BUILD && ROM_COLLARS[GIDX];
    assign collar_cam[index]      = IN_BUILD && CAM_COLLARS[GIDX];
    assign collar_norepair[index] = IN_BUILD && NOREPAIR_COLLARS[GIDX];
  end

  // A ROM collar is compared with its constant instead

  sno_ctrl_sig #(
      .CFG(CFG)
  ) u_sig (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_i),
      .we_i     (expect_we),
      .re_i     (expect_re),
      .entry_i  (expect_entry),
      .word_i   (expect_word),
      .wdata_i  (expect_wdata),
      .entry_o  (expect_value),
      .valid_o  (expect_valid),
      .running_i(running),
      .collar_i (collar)
  );

  // ==========================================================================
  // Session control
  // ==========================================================================

  logic        own;
  logic        repair_we;
  sno_repair_t repair;
  logic        collar_start;
  logic        hold;
  logic        seq_abort;
  logic        seq_done;
  logic        restore;
  logic        pair_na;
  logic        interact_na;
  logic        pipe_busy;
  logic        cmp_busy;
  logic        fail_seen;
  logic        stop_hit;
  logic        seq_restart;

  logic        bira_start;
  logic        bira_finish;
  sno_repair_t bira_entry;
  logic        bira_done;
  sno_bira_e   bira_status;
  sno_repair_t bira_repair;
  logic        bira_new_alloc;

  sno_ctrl_run #(
      .CFG      (CFG),
      .sb_down_t(sb_down_t),
      .sb_up_t  (sb_up_t)
  ) u_run (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .sb_down_i       (sb_down_i),
      .sb_down_ready_o (sb_down_ready_o),
      .sb_up_o         (sb_up_o),
      .sb_up_ready_i   (sb_up_ready_i),
      .mask_i          (mask),
      .needs_program_i (needs_program),
      .prog_state_i    (prog_state),
      .transparent_i   (transparent),
      .transp_refusal_i(transp_refusal),
      .sig_named_i     (sig_named),
      .refusal_o       (refusal),
      .own_o           (own),
      .collar_o        (collar),
      .own_gnt_i       (tbus_rsp_i.own_gnt),
      .rom_i           (collar_rom[collar]),
      .cam_i           (collar_cam[collar]),
      .norepair_i      (collar_norepair[collar]),
      .repair_we_o     (repair_we),
      .repair_o        (repair),
      .repair_back_i   (tbus_rsp_i.repair),
      .collar_start_o  (collar_start),
      .hold_o          (hold),
      .seq_abort_o     (seq_abort),
      .seq_done_i      (seq_done),
      .restore_i       (restore),
      .pair_na_i       (pair_na),
      .interact_na_i   (interact_na),
      .bira_start_o    (bira_start),
      .bira_finish_o   (bira_finish),
      .bira_entry_o    (bira_entry),
      .bira_done_i     (bira_done),
      .bira_status_i   (bira_status),
      .bira_repair_i   (bira_repair),
      .bira_new_alloc_i(bira_new_alloc),
      .cmp_clear_o     (cmp_clear),
      .pipe_busy_i     (pipe_busy),
      .cmp_busy_i      (cmp_busy),
      .fail_seen_i     (fail_seen),
      .diag_stop_i     (diag_stop),
      .read_copies_m1_i(read_copies_m1),
      .stop_hit_i      (stop_hit),
      .resume_i        (resume),
      .restart_en_i    (restart_en),
      .seq_restart_o   (seq_restart),
      .stopped_o       (stopped),
      .running_o       (running),
      .finished_o      (finished),
      .session_error_o (session_error),
      .result_we_o     (result_we),
      .result_index_o  (result_index),
      .result_o        (result)
  );

  // ==========================================================================
  // Sequencer and address generator
  // ==========================================================================

  sno_seq_op_t                seq_op;
  logic        [  ADDR_W-1:0] op_sweep;
  logic                       op_check;
  logic                       op_bira;
  logic                       op_first;
  logic                       op_last;
  logic                       seq_busy;
  logic        [  PAIR_W-1:0] resume_pair;
  logic        [  ELEM_W-1:0] resume_element;
  logic        [REPEAT_W-1:0] resume_repeat;
  logic        [ OPIDX_W-1:0] resume_op;
  logic        [  ADDR_W-1:0] resume_sweep;

  sno_seq #(
      .CFG(CFG),
      .IDX(IDX)
  ) u_seq (
      .clk_i            (clk_i),
      .rst_n_i          (rst_n_i),
      .prog_we_i        (prog_we),
      .prog_index_i     (prog_index),
      .prog_wdata_i     (prog_wdata),
      .prog_word_ok_o   (prog_word_ok),
      .prog_rdata_o     (prog_rdata),
      .pair_we_i        (pair_we),
      .pair_index_i     (pair_index),
      .pair_wdata_i     (pair_wdata),
      .pair_word_ok_o   (pair_word_ok),
      .pair_rdata_o     (pair_rdata),
      .prog_len_i       (prog_len),
      .prog_len_we_i    (prog_len_we),
      .pair_count_i     (pair_count),
      .commit_i         (commit),
      .commit_busy_o    (commit_busy),
      .prog_state_o     (prog_state),
      .reject_o         (reject),
      .transp_ok_o      (transp_ok),
      .transp_rule_o    (transp_rule),
      .transp_refusal_o (transp_refusal),
      .sig_named_o      (sig_named),
      .sig_valid_i      (expect_valid[collar]),
      .needs_program_o  (needs_program),
      .collar_start_i   (collar_start),
      .collar_i         (collar),
      .scramble_en_i    (scramble_en),
      .transparent_i    (transparent),
      .hold_i           (hold),
      .abort_i          (seq_abort),
      .read_copies_m1_i (read_copies_m1),
      .restart_i        (seq_restart),
      .restart_element_i(restart_element),
      .restart_sweep_i  (restart_sweep),
      .op_o             (seq_op),
      .done_o           (seq_done),
      .restore_o        (restore),
      .op_sweep_o       (op_sweep),
      .op_check_o       (op_check),
      .op_bira_o        (op_bira),
      .op_first_o       (op_first),
      .op_last_o        (op_last),
      .busy_o           (seq_busy),
      .pair_na_o        (pair_na),
      .interact_na_o    (interact_na),
      .resume_pair_o    (resume_pair),
      .resume_element_o (resume_element),
      .resume_repeat_o  (resume_repeat),
      .resume_op_o      (resume_op),
      .resume_sweep_o   (resume_sweep)
  );

  always_comb begin
    resume_point = '0;
    resume_point[3:0] = resume_pair;
    resume_point[7:4] = resume_element;
    resume_point[11:8] = resume_repeat;
    resume_point[14:12] = resume_op;
    resume_addr = '0;
    resume_addr[ADDR_W-1:0] = resume_sweep;
  end

  // ==========================================================================
  // Test bus stage
  // ==========================================================================

  sno_seq_op_t issue_q;
  logic        issue_check_q;
  logic        issue_bira_q;
  logic        issue_first_q;
  logic        issue_last_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      issue_q       <= '0;
      issue_check_q <= 1'b0;
      issue_bira_q  <= 1'b0;
      issue_first_q <= 1'b0;
      issue_last_q  <= 1'b0;
    end else begin
      issue_q       <= seq_op;
      issue_check_q <= op_check;
      issue_bira_q  <= op_bira;
      issue_first_q <= op_first;
      issue_last_q  <= op_last;
    end
  end

  assign pipe_busy = seq_op.valid || issue_q.valid;

  always_comb begin
    tbus_req_o           = '0;
    tbus_req_o.own       = own;
    tbus_req_o.collar    = collar;
    tbus_req_o.main_b    = issue_q.main_b;
    tbus_req_o.op.en     = issue_q.valid;
    tbus_req_o.op.we     = issue_q.we;
    tbus_req_o.op.addr   = issue_q.addr;
    tbus_req_o.op.desc   = issue_q.desc;
    tbus_req_o.pair.en   = issue_q.valid && issue_q.pair_en;
    tbus_req_o.pair.we   = 1'b1;
    tbus_req_o.pair.addr = issue_q.pair_addr;
    tbus_req_o.pair.desc = issue_q.pair_desc;
    tbus_req_o.repair_we = repair_we;
    tbus_req_o.repair    = repair;
  end

  // ==========================================================================
  // Comparator
  // ==========================================================================

  logic fail_valid;
  sno_fail_rec_t fail_rec;
  logic [DATA_W-1:0] fail_syndrome;
  logic cmp_sig_hold;

  // The syndrome and sweep index are for diagnosis, which reads them later
  logic unused_fail_stream;
  assign unused_fail_stream = ^{fail_syndrome, op_sweep, seq_busy, fail_rec};

  sno_cmp #(
      .CFG(CFG),
      .IDX(IDX)
  ) u_cmp (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .clear_i         (cmp_clear),
      .collar_start_i  (collar_start),
      .collar_i        (collar),
      .issue_i         (issue_q),
      .tbus_rsp_i      (tbus_rsp_i),
      .issue_check_i   (issue_check_q),
      .issue_first_i   (issue_first_q),
      .issue_last_i    (issue_last_q),
      .pop_i           (pop),
      .pop_valid_o     (pop_valid),
      .pop_rec_o       (pop_rec),
      .pop_hit_o       (pop_hit),
      .fifo_count_o    (fifo_count),
      .fail_count_o    (fail_count),
      .overflow_count_o(overflow_count),
      .pop_count_o     (pop_count),
      .fail_valid_o    (fail_valid),
      .fail_rec_o      (fail_rec),
      .fail_syndrome_o (fail_syndrome),
      .busy_o          (cmp_busy),
      .fail_seen_o     (fail_seen),
      .sig_valid_o     (sig_valid),
      .sig_collar_o    (sig_collar),
      .sig_pair_o      (sig_pair),
      .sig_bg_o        (sig_bg),
      .sig_pred_o      (sig_pred),
      .sig_seen_o      (sig_seen),
      .sig_expect_i    (expect_value),
      .sig_hold_o      (cmp_sig_hold),
      .last_valid_o    (sig_last_valid),
      .last_mismatch_o (sig_last_mismatch),
      .last_collar_o   (sig_last_collar),
      .last_pair_o     (sig_last_pair),
      .last_sig_o      (sig_last)
  );

  // The table port stays on the running entry from the issue of the last
  // read of a signature pass until its compare.
  assign expect_hold = cmp_sig_hold || (seq_op.valid && seq_op.signature && seq_op.pass_last);

  // ==========================================================================
  // Stop on the nth fail
  // ==========================================================================

  // FAIL_COUNT has taken the new fail in the cycle after fail_valid, and it
  // rises by one at most, so the equal test sees every count exactly once.
  logic fail_counted_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fail_counted_q <= 1'b0;
    end else begin
      fail_counted_q <= fail_valid;
    end
  end

  assign stop_hit = fail_counted_q && diag_stop != '0 && fail_count == COUNT_W'(diag_stop);

  // ==========================================================================
  // Redundancy analysis
  // ==========================================================================

  // BIRA names rows by the address driven to the macro, so the physical row
  // of a fail record is mapped back through the collar's row permutation.
  logic [MAX_COLLARS_PER_CTRL-1:0][  ROW_W-1:0] macro_row;
  logic [MAX_COLLARS_PER_CTRL-1:0][WIDTH_W-1:0] collar_width;
  logic [MAX_COLLARS_PER_CTRL-1:0][  LAT_W-1:0] collar_latency;

  for (genvar index = 0; index < MAX_COLLARS_PER_CTRL; index++) begin : g_geometry
    localparam int unsigned GIDX = IDX * int'(CFG.collars_per_ctrl) + index;
    localparam sno_collar_cfg_t GEOMETRY = CFG.collar[GIDX];

    always_comb begin
      for (int bit_index = 0; bit_index < ROW_W; bit_index++) begin
        macro_row[index][bit_index] = fail_rec.row[GEOMETRY.row_perm[bit_index]];
      end
    end

    assign collar_width[index]   = GEOMETRY.width;
    assign collar_latency[index] = GEOMETRY.latency;
  end

  // BIRA gate
  // A restart replay keeps BIRA input off past the restart point until the
  // mark, so the gate of each read travels beside the comparator pipeline and
  // meets its fail RL + 5 cycles after the test bus stage.
  localparam int unsigned GATE_LEN = (1 << LAT_W) + 4;

  typedef struct packed {
    logic read;
    logic bira;
  } gate_t;

  gate_t [GATE_LEN-1:0] gate_line_q;
  gate_t                gate_tap;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      gate_line_q <= '0;
    end else begin
      gate_line_q <= {
        gate_line_q[GATE_LEN-2:0],
        gate_t
'{read: issue_q.valid && !issue_q.we && issue_last_q && issue_check_q, bira: issue_bira_q}
      };
    end
  end

  assign gate_tap = gate_line_q[32'(collar_latency[collar])+4];

  logic             bira_fail_valid_q;
  logic [ROW_W-1:0] bira_row_q;
  logic [BIT_W-1:0] bira_first_q;
  logic [BIT_W-1:0] bira_last_q;
  logic [BIT_W-1:0] bira_count_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      bira_fail_valid_q <= 1'b0;
      bira_row_q        <= '0;
      bira_first_q      <= '0;
      bira_last_q       <= '0;
      bira_count_q      <= '0;
    end else begin
      bira_fail_valid_q <= fail_valid && gate_tap.bira && !fail_rec.signature && !fail_rec.cam;
      bira_row_q        <= scramble_en ? macro_row[collar] : fail_rec.row;
      bira_first_q      <= fail_rec.first_bit;
      bira_last_q       <= fail_rec.last_bit;
      bira_count_q      <= fail_rec.bit_count;
    end
  end

  sno_bira #(
      .CFG(CFG)
  ) u_bira (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .start_i     (bira_start),
      .entry_i     (bira_entry),
      .width_i     (collar_width[collar]),
      .fail_valid_i(bira_fail_valid_q),
      .fail_row_i  (bira_row_q),
      .first_bit_i (bira_first_q),
      .last_bit_i  (bira_last_q),
      .bit_count_i (bira_count_q),
      .finish_i    (bira_finish),
      .done_o      (bira_done),
      .status_o    (bira_status),
      .repair_o    (bira_repair),
      .new_alloc_o (bira_new_alloc)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Operations only while the collar is owned
  assert property (@(posedge clk_i) disable iff (!rst_n_i) tbus_req_o.op.en |-> tbus_req_o.own)
  else $error("sno_ctrl: operation issued without ownership");

  // BIRA gate aligned with the fail it passes. A signature record follows the
  // last read of a test pass and has no read of its own.
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   fail_valid |-> gate_tap.read || fail_rec.signature)
  else $error("sno_ctrl: fail without a checked read at the BIRA gate tap");

  // Signature records never reach BIRA
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   fail_valid && fail_rec.signature |=> !bira_fail_valid_q)
  else $error("sno_ctrl: signature record passed to BIRA");

  // Signature reads raise no fail and never reach BIRA
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   issue_q.valid && issue_q.signature |-> !issue_q.we && !issue_check_q &&
                                                          !issue_bira_q)
  else $error("sno_ctrl: signature read checked, passed to BIRA or writing");

  // A ROM collar is only read
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   tbus_req_o.op.en && collar_rom[collar] |-> !tbus_req_o.op.we &&
                                                              !tbus_req_o.pair.en &&
                                                              issue_q.signature)
  else $error("sno_ctrl: ROM collar sent an operation other than a signature read");

  // A CAM collar takes single port-a writes and searches, each search checked
  // once and kept from BIRA
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   tbus_req_o.op.en && collar_cam[collar] |->
                   !tbus_req_o.pair.en && !tbus_req_o.main_b && !tbus_req_o.repair_we &&
                   !issue_q.signature && !issue_bira_q &&
                   (issue_q.we || (issue_check_q && issue_first_q && issue_last_q)))
  else $error("sno_ctrl: CAM collar sent a paired, grouped or BIRA operation");

  // CAM records never reach BIRA
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   fail_valid && fail_rec.cam |=> !bira_fail_valid_q)
  else $error("sno_ctrl: CAM record passed to BIRA");

  // No CAM operation in a transparent session
  cam_transparent_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   tbus_req_o.op.en && collar_cam[collar] |-> !transparent)
  else $error("sno_ctrl: CAM collar sent an operation in a transparent session");

  // CAM-ML cut before its last operation must be followed on the bus by one
  // invalidating write of each entry, in order, before the RESULT. The count
  // restarts on any other operation, so M6 writes never add up to a sweep.
  typedef logic [MAX_COLLARS_PER_CTRL-1:0][DEPTH_W-1:0] cam_entries_t;

  function automatic cam_entries_t cam_entries_table();
    cam_entries_t table_value;
    int unsigned  global_index;
    table_value = '0;
    for (int unsigned index = 0; index < int'(CFG.collars_per_ctrl); index++) begin
      global_index = IDX * int'(CFG.collars_per_ctrl) + index;
      if (global_index < MAX_COLLARS && CAM_COLLARS[global_index]) begin
        table_value[index] = CFG.collar[global_index].depth;
      end
    end
    return table_value;
  endfunction

  localparam cam_entries_t CAM_ENTRIES = cam_entries_table();

  logic               cam_started_q;
  logic               cam_ended_q;
  logic [DEPTH_W-1:0] cam_swept_q;
  logic               cam_invalidate;

  assign cam_invalidate = tbus_req_o.op.en && tbus_req_o.op.we && !tbus_req_o.op.desc.cam_valid;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cam_started_q <= 1'b0;
      cam_ended_q   <= 1'b0;
      cam_swept_q   <= '0;
    end else if (collar_start) begin
      cam_started_q <= collar_cam[collar] && !transparent;
      cam_ended_q   <= 1'b0;
      cam_swept_q   <= '0;
    end else if (result_we) begin
      cam_started_q <= 1'b0;
    end else if (tbus_req_o.op.en) begin
      if (issue_q.last) cam_ended_q <= 1'b1;
      if (cam_invalidate && tbus_req_o.op.addr == ADDR_W'(cam_swept_q) &&
          cam_swept_q < CAM_ENTRIES[collar]) begin
        cam_swept_q <= cam_swept_q + 1'b1;
      end else begin
        cam_swept_q <= DEPTH_W'(cam_invalidate && tbus_req_o.op.addr == '0);
      end
    end
  end

  cam_sweep_before_result :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   result_we && cam_started_q && !cam_ended_q |->
                   result.verdict == VERDICT_ABORTED && cam_swept_q == CAM_ENTRIES[collar])
  else $error("sno_ctrl: CAM RESULT after a cut CAM-ML without a whole invalidate sweep");

  // Reads only on the test bus while a signature pass is open
  logic bus_sig_open_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) bus_sig_open_q <= 1'b0;
    else if (collar_start) bus_sig_open_q <= 1'b0;
    else if (issue_q.valid && issue_q.signature) bus_sig_open_q <= !issue_q.pass_last;
  end

  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   bus_sig_open_q && tbus_req_o.op.en |-> issue_q.signature &&
                                                          !tbus_req_o.op.we &&
                                                          !tbus_req_o.pair.en)
  else $error("sno_ctrl: write or paired operation inside a signature pass");

  // The expected signature is the running entry when it is compared
  assert property (@(posedge clk_i) disable iff (!rst_n_i) expect_re |=> !expect_hold)
  else $error("sno_ctrl: SIG_EXPECT port lent while a signature compare was pending");

  // Scheduler abort handled by the run control
  assert property (@(posedge clk_i) disable iff (!rst_n_i) seq_op.valid |-> running)
  else $error("sno_ctrl: sequencer issues outside a session");
`endif

endmodule
