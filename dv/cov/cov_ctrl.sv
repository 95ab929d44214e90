// ============================================================================
// cov_ctrl.sv : controller sideband, crossings and collar results
// ============================================================================

module cov_ctrl
  import sno_pkg::*;
(
    input logic          clk_i,
    input logic          rst_n_i,
    input sno_sb_down_t  sb_down_i,
    input logic          sb_down_ready_o,
    input sno_sb_up_t    sb_up_o,
    input logic          sb_up_ready_i
);

  typedef enum logic [2:0] {
    CROSS_NONE,
    CROSS_ABORT_AFTER_DONE,
    CROSS_ABORT_AFTER_RESULT,
    CROSS_ABORT_IN_GRANT,
    CROSS_GRANT_AFTER_ABORT,
    CROSS_PAUSE_AFTER_RESULT,
    CROSS_RESUME_AFTER_RESULT,
    CROSS_ABORT_COLLAR_AFTER_RESULT
  } crossing_e;

  typedef enum logic [2:0] {
    OUTCOME_PASS,
    OUTCOME_REPAIRED,
    OUTCOME_UNREPAIRABLE,
    OUTCOME_OVERFLOWED,
    OUTCOME_ABORTED,
    OUTCOME_DENIED,
    OUTCOME_OTHER
  } outcome_e;

  logic                down_fire;
  logic                up_fire;
  logic                result_up;
  logic                done_up;
  logic                done_sent;
  logic                grant_open;
  logic                done_sent_q;
  logic                abort_seen_q;
  logic                granted_q;
  logic [COLLAR_W-1:0] granted_collar_q;
  logic                result_last_q;
  crossing_e           crossing;
  outcome_e            outcome;

  assign down_fire = sb_down_i.valid && sb_down_ready_o;
  assign up_fire   = sb_up_o.valid && sb_up_ready_i;

  // A RESULT or DONE counts as sent from its first valid cycle. Crossing
  // messages move on both channels in the same cycle, and the hub sends no
  // PAUSE, RESUME or ABORT_COLLAR once it has taken the RESULT.
  assign result_up  = sb_up_o.valid && sb_up_o.kind == SB_RESULT;
  assign done_up    = sb_up_o.valid && sb_up_o.kind == SB_DONE;
  assign done_sent  = done_sent_q || done_up;
  assign grant_open = granted_q && !result_up;

  // Channel history as the controller sees it
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      done_sent_q      <= 1'b0;
      abort_seen_q     <= 1'b0;
      granted_q        <= 1'b0;
      granted_collar_q <= '0;
      result_last_q    <= 1'b0;
    end else begin
      if (down_fire) begin
        unique case (sb_down_i.kind)
          SB_START: begin
            done_sent_q   <= 1'b0;
            abort_seen_q  <= 1'b0;
            result_last_q <= 1'b0;
          end
          SB_ABORT: abort_seen_q <= !done_sent;
          SB_GRANT: begin
            granted_q        <= 1'b1;
            granted_collar_q <= sb_down_i.collar;
          end
          default: ;
        endcase
      end
      if (up_fire) begin
        result_last_q <= sb_up_o.kind == SB_RESULT;
        if (sb_up_o.kind == SB_RESULT) granted_q <= 1'b0;
        if (sb_up_o.kind == SB_DONE) done_sent_q <= 1'b1;
      end
    end
  end

  always_comb begin
    crossing = CROSS_NONE;
    unique case (sb_down_i.kind)
      SB_ABORT: begin
        if (done_sent) crossing = CROSS_ABORT_AFTER_DONE;
        else if (grant_open) crossing = CROSS_ABORT_IN_GRANT;
        else if (result_last_q || result_up) crossing = CROSS_ABORT_AFTER_RESULT;
      end
      SB_GRANT: if (abort_seen_q) crossing = CROSS_GRANT_AFTER_ABORT;
      SB_PAUSE: if (!(grant_open && granted_collar_q == sb_down_i.collar)) crossing = CROSS_PAUSE_AFTER_RESULT;
      SB_RESUME: if (!(grant_open && granted_collar_q == sb_down_i.collar)) crossing = CROSS_RESUME_AFTER_RESULT;
      SB_ABORT_COLLAR: begin
        if (!(grant_open && granted_collar_q == sb_down_i.collar)) crossing = CROSS_ABORT_COLLAR_AFTER_RESULT;
      end
      default: ;
    endcase
  end

  always_comb begin
    unique case (sb_up_o.result.verdict)
      VERDICT_PASS:    outcome = OUTCOME_PASS;
      VERDICT_ABORTED: outcome = OUTCOME_ABORTED;
      VERDICT_DENIED:  outcome = OUTCOME_DENIED;
      VERDICT_FAIL: begin
        unique case (sb_up_o.result.bira)
          BIRA_REPAIRABLE:   outcome = OUTCOME_REPAIRED;
          BIRA_UNREPAIRABLE: outcome = OUTCOME_UNREPAIRABLE;
          BIRA_OVERFLOWED:   outcome = OUTCOME_OVERFLOWED;
          default:           outcome = OUTCOME_OTHER;
        endcase
      end
      default: outcome = OUTCOME_OTHER;
    endcase
  end

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  // Every covergroup takes its values as sample() arguments. A covergroup that
  // reads module signals itself sees one instance only under Verilator.
  covergroup cg_ctrl_down with function sample (sno_sb_down_e kind, crossing_e cross_kind);
    cp_kind: coverpoint kind {
      bins start = {SB_START};
      bins abort = {SB_ABORT};
      bins grant = {SB_GRANT};
      bins deny = {SB_DENY};
      bins pause = {SB_PAUSE};
      bins resume = {SB_RESUME};
      bins abort_collar = {SB_ABORT_COLLAR};
    }
    cp_crossing: coverpoint cross_kind {
      bins abort_after_done = {CROSS_ABORT_AFTER_DONE};
      bins abort_after_result = {CROSS_ABORT_AFTER_RESULT};
      bins abort_in_grant = {CROSS_ABORT_IN_GRANT};
      bins grant_after_abort = {CROSS_GRANT_AFTER_ABORT};
      bins pause_after_result = {CROSS_PAUSE_AFTER_RESULT};
      bins resume_after_result = {CROSS_RESUME_AFTER_RESULT};
      bins abort_collar_after_result = {CROSS_ABORT_COLLAR_AFTER_RESULT};
    }
  endgroup

  covergroup cg_ctrl_result with function sample (
      outcome_e result_outcome, sno_err_e error, logic pair_na, logic interact_na, logic diagnostic
  );
    cp_outcome: coverpoint result_outcome {
      bins pass = {OUTCOME_PASS};
      bins repaired = {OUTCOME_REPAIRED};
      bins unrepairable = {OUTCOME_UNREPAIRABLE};
      bins overflowed = {OUTCOME_OVERFLOWED};
      bins aborted = {OUTCOME_ABORTED};
      bins denied = {OUTCOME_DENIED};
    }
    cp_error: coverpoint error {
      bins none = {ERR_NONE};
      bins budget = {ERR_BUDGET};
      bins quiesce_timeout = {ERR_QUIESCE_TIMEOUT};
      bins watchdog = {ERR_WATCHDOG};
      bins aborted = {ERR_ABORTED};
    }
    cp_pair_na: coverpoint pair_na {bins skipped = {1'b1};}
    cp_interact_na: coverpoint interact_na {bins not_applied = {1'b1};}
    cp_diagnostic: coverpoint diagnostic {bins diagnostic = {1'b1};}
  endgroup

  covergroup cg_ctrl_done with function sample (sno_err_e session_error);
    cp_session_error: coverpoint session_error {
      bins none = {ERR_NONE};
      bins illegal_program = {ERR_ILLEGAL_PROGRAM};
      bins collar_error = {[ERR_BUDGET : ERR_ABORTED]};
    }
  endgroup

  cg_ctrl_down   ctrl_down = new();
  cg_ctrl_result ctrl_result = new();
  cg_ctrl_done   ctrl_done = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && down_fire) ctrl_down.sample(sb_down_i.kind, crossing);
    if (rst_n_i && up_fire && sb_up_o.kind == SB_RESULT) begin
      ctrl_result.sample(outcome, sb_up_o.result.error, sb_up_o.result.pair_na, sb_up_o.result.interact_na,
                         sb_up_o.result.diagnostic);
    end
    if (rst_n_i && up_fire && sb_up_o.kind == SB_DONE) ctrl_done.sample(sb_up_o.result.error);

    // A denied collar sends no RESULT, so its result is taken from the DENY
    if (rst_n_i && down_fire && sb_down_i.kind == SB_DENY) begin
      ctrl_result.sample(OUTCOME_DENIED, sb_down_i.reason, 1'b0, 1'b0, 1'b0);
    end
  end

  // A covergroup whose sample() calls were optimized away is freed by Verilator,
  // which then writes its bins from freed memory. Reading the handles keeps them.
  final begin
    if (ctrl_down == null || ctrl_result == null || ctrl_done == null) $error("cov_ctrl: covergroup lost");
  end

endmodule
