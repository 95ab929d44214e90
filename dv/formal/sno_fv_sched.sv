// ============================================================================
// sno_fv_sched.sv : scheduler budget, quiesce, grant and run end proof
// ============================================================================

module sno_fv_sched #(
    parameter int unsigned PART = 0
) (
    input logic                        clk_i,
    input logic                        rst_n_i,
    input logic                        run_start_i,
    input logic                 [ 1:0] run_start_mask_i,
    input logic                        run_start_infield_i,
    input logic                        run_abort_i,
    input logic                 [ 1:0] run_abort_mask_i,
    input logic                 [15:0] budget_i,
    input logic                 [15:0] quiesce_timeout_i,
    input logic                 [31:0] watchdog_i,
    input logic                        por_run_i,
    input logic                        repair_ready_i,
    input logic                 [23:0] period_i,
    input logic                        period_restart_i,
    input logic                 [ 1:0] period_mask_i,
    input logic                        period_hold_i,
    input logic                 [ 1:0] lock_apb_i,
    input logic                 [ 1:0] sb_down_ready_i,
    input sno_pkg::sno_sb_up_t  [ 1:0] sb_up_i,
    input logic                 [ 3:0] quiesce_ack_i,
    input sno_pkg::sno_repair_t        table_rdata_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // Two controllers of two collars. Controllers answer a GRANT within
  // RESULT_MAX cycles. The quiesce timeout and the watchdog are held
  // constant and kept short.
  localparam int unsigned NUM_CTRL = 2;
  localparam int unsigned CPC = 2;
  localparam int unsigned COLLARS = NUM_CTRL * CPC;
  localparam int unsigned RESULT_MAX = 4;
  localparam int unsigned TIMEOUT_MAX = 3;
  localparam int unsigned WATCHDOG_MAX = 15;
  localparam int unsigned CLOSE_MAX = 8;
  localparam int unsigned AGE_W = 6;
  localparam logic [COLLARS-1:0][7:0] WEIGHT = {8'd4, 8'd2, 8'd5, 8'd3};

  function automatic sno_cfg_t small_cfg();
    sno_cfg_t cfg;
    cfg                  = '0;
    cfg.num_ctrl         = 4'(NUM_CTRL);
    cfg.collars_per_ctrl = 5'(CPC);
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    for (int i = 0; i < COLLARS; i++) begin
      cfg.collar[i] = collar_entry(PORT_SP, 64, 8, 1, 4, perm_identity(), 1'b0, WEIGHT[i]);
    end
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = small_cfg();

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic         [NUM_CTRL-1:0] period_start;
  logic         [NUM_CTRL-1:0] running;
  logic         [NUM_CTRL-1:0] done;
  logic         [NUM_CTRL-1:0] error;
  logic         [        15:0] weight_sum;
  logic                        watchdog_event;
  logic                        run_done_event;
  logic                        run_error_event;
  sno_sb_down_t [NUM_CTRL-1:0] sb_down;
  logic         [NUM_CTRL-1:0] sb_up_ready;
  logic         [ COLLARS-1:0] quiesce_req;
  logic                        table_re;
  logic         [         1:0] table_raddr;
  logic                        table_we;
  logic         [         1:0] table_waddr;
  sno_repair_t                 table_wdata;

  sno_sched #(
      .CFG(CFG)
  ) u_sched (
      .clk_i              (clk_i),
      .rst_n_i            (rst_n_i),
      .run_start_i        (run_start_i),
      .run_start_mask_i   (run_start_mask_i),
      .run_start_infield_i(run_start_infield_i),
      .run_abort_i        (run_abort_i),
      .run_abort_mask_i   (run_abort_mask_i),
      .budget_i           (budget_i),
      .quiesce_timeout_i  (quiesce_timeout_i),
      .watchdog_i         (watchdog_i),
      .por_run_i          (por_run_i),
      .repair_ready_i     (repair_ready_i),
      .period_i           (period_i),
      .period_restart_i   (period_restart_i),
      .period_mask_i      (period_mask_i),
      .period_hold_i      (period_hold_i),
      .lock_apb_i         (lock_apb_i),
      .period_start_o     (period_start),
      .period_started_o   (),
      .period_skipped_o   (),
      .period_skip_event_o(),
      .running_o          (running),
      .done_o             (done),
      .error_o            (error),
      .weight_sum_o       (weight_sum),
      .watchdog_event_o   (watchdog_event),
      .run_done_event_o   (run_done_event),
      .run_error_event_o  (run_error_event),
      .transp_fail_event_o(),
      .sb_down_o          (sb_down),
      .sb_down_ready_i    (sb_down_ready_i),
      .sb_up_i            (sb_up_i),
      .sb_up_ready_o      (sb_up_ready),
      .quiesce_req_o      (quiesce_req),
      .quiesce_ack_i      (quiesce_ack_i),
      .table_re_o         (table_re),
      .table_raddr_o      (table_raddr),
      .table_rdata_i      (table_rdata_i),
      .table_we_o         (table_we),
      .table_waddr_o      (table_waddr),
      .table_wdata_o      (table_wdata)
  );

  // ==========================================================================
  // Controller models
  // ==========================================================================

  // Each controller keeps the sideband rules: ADMIT only while running with
  // nothing open, RESULT only for its granted collar and within RESULT_MAX
  // cycles of the GRANT, DONE only with nothing open. A functional client
  // may raise or drop its acknowledge at any time while the request is high,
  // and drops it at most one cycle after the request falls. Down-channel
  // ready is never low two cycles running. Repair entries are data the
  // scheduler only carries, so they are held at zero. The period timer's
  // settings, hold and lock inputs are left free.
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  logic [NUM_CTRL-1:0]               down_take;
  logic [NUM_CTRL-1:0]               up_take;
  logic [NUM_CTRL-1:0]               ctrl_run_q;
  logic [NUM_CTRL-1:0]               admit_open_q;
  logic [NUM_CTRL-1:0]               grant_open_q;
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] admit_collar_q;
  logic [NUM_CTRL-1:0][COLLAR_W-1:0] grant_collar_q;
  logic [NUM_CTRL-1:0][   AGE_W-1:0] grant_age_q;
  logic [NUM_CTRL-1:0]               aborted_q;
  logic [NUM_CTRL-1:0]               stalled_q;
  logic [        15:0]               budget_q;
  logic [ COLLARS-1:0]               quiesce_req_q;
  logic [        15:0]               timeout_q;
  logic [        31:0]               watchdog_q;
  logic                              settings_q;

  always_comb begin
    for (int c = 0; c < NUM_CTRL; c++) begin
      down_take[c] = sb_down[c].valid && sb_down_ready_i[c];
      up_take[c]   = sb_up_i[c].valid && sb_up_ready[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      ctrl_run_q     <= '0;
      admit_open_q   <= '0;
      grant_open_q   <= '0;
      admit_collar_q <= '0;
      grant_collar_q <= '0;
      grant_age_q    <= '0;
      aborted_q      <= '0;
      stalled_q      <= '0;
      budget_q       <= '0;
      quiesce_req_q  <= '0;
      timeout_q      <= '0;
      watchdog_q     <= '0;
      settings_q     <= 1'b0;
    end else begin
      budget_q      <= budget_i;
      quiesce_req_q <= quiesce_req;
      timeout_q     <= quiesce_timeout_i;
      watchdog_q    <= watchdog_i;
      settings_q    <= 1'b1;
      for (int c = 0; c < NUM_CTRL; c++) begin
        stalled_q[c] <= sb_down[c].valid && !sb_down_ready_i[c];
        if (grant_open_q[c]) grant_age_q[c] <= grant_age_q[c] + 1'b1;

        if (up_take[c]) begin
          unique case (sb_up_i[c].kind)
            SB_ADMIT: begin
              admit_open_q[c]   <= 1'b1;
              admit_collar_q[c] <= sb_up_i[c].collar;
            end
            SB_RESULT: grant_open_q[c] <= 1'b0;
            default:   ctrl_run_q[c] <= 1'b0;
          endcase
        end

        if (down_take[c]) begin
          unique case (sb_down[c].kind)
            SB_START: begin
              ctrl_run_q[c] <= 1'b1;
              aborted_q[c]  <= 1'b0;
            end
            SB_ABORT: aborted_q[c] <= 1'b1;
            SB_GRANT: begin
              admit_open_q[c]   <= 1'b0;
              grant_open_q[c]   <= 1'b1;
              grant_collar_q[c] <= sb_down[c].collar;
              grant_age_q[c]    <= '0;
            end
            SB_DENY:  admit_open_q[c] <= 1'b0;
            default:  ;
          endcase
        end
      end
    end
  end

  always_comb begin
    if (!started) assume (!rst_n_i);
    assume (table_rdata_i == '0);
    assume (quiesce_timeout_i <= 16'(TIMEOUT_MAX));
    assume (watchdog_i <= 32'(WATCHDOG_MAX));
    if (settings_q) assume (quiesce_timeout_i == timeout_q && watchdog_i == watchdog_q);
    if (running != '0) assume (budget_i == budget_q);
    assume ((quiesce_ack_i & ~(quiesce_req | quiesce_req_q)) == '0);
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (stalled_q[c]) assume (sb_down_ready_i[c]);
      assume (sb_up_i[c].result.repair == '0);
      if (sb_up_i[c].valid) begin
        assume (sb_up_ready[c]);
        assume (sb_up_i[c].kind != 2'd3);
        if (sb_up_i[c].kind == SB_ADMIT) begin
          assume (ctrl_run_q[c] && !admit_open_q[c] && !grant_open_q[c]);
          assume (sb_up_i[c].collar < COLLAR_W'(CPC));
        end
        if (sb_up_i[c].kind == SB_RESULT) begin
          assume (grant_open_q[c] && sb_up_i[c].collar == grant_collar_q[c]);
        end
        if (sb_up_i[c].kind == SB_DONE) begin
          assume (ctrl_run_q[c] && !admit_open_q[c] && !grant_open_q[c]);
        end
      end
      if (grant_open_q[c] && grant_age_q[c] == AGE_W'(RESULT_MAX - 1)) begin
        assume (sb_up_i[c].valid && sb_up_i[c].kind == SB_RESULT);
      end
    end
  end

  // ==========================================================================
  // Granted collars
  // ==========================================================================

  // A collar holds its weight from the grant decision to its RESULT, or to
  // the denial that revokes it after an abort. The decision is taken from the
  // scheduler, the release from the sideband.
  logic [ COLLARS-1:0] held_q;
  logic [        15:0] held_weight;
  logic                grant_now;
  logic [         1:0] grant_ctrl_sel;
  logic [COLLAR_W-1:0] grant_collar;

  assign grant_now      = u_sched.serve_grant;
  assign grant_ctrl_sel = u_sched.serve_sel;
  assign grant_collar   = u_sched.serve_collar;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      held_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTRL; c++) begin
        for (int k = 0; k < CPC; k++) begin
          if (up_take[c] && sb_up_i[c].kind == SB_RESULT && sb_up_i[c].collar == COLLAR_W'(k)) begin
            held_q[c*CPC+k] <= 1'b0;
          end
          // A grant revoked by an abort is released by its denial
          if (down_take[c] && sb_down[c].kind == SB_DENY && sb_down[c].collar == COLLAR_W'(k)) begin
            held_q[c*CPC+k] <= 1'b0;
          end
          if (grant_now && grant_ctrl_sel[c] && grant_collar == COLLAR_W'(k)) begin
            held_q[c*CPC+k] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    held_weight = '0;
    for (int k = 0; k < COLLARS; k++) begin
      if (held_q[k]) held_weight = held_weight + 16'(WEIGHT[k]);
    end
  end

  logic [COLLARS-1:0]            released_q;
  logic [COLLARS-1:0][AGE_W-1:0] held_age_q;
  logic                          past_valid_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      released_q   <= '0;
      held_age_q   <= '0;
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      for (int k = 0; k < COLLARS; k++) begin
        held_age_q[k] <= held_q[k] ? held_age_q[k] + 1'b1 : '0;
      end
      for (int c = 0; c < NUM_CTRL; c++) begin
        for (int k = 0; k < CPC; k++) begin
          released_q[c*CPC+k] <= up_take[c] && sb_up_i[c].kind == SB_RESULT &&
                                 sb_up_i[c].collar == COLLAR_W'(k);
        end
      end
    end
  end

  // ==========================================================================
  // Runs
  // ==========================================================================

  // Each controller keeps the set it was started with, less those started
  // again since. A DONE of a running member that leaves none of that set
  // running ends the run, and RUN_DONE follows one cycle later. The
  // power-on run has no command, so it is taken from a rise of running that
  // no start of the cycle before explains. That is one cycle late, but no
  // DONE can come before the START that follows it, and it forms a run of
  // its own beside a start of that cycle. The hub refuses a RUN_START that
  // names a running controller as BUSY, and the inputs here are free, so the
  // property is checked only while no such start was seen.
  logic [NUM_CTRL-1:0]               command_start;
  logic [NUM_CTRL-1:0]               command_q;
  logic [NUM_CTRL-1:0]               power_on_start;
  logic [NUM_CTRL-1:0]               running_q;
  logic [NUM_CTRL-1:0]               start_now;
  logic [NUM_CTRL-1:0]               done_now;
  logic [NUM_CTRL-1:0]               member_q;
  logic [NUM_CTRL-1:0][NUM_CTRL-1:0] mates_q;
  logic                              run_end;
  logic                              run_end_q;
  logic                              restart_end;
  logic                              starts_legal_q;

  always_comb begin
    command_start  = period_start | (run_start_i ? run_start_mask_i : '0);
    power_on_start = running & ~running_q & ~command_q;
    start_now      = command_start | power_on_start;
    run_end        = 1'b0;
    restart_end    = 1'b0;
    for (int c = 0; c < NUM_CTRL; c++) begin
      done_now[c] = up_take[c] && sb_up_i[c].kind == SB_DONE && member_q[c];
    end
    for (int c = 0; c < NUM_CTRL; c++) begin
      if (done_now[c] && (mates_q[c] & member_q & ~done_now & ~start_now) == '0) begin
        run_end = 1'b1;
        if ((mates_q[c] & start_now) != '0) restart_end = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      command_q      <= '0;
      running_q      <= '0;
      member_q       <= '0;
      mates_q        <= '0;
      run_end_q      <= 1'b0;
      starts_legal_q <= 1'b1;
    end else begin
      if (run_start_i && (run_start_mask_i & running) != '0) starts_legal_q <= 1'b0;
      command_q <= command_start;
      running_q <= running;
      member_q  <= (member_q & ~done_now) | start_now;
      run_end_q <= run_end;
      for (int c = 0; c < NUM_CTRL; c++) begin
        if (command_start[c]) mates_q[c] <= command_start;
        else if (power_on_start[c]) mates_q[c] <= power_on_start;
        else mates_q[c] <= mates_q[c] & ~start_now;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [NUM_CTRL-1:0] answer_ok;
  logic [NUM_CTRL-1:0] no_grant_after_abort;
  logic [ COLLARS-1:0] closed_in_time;

  always_comb begin
    for (int c = 0; c < NUM_CTRL; c++) begin
      answer_ok[c] = !sb_down[c].valid ||
                     !(sb_down[c].kind == SB_GRANT || sb_down[c].kind == SB_DENY) ||
                     (admit_open_q[c] && sb_down[c].collar == admit_collar_q[c]);
      no_grant_after_abort[c] = !sb_down[c].valid || !aborted_q[c] || sb_down[c].kind != SB_GRANT;
    end
    for (int k = 0; k < COLLARS; k++) closed_in_time[k] = held_age_q[k] < AGE_W'(CLOSE_MAX);
  end

  // Budget and exclusive use
  if (PART == 0 || PART == 1) begin : g_safety
    weight_sum_matches_grants :
    assert property (@(posedge clk_i) !rst_n_i || weight_sum == held_weight);

    weight_within_budget :
    assert property (@(posedge clk_i) !rst_n_i || weight_sum <= budget_i);

    granted_collar_quiesced :
    assert property (@(posedge clk_i) !rst_n_i || (held_q & ~quiesce_req) == '0);

    result_releases_collar :
    assert property (@(posedge clk_i) !rst_n_i || !past_valid_q || (released_q & quiesce_req) == '0);

    answer_only_to_admission :
    assert property (@(posedge clk_i) !rst_n_i || (&answer_ok));

    run_done_at_run_end :
    assert property (@(posedge clk_i)
      !rst_n_i || !past_valid_q || !starts_legal_q || run_done_event == run_end_q);
  end

  // Message order
  if (PART == 0 || PART == 2) begin : g_order
    no_grant_after_abort_sent :
    assert property (@(posedge clk_i) !rst_n_i || (&no_grant_after_abort));
  end

  // Progress
  if (PART == 0 || PART == 3) begin : g_progress
    grant_closed_in_time :
    assert property (@(posedge clk_i) !rst_n_i || (&closed_in_time));
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n_i) begin
      cover_two_granted : cover (held_q[0] && held_q[3]);
      cover_budget_full : cover (held_q != '0 && weight_sum == budget_i);
      cover_release : cover (released_q != '0);
      cover_grant_sent : cover (sb_down[1].valid && sb_down[1].kind == SB_GRANT);
      cover_deny_timeout :
      cover (sb_down[0].valid && sb_down[0].kind == SB_DENY &&
                                  sb_down[0].reason == ERR_QUIESCE_TIMEOUT);
      cover_long_grant : cover (held_age_q[1] == AGE_W'(CLOSE_MAX - 1));
      cover_restart_at_run_end : cover (restart_end);
    end
  end

endmodule
