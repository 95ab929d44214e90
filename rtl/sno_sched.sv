// ============================================================================
// sno_sched.sv : run scheduler, admission, quiesce and watchdog
// ============================================================================

module sno_sched #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    parameter type sb_down_t = sno_pkg::sno_sb_down_t,
    parameter type sb_up_t = sno_pkg::sno_sb_up_t,
    localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl),
    localparam int unsigned NUM_COLLARS = int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl),
    localparam int unsigned TABLE_AW = (NUM_COLLARS > 1) ? sno_pkg::clog2(NUM_COLLARS) : 1,
    localparam int unsigned TIMEOUT_W = 16,
    localparam int unsigned WATCHDOG_W = 32,
    localparam int unsigned PERIOD_W = sno_pkg::PERIOD_W
) (
    input logic clk_i,
    input logic rst_n_i,

    // Run commands and settings
    input logic                         run_start_i,
    input logic [         NUM_CTRL-1:0] run_start_mask_i,
    input logic                         run_start_infield_i,
    input logic                         run_abort_i,
    input logic [         NUM_CTRL-1:0] run_abort_mask_i,
    input logic [sno_pkg::BUDGET_W-1:0] budget_i,
    input logic [        TIMEOUT_W-1:0] quiesce_timeout_i,
    input logic [       WATCHDOG_W-1:0] watchdog_i,
    input logic                         por_run_i,
    input logic                         repair_ready_i,

    // Period timer
    input  logic [        PERIOD_W-1:0] period_i,
    input  logic                        period_restart_i,
    input  logic [        NUM_CTRL-1:0] period_mask_i,
    input  logic                        period_hold_i,
    input  logic [        NUM_CTRL-1:0] lock_apb_i,
    output logic [        NUM_CTRL-1:0] period_start_o,
    output logic [sno_pkg::COUNT_W-1:0] period_started_o,
    output logic [sno_pkg::COUNT_W-1:0] period_skipped_o,
    output logic                        period_skip_event_o,

    // Run status
    output logic [         NUM_CTRL-1:0] running_o,
    output logic [         NUM_CTRL-1:0] done_o,
    output logic [         NUM_CTRL-1:0] error_o,
    output logic [sno_pkg::BUDGET_W-1:0] weight_sum_o,
    output logic                         watchdog_event_o,
    output logic                         run_done_event_o,
    output logic                         run_error_event_o,
    output logic                         transp_fail_event_o,

    // Sideband
    output sb_down_t [NUM_CTRL-1:0] sb_down_o,
    input  logic     [NUM_CTRL-1:0] sb_down_ready_i,
    input  sb_up_t   [NUM_CTRL-1:0] sb_up_i,
    output logic     [NUM_CTRL-1:0] sb_up_ready_o,

    // Functional clients
    output logic [NUM_COLLARS-1:0] quiesce_req_o,
    input  logic [NUM_COLLARS-1:0] quiesce_ack_i,

    // Repair table
    output logic                                table_re_o,
    output logic                 [TABLE_AW-1:0] table_raddr_o,
    input  sno_pkg::sno_repair_t                table_rdata_i,
    output logic                                table_we_o,
    output logic                 [TABLE_AW-1:0] table_waddr_o,
    output sno_pkg::sno_repair_t                table_wdata_o
);

  import sno_pkg::*;

  localparam int unsigned CPC = int'(CFG.collars_per_ctrl);

  // ==========================================================================
  // Collar weights
  // ==========================================================================

  typedef logic [NUM_CTRL-1:0][MAX_COLLARS_PER_CTRL-1:0][WEIGHT_W-1:0] weight_grid_t;

  function automatic weight_grid_t weight_grid();
    weight_grid_t grid;
    grid = '0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      for (int k = 0; k < CPC; k++) grid[c][k] = CFG.collar[c*CPC+k].weight;
    end
    return grid;
  endfunction

  localparam weight_grid_t WEIGHTS = weight_grid();

  function automatic logic [WEIGHT_W-1:0] collar_weight(logic [CTRL_W-1:0] ctrl,
                                                        logic [COLLAR_W-1:0] collar);
    logic [WEIGHT_W-1:0] weight;
    weight = '0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (ctrl == CTRL_W'(c)) weight = WEIGHTS[c][collar];
    end
    return weight;
  endfunction

  function automatic logic [TABLE_AW-1:0] table_index(int unsigned ctrl,
                                                      logic [COLLAR_W-1:0] collar);
    return TABLE_AW'(ctrl * CPC + int'(collar));
  endfunction

  // ==========================================================================
  // Declarations
  // ==========================================================================

  // Run state per controller
  logic [NUM_CTRL-1:0] running, aborting;
  logic [NUM_CTRL-1:0] start_now, abort_now;
  logic abort_watchdog;
  logic [NUM_CTRL-1:0] done_error;
  logic por_owed;
  logic [NUM_CTRL-1:0] period_start;
  logic [NUM_CTRL-1:0] start_infield;

  // Run messages owed to each controller
  logic [NUM_CTRL-1:0] start_owed_q;
  logic [NUM_CTRL-1:0] start_infield_q;
  logic [NUM_CTRL-1:0] abort_owed_q;
  sno_err_e [NUM_CTRL-1:0] abort_reason_q;

  // Answer to the open admission
  logic [NUM_CTRL-1:0] answer_owed_q;
  sno_sb_down_e [NUM_CTRL-1:0] answer_kind_q;
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] answer_collar_q;
  sno_err_e [NUM_CTRL-1:0] answer_reason_q;
  sno_repair_t [NUM_CTRL-1:0] answer_repair_q;

  // Granted collar per controller
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] granted_collar;

  // Repair table writes waiting for the port
  logic [NUM_CTRL-1:0] write_owed_q;
  logic [NUM_CTRL-1:0] write_pick;
  logic [NUM_CTRL-1:0][TABLE_AW-1:0] write_index_q;
  sno_repair_t [NUM_CTRL-1:0] write_data_q;

  // Sideband registers
  sb_down_t [NUM_CTRL-1:0] down_q;
  logic [NUM_CTRL-1:0] up_ready_q;

  // Per-cycle events
  logic [NUM_CTRL-1:0] up_accept, admit, result, done_msg;
  logic [NUM_CTRL-1:0] release_collar, record_repair;
  logic [NUM_CTRL-1:0] revoke, revoked_q, deny_out_q, release_weight;
  logic [NUM_CTRL-1:0] deny_queued;
  logic [NUM_CTRL-1:0] arrive_deny, arrive_queue;
  sno_err_e [NUM_CTRL-1:0] arrive_reason;
  logic [NUM_CTRL-1:0] down_free, take_start, take_abort, take_answer, take_watch;
  logic [NUM_CTRL-1:0] watch_valid, watch_granted;
  sno_sb_down_e [NUM_CTRL-1:0] watch_kind;

  // Admission queue
  logic [NUM_CTRL-1:0] queue_pending;
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] queue_collar;
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] up_collar;
  logic queue_head_valid;
  logic [NUM_CTRL-1:0] queue_head;
  logic [CTRL_W-1:0] queue_head_ctrl;
  logic [COLLAR_W-1:0] queue_head_collar;
  logic queue_pop;

  // Service of the head
  logic serve_busy;
  logic serve_grant, serve_deny;
  sno_err_e serve_reason;
  logic [NUM_CTRL-1:0] serve_sel;
  logic [COLLAR_W-1:0] serve_collar;
  sno_repair_t serve_repair;

  // ==========================================================================
  // Sideband input decode
  // ==========================================================================

  always_comb begin
    for (int c = 0; c < NUM_CTRL; c++) begin
      up_collar[c] = sb_up_i[c].collar;
      up_accept[c] = sb_up_i[c].valid && up_ready_q[c];
      admit[c] = up_accept[c] && (sb_up_i[c].kind == SB_ADMIT);
      result[c] = up_accept[c] && (sb_up_i[c].kind == SB_RESULT);
      done_msg[c] = up_accept[c] && (sb_up_i[c].kind == SB_DONE);
      done_error[c] = sb_up_i[c].result.error != ERR_NONE;

      release_collar[c] = result[c] && watch_granted[c] && (sb_up_i[c].collar == granted_collar[c]);
      record_repair[c] = release_collar[c] && !sb_up_i[c].result.diagnostic
                         && !sb_up_i[c].result.transparent
                         && ((sb_up_i[c].result.verdict == VERDICT_PASS)
                             || (sb_up_i[c].result.verdict == VERDICT_FAIL));

      // ADMIT is denied at once for an aborted run or an oversized collar
      arrive_deny[c] = 1'b0;
      arrive_queue[c] = 1'b0;
      arrive_reason[c] = ERR_NONE;
      if (admit[c]) begin
        if (aborting[c]) begin
          arrive_deny[c]   = 1'b1;
          arrive_reason[c] = ERR_ABORTED;
        end else if (BUDGET_W'(WEIGHTS[c][sb_up_i[c].collar]) > budget_i) begin
          arrive_deny[c]   = 1'b1;
          arrive_reason[c] = ERR_BUDGET;
        end else begin
          arrive_queue[c] = 1'b1;
        end
      end
    end
  end

  // A GRANT decided but not yet sent when its controller is aborted becomes
  // DENY(ABORTED), so GRANT never follows ABORT on one channel. The weight
  // and quiesce request go when that denial leaves on the channel.
  always_comb begin
    for (int c = 0; c < NUM_CTRL; c++) begin
      revoke[c] = aborting[c] && answer_owed_q[c] && (answer_kind_q[c] == SB_GRANT);
      release_weight[c] = release_collar[c] ||
                          (deny_out_q[c] && down_q[c].valid && sb_down_ready_i[c]);
    end
  end

  // ==========================================================================
  // Run control
  // ==========================================================================

  sno_sched_run #(
      .NUM_CTRL  (NUM_CTRL),
      .WATCHDOG_W(WATCHDOG_W)
  ) u_run (
      .clk_i            (clk_i),
      .rst_n_i          (rst_n_i),
      .run_start_i      (run_start_i),
      .run_start_mask_i (run_start_mask_i),
      .run_abort_i      (run_abort_i),
      .run_abort_mask_i (run_abort_mask_i),
      .period_start_i   (period_start),
      .watchdog_i       (watchdog_i),
      .por_run_i        (por_run_i),
      .repair_ready_i   (repair_ready_i),
      .done_msg_i       (done_msg),
      .done_error_i     (done_error),
      .running_o        (running),
      .done_o           (done_o),
      .error_o          (error_o),
      .aborting_o       (aborting),
      .start_now_o      (start_now),
      .abort_now_o      (abort_now),
      .abort_watchdog_o (abort_watchdog),
      .por_owed_o       (por_owed),
      .watchdog_event_o (watchdog_event_o),
      .run_done_event_o (run_done_event_o),
      .run_error_event_o(run_error_event_o)
  );

  // ==========================================================================
  // Period timer
  // ==========================================================================

  // A controller named by the RUN_START of this cycle, or owed the power-on
  // run, counts as running for the timer, because the write or the strap
  // came first.
  logic [NUM_CTRL-1:0] period_busy;

  assign period_busy = running | (run_start_i ? run_start_mask_i : '0) | (por_owed ? '1 : '0);

  sno_sched_period #(
      .NUM_CTRL(NUM_CTRL),
      .PERIOD_W(PERIOD_W),
      .COUNT_W (COUNT_W)
  ) u_period (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .period_i    (period_i),
      .restart_i   (period_restart_i),
      .mask_i      (period_mask_i),
      .busy_i      (period_busy),
      .lock_apb_i  (lock_apb_i),
      .hold_i      (period_hold_i),
      .start_o     (period_start),
      .started_o   (period_started_o),
      .skipped_o   (period_skipped_o),
      .skip_event_o(period_skip_event_o)
  );

  assign start_infield = period_start | ((run_start_i && run_start_infield_i) ? run_start_mask_i : '0);

  // ==========================================================================
  // Run messages
  // ==========================================================================

  // A DONE that ends the run clears an ABORT still owed, because the
  // controller has nothing left to stop.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      start_owed_q    <= '0;
      start_infield_q <= '0;
      abort_owed_q    <= '0;
      abort_reason_q  <= '{default: ERR_NONE};
    end else begin
      for (int c = 0; c < NUM_CTRL; c++) begin
        if (start_now[c]) begin
          start_owed_q[c]    <= 1'b1;
          start_infield_q[c] <= start_infield[c];
        end else if (take_start[c]) begin
          start_owed_q[c] <= 1'b0;
        end

        if (abort_now[c]) begin
          abort_owed_q[c]   <= 1'b1;
          abort_reason_q[c] <= abort_watchdog ? ERR_WATCHDOG : ERR_ABORTED;
        end else if (take_abort[c] || (done_msg[c] && running[c])) begin
          abort_owed_q[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Admission queue
  // ==========================================================================

  always_comb begin
    deny_queued = queue_pending & aborting;
  end

  sno_sched_admit #(
      .CFG(CFG)
  ) u_admit (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .push_i       (arrive_queue),
      .push_collar_i(up_collar),
      .remove_i     (deny_queued),
      .eligible_i   (~aborting),
      .pop_i        (queue_pop),
      .pending_o    (queue_pending),
      .collar_o     (queue_collar),
      .head_valid_o (queue_head_valid),
      .head_o       (queue_head),
      .head_ctrl_o  (queue_head_ctrl),
      .head_collar_o(queue_head_collar)
  );

  // ==========================================================================
  // Service of the head
  // ==========================================================================

  // The repair entry is read when the head is taken and lands in the first
  // budget cycle, long before the GRANT can leave.
  assign table_re_o    = queue_pop;
  assign table_raddr_o = queue_head_index(queue_head_ctrl, queue_head_collar);

  function automatic logic [TABLE_AW-1:0] queue_head_index(logic [CTRL_W-1:0] ctrl,
                                                           logic [COLLAR_W-1:0] collar);
    logic [TABLE_AW-1:0] index;
    index = '0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (ctrl == CTRL_W'(c)) index = table_index(c, collar);
    end
    return index;
  endfunction

  sno_sched_serve #(
      .CFG(CFG)
  ) u_serve (
      .clk_i            (clk_i),
      .rst_n_i          (rst_n_i),
      .budget_i         (budget_i),
      .quiesce_timeout_i(quiesce_timeout_i),
      .aborting_i       (aborting),
      .head_valid_i     (queue_head_valid),
      .head_i           (queue_head),
      .head_collar_i    (queue_head_collar),
      .head_weight_i    (collar_weight(queue_head_ctrl, queue_head_collar)),
      .head_index_i     (table_raddr_o),
      .pop_o            (queue_pop),
      .table_rdata_i    (table_rdata_i),
      .busy_o           (serve_busy),
      .grant_o          (serve_grant),
      .deny_o           (serve_deny),
      .reason_o         (serve_reason),
      .sel_o            (serve_sel),
      .collar_o         (serve_collar),
      .repair_o         (serve_repair),
      .release_i        (release_weight),
      .granted_collar_o (granted_collar),
      .weight_sum_o     (weight_sum_o),
      .quiesce_req_o    (quiesce_req_o),
      .quiesce_ack_i    (quiesce_ack_i),
      .watch_valid_o    (watch_valid),
      .watch_kind_o     (watch_kind),
      .watch_taken_i    (take_watch),
      .watch_granted_o  (watch_granted)
  );

  // ==========================================================================
  // Answers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      answer_owed_q   <= '0;
      revoked_q       <= '0;
      deny_out_q      <= '0;
      answer_kind_q   <= '{default: SB_DENY};
      answer_collar_q <= '0;
      answer_reason_q <= '{default: ERR_NONE};
      answer_repair_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTRL; c++) begin
        if (take_answer[c]) answer_owed_q[c] <= 1'b0;

        if (down_q[c].valid && sb_down_ready_i[c]) deny_out_q[c] <= 1'b0;
        if (take_answer[c]) begin
          revoked_q[c]  <= 1'b0;
          deny_out_q[c] <= revoked_q[c];
        end
        if (revoke[c]) begin
          answer_kind_q[c]   <= SB_DENY;
          answer_reason_q[c] <= ERR_ABORTED;
          revoked_q[c]       <= 1'b1;
        end

        if (arrive_deny[c]) begin
          answer_owed_q[c]   <= 1'b1;
          answer_kind_q[c]   <= SB_DENY;
          answer_collar_q[c] <= sb_up_i[c].collar;
          answer_reason_q[c] <= arrive_reason[c];
        end else if (deny_queued[c]) begin
          answer_owed_q[c]   <= 1'b1;
          answer_kind_q[c]   <= SB_DENY;
          answer_collar_q[c] <= queue_collar[c];
          answer_reason_q[c] <= ERR_ABORTED;
        end else if ((serve_grant || serve_deny) && serve_sel[c]) begin
          answer_owed_q[c]   <= 1'b1;
          answer_kind_q[c]   <= serve_grant ? SB_GRANT : SB_DENY;
          answer_collar_q[c] <= serve_collar;
          answer_reason_q[c] <= serve_reason;
          answer_repair_q[c] <= serve_repair;
        end
      end
    end
  end

  // ==========================================================================
  // Repair table writes
  // ==========================================================================

  // Lowest controller first. A slot refills only after a whole collar test,
  // so no slot waits more than NUM_CTRL cycles.
  always_comb begin
    write_pick = '0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (write_owed_q[c] && (write_pick == '0)) write_pick[c] = 1'b1;
    end

    table_we_o    = 1'b0;
    table_waddr_o = '0;
    table_wdata_o = '0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (write_pick[c]) begin
        table_we_o    = 1'b1;
        table_waddr_o = write_index_q[c];
        table_wdata_o = write_data_q[c];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      write_owed_q  <= '0;
      write_index_q <= '0;
      write_data_q  <= '0;
    end else begin
      for (int c = 0; c < NUM_CTRL; c++) begin
        if (record_repair[c]) begin
          write_owed_q[c]  <= 1'b1;
          write_index_q[c] <= table_index(c, granted_collar[c]);
          write_data_q[c]  <= sb_up_i[c].result.repair;
        end else if (write_pick[c]) begin
          write_owed_q[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Sideband output
  // ==========================================================================

  // START goes ahead of ABORT so a run aborted before it began still starts
  // and ends with DONE. An answer goes ahead of the collar messages that
  // follow its grant.
  always_comb begin
    for (int c = 0; c < NUM_CTRL; c++) begin
      down_free[c] = !down_q[c].valid || sb_down_ready_i[c];
      take_start[c] = down_free[c] && start_owed_q[c];
      take_abort[c] = down_free[c] && !start_owed_q[c] && abort_owed_q[c];
      take_answer[c] = down_free[c] && !start_owed_q[c] && !abort_owed_q[c] && answer_owed_q[c];
      take_watch[c]  = down_free[c] && !start_owed_q[c] && !abort_owed_q[c]
                       && !answer_owed_q[c] && watch_valid[c] && !release_collar[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      down_q     <= '0;
      up_ready_q <= '0;
    end else begin
      up_ready_q <= '1;
      for (int c = 0; c < NUM_CTRL; c++) begin
        if (down_free[c]) begin
          down_q[c] <= '0;
          if (take_start[c]) begin
            down_q[c].valid   <= 1'b1;
            down_q[c].kind    <= SB_START;
            down_q[c].infield <= start_infield_q[c];
          end else if (take_abort[c]) begin
            down_q[c].valid  <= 1'b1;
            down_q[c].kind   <= SB_ABORT;
            down_q[c].reason <= abort_reason_q[c];
          end else if (take_answer[c]) begin
            down_q[c].valid  <= 1'b1;
            down_q[c].kind   <= answer_kind_q[c];
            down_q[c].collar <= answer_collar_q[c];
            down_q[c].reason <= answer_reason_q[c];
            if (answer_kind_q[c] == SB_GRANT) down_q[c].repair <= answer_repair_q[c];
          end else if (take_watch[c]) begin
            down_q[c].valid <= 1'b1;
            down_q[c].kind <= watch_kind[c];
            down_q[c].collar <= granted_collar[c];
            down_q[c].reason <= (watch_kind[c] == SB_ABORT_COLLAR) ? ERR_QUIESCE_TIMEOUT : ERR_NONE;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Transparent fails
  // ==========================================================================

  logic transp_fail;

  always_comb begin
    transp_fail = 1'b0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (result[c] && sb_up_i[c].result.transparent
          && (sb_up_i[c].result.verdict == VERDICT_FAIL)) begin
        transp_fail = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      transp_fail_event_o <= 1'b0;
    end else begin
      transp_fail_event_o <= transp_fail;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign sb_down_o      = down_q;
  assign sb_up_ready_o  = up_ready_q;
  assign running_o      = running;
  assign period_start_o = period_start;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CTRL; c++) begin : g_assert
    a_result_granted :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) result[c] |-> release_collar[c])
    else
      $error("RESULT from controller %0d for collar %0d that holds no grant", c, sb_up_i[c].collar);

    a_admit_single :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        admit[c] |-> !queue_pending[c] && !answer_owed_q[c] && !watch_granted[c]
                     && !(serve_busy && serve_sel[c]))
    else $error("second admission or grant open on controller %0d", c);

    a_admit_collar :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        admit[c] |-> (int'(sb_up_i[c].collar) < CPC))
    else $error("ADMIT from controller %0d names collar %0d", c, sb_up_i[c].collar);

    a_answer_free :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) $onehot0(
        {arrive_deny[c], deny_queued[c], (serve_grant || serve_deny) && serve_sel[c]}
    ))
    else $error("two answers at once for controller %0d", c);

    a_answer_single :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        (arrive_deny[c] || deny_queued[c]) |-> !answer_owed_q[c] || take_answer[c])
    else $error("answer slot of controller %0d overwritten", c);

    a_down_hold :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        down_q[c].valid && !sb_down_ready_i[c] |=> $stable(
        down_q[c]
    ))
    else $error("sideband message to controller %0d changed before it was taken", c);

    a_write_single :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) record_repair[c] |-> !write_owed_q[c])
    else $error("repair write of controller %0d overwritten", c);

    a_start_flag :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        start_now[c] |=> start_infield_q[c] == $past(
        period_start[c] || (run_start_i && run_start_infield_i && run_start_mask_i[c])
    ))
    else $error("START of controller %0d keeps the wrong in-field flag", c);
  end

  a_period_start_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      period_start != '0 |-> (period_start == period_mask_i) && !period_hold_i &&
                             ((period_mask_i & (running | ~lock_apb_i)) == '0) && !por_owed &&
                             !(run_start_i && ((run_start_mask_i & period_mask_i) != '0)))
  else $error("period timer started a run that a condition forbids");
`endif

endmodule
