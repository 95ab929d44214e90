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
    localparam int unsigned WATCHDOG_W = 32
) (
    input logic clk_i,
    input logic rst_n_i,

    // Run commands and settings
    input logic                         run_start_i,
    input logic [         NUM_CTRL-1:0] run_start_mask_i,
    input logic                         run_abort_i,
    input logic [         NUM_CTRL-1:0] run_abort_mask_i,
    input logic [sno_pkg::BUDGET_W-1:0] budget_i,
    input logic [        TIMEOUT_W-1:0] quiesce_timeout_i,
    input logic [       WATCHDOG_W-1:0] watchdog_i,
    input logic                         por_run_i,
    input logic                         repair_ready_i,

    // Run status
    output logic [         NUM_CTRL-1:0] running_o,
    output logic [         NUM_CTRL-1:0] done_o,
    output logic [         NUM_CTRL-1:0] error_o,
    output logic [sno_pkg::BUDGET_W-1:0] weight_sum_o,
    output logic                         watchdog_event_o,
    output logic                         run_done_event_o,
    output logic                         run_error_event_o,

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
  localparam int unsigned SUM_W = BUDGET_W;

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

  typedef enum logic [1:0] {
    SERVE_IDLE    = 2'd0,
    SERVE_BUDGET  = 2'd1,
    SERVE_QUIESCE = 2'd2
  } serve_state_e;

  // Run state per controller
  logic [NUM_CTRL-1:0] running_q, done_q, error_q;
  logic [NUM_CTRL-1:0][NUM_CTRL-1:0] group_q;
  logic [NUM_CTRL-1:0] start_owed_q;
  logic [NUM_CTRL-1:0] abort_owed_q;
  logic [NUM_CTRL-1:0] aborting_q;
  sno_err_e [NUM_CTRL-1:0] abort_reason_q;

  // Answer to the open admission
  logic [NUM_CTRL-1:0] answer_owed_q;
  sno_sb_down_e [NUM_CTRL-1:0] answer_kind_q;
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] answer_collar_q;
  sno_err_e [NUM_CTRL-1:0] answer_reason_q;
  sno_repair_t [NUM_CTRL-1:0] answer_repair_q;

  // Granted collar per controller
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] granted_collar_q;
  logic [NUM_CTRL-1:0][WEIGHT_W-1:0] held_q;
  logic [SUM_W-1:0] weight_sum_q;
  logic [NUM_COLLARS-1:0] quiesce_q;
  logic [NUM_COLLARS-1:0] ack_q;
  logic [(1 << TABLE_AW)-1:0] ack_padded;

  // Repair table writes waiting for the port
  logic [NUM_CTRL-1:0] write_owed_q;
  logic [NUM_CTRL-1:0] write_pick;
  logic [NUM_CTRL-1:0][TABLE_AW-1:0] write_index_q;
  sno_repair_t [NUM_CTRL-1:0] write_data_q;

  // Head of the admission queue in service
  serve_state_e serve_q;
  logic [NUM_CTRL-1:0] serve_sel_q;
  logic [COLLAR_W-1:0] serve_collar_q;
  logic [WEIGHT_W-1:0] serve_weight_q;
  logic [TABLE_AW-1:0] serve_index_q;
  logic [TIMEOUT_W-1:0] serve_timer_q;
  logic serve_loaded_q;
  sno_repair_t serve_repair_q;

  // Watchdog and power-on run
  logic [WATCHDOG_W-1:0] watchdog_count_q;
  logic watchdog_armed_q;
  logic strap_sampled_q;
  logic por_owed_q;

  // Sideband registers
  sb_down_t [NUM_CTRL-1:0] down_q;
  logic [NUM_CTRL-1:0] up_ready_q;

  // Per-cycle events
  logic [NUM_CTRL-1:0] up_accept, admit, result, done_msg;
  logic [NUM_CTRL-1:0] release_collar, record_repair;
  logic [NUM_CTRL-1:0] revoke, revoked_q, deny_out_q, release_weight;
  logic [NUM_CTRL-1:0] start_now, abort_now, deny_queued;
  logic [NUM_CTRL-1:0] arrive_deny, arrive_queue;
  sno_err_e [NUM_CTRL-1:0] arrive_reason;
  logic [NUM_CTRL-1:0] down_free, take_start, take_abort, take_answer, take_watch;
  logic [NUM_CTRL-1:0] watch_valid, watch_granted;
  sno_sb_down_e [NUM_CTRL-1:0] watch_kind;
  logic [NUM_CTRL-1:0] granted_ack;
  logic [NUM_CTRL-1:0][MAX_COLLARS_PER_CTRL-1:0] ack_grid;
  logic por_start;
  logic watchdog_expire;
  logic [NUM_CTRL-1:0] all_ctrl;
  logic [NUM_CTRL-1:0] running_next;

  // Admission queue
  logic [NUM_CTRL-1:0] queue_pending;
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] queue_collar;
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] up_collar;
  logic queue_head_valid;
  logic [NUM_CTRL-1:0] queue_head;
  logic [CTRL_W-1:0] queue_head_ctrl;
  logic [COLLAR_W-1:0] queue_head_collar;
  logic queue_pop;

  // Service outcome
  logic serve_grant, serve_deny;
  sno_err_e serve_reason;
  logic serve_ack;
  logic serve_raise;
  logic serve_fits;
  logic [SUM_W-1:0] release_sum;

  assign all_ctrl = '1;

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

      release_collar[c] = result[c] && watch_granted[c]
                          && (sb_up_i[c].collar == granted_collar_q[c]);
      record_repair[c] = release_collar[c] && !sb_up_i[c].result.diagnostic
                         && ((sb_up_i[c].result.verdict == VERDICT_PASS)
                             || (sb_up_i[c].result.verdict == VERDICT_FAIL));

      // ADMIT is denied at once for an aborted run or an oversized collar
      arrive_deny[c] = 1'b0;
      arrive_queue[c] = 1'b0;
      arrive_reason[c] = ERR_NONE;
      if (admit[c]) begin
        if (aborting_q[c]) begin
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
      revoke[c] = aborting_q[c] && answer_owed_q[c] && (answer_kind_q[c] == SB_GRANT);
      release_weight[c] = release_collar[c] ||
                          (deny_out_q[c] && down_q[c].valid && sb_down_ready_i[c]);
    end
  end

  // ==========================================================================
  // Run commands
  // ==========================================================================

  assign por_start = por_owed_q && repair_ready_i && !run_start_i;
  assign watchdog_expire = watchdog_armed_q && (running_q != '0) && (watchdog_i != '0)
                           && (watchdog_count_q >= watchdog_i);

  always_comb begin
    start_now = '0;
    if (run_start_i) start_now = run_start_mask_i & ~running_q;
    else if (por_start) start_now = all_ctrl & ~running_q;

    abort_now = '0;
    if (watchdog_expire) abort_now = running_q & ~aborting_q & ~done_msg;
    else if (run_abort_i) abort_now = run_abort_mask_i & running_q & ~aborting_q & ~done_msg;

    running_next = (running_q & ~done_msg) | start_now;
  end

  // ==========================================================================
  // Run state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      running_q         <= '0;
      done_q            <= '0;
      error_q           <= '0;
      group_q           <= '0;
      start_owed_q      <= '0;
      abort_owed_q      <= '0;
      aborting_q        <= '0;
      abort_reason_q    <= '{default: ERR_NONE};
      run_done_event_o  <= 1'b0;
      run_error_event_o <= 1'b0;
      watchdog_event_o  <= 1'b0;
    end else begin
      run_done_event_o  <= 1'b0;
      run_error_event_o <= 1'b0;
      watchdog_event_o  <= watchdog_expire;

      for (int c = 0; c < NUM_CTRL; c++) begin
        // DONE of a controller that is not running crossed an ABORT and
        // carries no news, so it is dropped.
        if (done_msg[c] && running_q[c]) begin
          running_q[c]    <= 1'b0;
          done_q[c]       <= 1'b1;
          aborting_q[c]   <= 1'b0;
          abort_owed_q[c] <= 1'b0;
          if (error_q[c] || (sb_up_i[c].result.error != ERR_NONE)) begin
            error_q[c]        <= 1'b1;
            run_error_event_o <= 1'b1;
          end
          if ((running_next & group_q[c]) == '0) run_done_event_o <= 1'b1;
        end

        // A controller leaves the group of its earlier run when it starts again
        if (start_now[c]) begin
          running_q[c]    <= 1'b1;
          done_q[c]       <= 1'b0;
          error_q[c]      <= 1'b0;
          group_q[c]      <= start_now;
          start_owed_q[c] <= 1'b1;
        end else begin
          group_q[c] <= group_q[c] & ~start_now;
          if (take_start[c]) start_owed_q[c] <= 1'b0;
        end

        if (abort_now[c]) begin
          abort_owed_q[c]   <= 1'b1;
          aborting_q[c]     <= 1'b1;
          abort_reason_q[c] <= watchdog_expire ? ERR_WATCHDOG : ERR_ABORTED;
          if (watchdog_expire) error_q[c] <= 1'b1;
        end else if (take_abort[c]) begin
          abort_owed_q[c] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Watchdog and power-on run
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      watchdog_count_q <= '0;
      watchdog_armed_q <= 1'b0;
      strap_sampled_q  <= 1'b0;
      por_owed_q       <= 1'b0;
    end else begin
      if (start_now != '0) begin
        watchdog_count_q <= '0;
        watchdog_armed_q <= 1'b1;
      end else if (watchdog_expire || (running_q == '0)) begin
        watchdog_armed_q <= 1'b0;
      end else if (watchdog_armed_q) begin
        watchdog_count_q <= watchdog_count_q + 1'b1;
      end

      // The strap is sampled once, in the first cycle after reset
      strap_sampled_q <= 1'b1;
      if (!strap_sampled_q) por_owed_q <= por_run_i;
      else if (por_start) por_owed_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Admission queue
  // ==========================================================================

  always_comb begin
    deny_queued = queue_pending & aborting_q;
  end

  sno_sched_admit #(
      .CFG(CFG)
  ) u_admit (
      .clk_i        (clk_i),
      .rst_n_i      (rst_n_i),
      .push_i       (arrive_queue),
      .push_collar_i(up_collar),
      .remove_i     (deny_queued),
      .eligible_i   (~aborting_q),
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

  assign queue_pop = (serve_q == SERVE_IDLE) && queue_head_valid;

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

  // Padded to a power of two so that every index reads a defined bit
  assign ack_padded = (1 << TABLE_AW)'(ack_q);
  assign serve_ack = ack_padded[serve_index_q];
  assign serve_fits = ({1'b0, weight_sum_q} + (SUM_W + 1)'(serve_weight_q))
                      <= (SUM_W + 1)'(budget_i);

  assign serve_raise = (serve_q == SERVE_BUDGET) && !serve_deny && serve_loaded_q && serve_fits
                       && !serve_ack;

  always_comb begin
    serve_grant  = 1'b0;
    serve_deny   = 1'b0;
    serve_reason = ERR_NONE;
    if (serve_q != SERVE_IDLE && |(aborting_q & serve_sel_q)) begin
      serve_deny   = 1'b1;
      serve_reason = ERR_ABORTED;
    end else if (serve_q == SERVE_QUIESCE) begin
      if (serve_ack) begin
        serve_grant = 1'b1;
      end else if (serve_timer_q >= quiesce_timeout_i) begin
        serve_deny   = 1'b1;
        serve_reason = ERR_QUIESCE_TIMEOUT;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      serve_q        <= SERVE_IDLE;
      serve_sel_q    <= '0;
      serve_collar_q <= '0;
      serve_weight_q <= '0;
      serve_index_q  <= '0;
      serve_timer_q  <= '0;
      serve_loaded_q <= 1'b0;
      serve_repair_q <= '0;
    end else begin
      unique case (serve_q)
        SERVE_IDLE: begin
          if (queue_pop) begin
            serve_q        <= SERVE_BUDGET;
            serve_sel_q    <= queue_head;
            serve_collar_q <= queue_head_collar;
            serve_weight_q <= collar_weight(queue_head_ctrl, queue_head_collar);
            serve_index_q  <= table_raddr_o;
            serve_loaded_q <= 1'b0;
          end
        end

        // A collar is quiesced only once its acknowledge from the previous
        // use has fallen, so a late acknowledge is never taken for a new one.
        SERVE_BUDGET: begin
          if (!serve_loaded_q) begin
            serve_repair_q <= table_rdata_i;
            serve_loaded_q <= 1'b1;
          end
          if (serve_deny) begin
            serve_q <= SERVE_IDLE;
          end else if (serve_raise) begin
            serve_q       <= SERVE_QUIESCE;
            serve_timer_q <= '0;
          end
        end

        SERVE_QUIESCE: begin
          if (serve_grant || serve_deny) serve_q <= SERVE_IDLE;
          else serve_timer_q <= serve_timer_q + 1'b1;
        end

        default: serve_q <= SERVE_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Weight and quiesce
  // ==========================================================================

  always_comb begin
    release_sum = '0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (release_weight[c]) release_sum = release_sum + SUM_W'(held_q[c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      weight_sum_q     <= '0;
      held_q           <= '0;
      granted_collar_q <= '0;
      quiesce_q        <= '0;
      ack_q            <= '0;
    end else begin
      ack_q        <= quiesce_ack_i;
      weight_sum_q <= weight_sum_q + (serve_grant ? SUM_W'(serve_weight_q) : '0) - release_sum;

      for (int c = 0; c < NUM_CTRL; c++) begin
        if (release_weight[c]) begin
          held_q[c]                                      <= '0;
          quiesce_q[table_index(c, granted_collar_q[c])] <= 1'b0;
        end
      end

      if (serve_raise) quiesce_q[serve_index_q] <= 1'b1;
      if ((serve_q == SERVE_QUIESCE) && serve_deny) quiesce_q[serve_index_q] <= 1'b0;

      for (int c = 0; c < NUM_CTRL; c++) begin
        if (serve_grant && serve_sel_q[c]) begin
          held_q[c]           <= serve_weight_q;
          granted_collar_q[c] <= serve_collar_q;
        end
      end
    end
  end

  // ==========================================================================
  // Acknowledge watch per controller
  // ==========================================================================

  always_comb begin
    ack_grid = '0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      for (int k = 0; k < CPC; k++) ack_grid[c][k] = ack_q[c*CPC+k];
      granted_ack[c] = ack_grid[c][granted_collar_q[c]];
    end
  end

  for (genvar c = 0; c < NUM_CTRL; c++) begin : g_watch
    sno_sched_quiesce #(
        .TIMEOUT_W(TIMEOUT_W)
    ) u_watch (
        .clk_i      (clk_i),
        .rst_n_i    (rst_n_i),
        .grant_i    (serve_grant && serve_sel_q[c]),
        .release_i  (release_weight[c]),
        .ack_i      (granted_ack[c]),
        .timeout_i  (quiesce_timeout_i),
        .msg_valid_o(watch_valid[c]),
        .msg_kind_o (watch_kind[c]),
        .msg_taken_i(take_watch[c]),
        .granted_o  (watch_granted[c])
    );
  end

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
        end else if ((serve_grant || serve_deny) && serve_sel_q[c]) begin
          answer_owed_q[c]   <= 1'b1;
          answer_kind_q[c]   <= serve_grant ? SB_GRANT : SB_DENY;
          answer_collar_q[c] <= serve_collar_q;
          answer_reason_q[c] <= serve_reason;
          answer_repair_q[c] <= serve_repair_q;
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
          write_index_q[c] <= table_index(c, granted_collar_q[c]);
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
            down_q[c].valid <= 1'b1;
            down_q[c].kind  <= SB_START;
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
            down_q[c].collar <= granted_collar_q[c];
            down_q[c].reason <= (watch_kind[c] == SB_ABORT_COLLAR) ? ERR_QUIESCE_TIMEOUT : ERR_NONE;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign sb_down_o     = down_q;
  assign sb_up_ready_o = up_ready_q;
  assign quiesce_req_o = quiesce_q;
  assign running_o     = running_q;
  assign done_o        = done_q;
  assign error_o       = error_q;
  assign weight_sum_o  = weight_sum_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [SUM_W-1:0] held_total;
  always_comb begin
    held_total = '0;
    for (int c = 0; c < NUM_CTRL; c++) held_total = held_total + SUM_W'(held_q[c]);
  end

  a_weight_sum :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) weight_sum_q == held_total)
  else $error("weight sum %0d differs from the granted weight %0d", weight_sum_q, held_total);

  a_weight_budget :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) weight_sum_q <= budget_i)
  else $error("weight sum %0d above budget %0d", weight_sum_q, budget_i);

  for (genvar c = 0; c < NUM_CTRL; c++) begin : g_assert
    a_granted_quiesced :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        watch_granted[c] |-> quiesce_q[table_index(
        c, granted_collar_q[c]
    )])
    else $error("controller %0d holds a grant without quiesce", c);

    a_held_granted :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        !watch_granted[c] |-> (held_q[c] == '0))
    else $error("controller %0d holds weight without a grant", c);

    a_result_granted :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) result[c] |-> release_collar[c])
    else
      $error("RESULT from controller %0d for collar %0d that holds no grant", c, sb_up_i[c].collar);

    a_admit_single :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        admit[c] |-> !queue_pending[c] && !answer_owed_q[c] && !watch_granted[c]
                     && !((serve_q != SERVE_IDLE) && serve_sel_q[c]))
    else $error("second admission or grant open on controller %0d", c);

    a_admit_collar :
    assert property (@(posedge clk_i) disable iff (!rst_n_i)
        admit[c] |-> (int'(sb_up_i[c].collar) < CPC))
    else $error("ADMIT from controller %0d names collar %0d", c, sb_up_i[c].collar);

    a_answer_free :
    assert property (@(posedge clk_i) disable iff (!rst_n_i) $onehot0(
        {arrive_deny[c], deny_queued[c], (serve_grant || serve_deny) && serve_sel_q[c]}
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
  end

  a_grant_fits :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      serve_grant |-> ({1'b0, weight_sum_q} + (SUM_W + 1)'(serve_weight_q)) <= (SUM_W + 1)'(budget_i))
  else $error("grant above budget");
`endif

endmodule
