// ============================================================================
// sno_ctrl_run.sv : controller session and collar sequencing
// ============================================================================

module sno_ctrl_run
  import sno_pkg::*;
#(
    parameter sno_cfg_t CFG = SNO_CFG_DEFAULT,
    parameter type sb_down_t = sno_sb_down_t,
    parameter type sb_up_t = sno_sb_up_t,
    localparam int unsigned COLLARS_PER_CTRL = int'(CFG.collars_per_ctrl),
    localparam int unsigned VERIFY_PASSES = int'(CFG.spare_rows) + int'(CFG.spare_cols)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_n_i,
    // Sideband
    input  sb_down_t                                   sb_down_i,
    output logic                                       sb_down_ready_o,
    output sb_up_t                                     sb_up_o,
    input  logic                                       sb_up_ready_i,
    // Session setup
    input  logic            [MAX_COLLARS_PER_CTRL-1:0] mask_i,
    input  logic                                       needs_program_i,
    input  sno_prog_state_e                            prog_state_i,
    // Collar ownership
    output logic                                       own_o,
    output logic            [            COLLAR_W-1:0] collar_o,
    input  logic                                       own_gnt_i,
    output logic                                       repair_we_o,
    output sno_repair_t                                repair_o,
    input  logic            [             CHAIN_W-1:0] repair_back_i,
    // Sequencer
    output logic                                       collar_start_o,
    output logic                                       hold_o,
    output logic                                       seq_abort_o,
    input  logic                                       seq_done_i,
    input  logic                                       pair_na_i,
    input  logic                                       interact_na_i,
    // Comparator and issue pipeline
    // Redundancy analysis
    output logic                                       bira_start_o,
    output logic                                       bira_finish_o,
    output sno_repair_t                                bira_entry_o,
    input  logic                                       bira_done_i,
    input  sno_bira_e                                  bira_status_i,
    input  sno_repair_t                                bira_repair_i,
    input  logic                                       bira_new_alloc_i,
    output logic                                       cmp_clear_o,
    input  logic                                       pipe_busy_i,
    input  logic                                       cmp_busy_i,
    input  logic                                       fail_seen_i,
    // Diagnosis
    input  logic                                       stop_hit_i,
    input  logic                                       resume_i,
    input  logic                                       restart_en_i,
    output logic                                       seq_restart_o,
    output logic                                       stopped_o,
    // Status and results
    output logic                                       running_o,
    output logic                                       finished_o,
    output sno_err_e                                   session_error_o,
    output logic                                       result_we_o,
    output logic            [            COLLAR_W-1:0] result_index_o,
    output sno_result_t                                result_o
);

  // ==========================================================================
  // States
  // ==========================================================================

  typedef enum logic [3:0] {
    RUN_IDLE,
    RUN_NEXT,
    RUN_ADMIT,
    RUN_WAIT_GRANT,
    RUN_OWN,
    RUN_TEST,
    RUN_DRAIN,
    RUN_ANALYZE,
    RUN_APPLY,
    RUN_RESTORE,
    RUN_RESULT,
    RUN_DONE
  } run_state_e;

  run_state_e                             state_q;
  sb_down_t                               down_q;
  logic                                   finished_q;
  logic        [MAX_COLLARS_PER_CTRL-1:0] pending_q;
  logic        [            COLLAR_W-1:0] collar_q;
  logic                                   own_q;
  logic                                   abort_q;
  sno_err_e                               abort_reason_q;
  logic                                   collar_abort_q;
  sno_err_e                               collar_reason_q;
  logic                                   pause_q;
  logic                                   grant_q;
  logic                                   deny_q;
  sno_err_e                               deny_reason_q;
  sno_repair_t                            entry_q;
  sno_err_e                               session_error_q;
  sb_up_t                                 up_q;
  sno_result_t                            result_q;
  logic                                   repair_we_q;
  logic                                   collar_start_q;
  logic                                   seq_abort_q;
  logic                                   cmp_clear_q;
  logic                                   result_we_q;
  sno_repair_t                            work_q;
  logic                                   any_fail_q;
  logic        [                     2:0] passes_q;
  logic                                   bira_finish_q;
  logic                                   stop_q;
  logic                                   restart_q;
  logic                                   diagnostic_q;
  logic                                   held_q;
  logic                                   written_q;
  logic                                   check_q;
  logic        [             CHAIN_W-1:0] check_entry_q;
  logic                                   check_equal;
  logic                                   held_now;
  sno_repair_t                            granted;

  // The collar holds the granted entry with applied set from own_gnt on.
  always_comb begin
    granted         = entry_q;
    granted.applied = 1'b1;
  end

  // ==========================================================================
  // Incoming messages
  // ==========================================================================

  // Every message is absorbed into flags in the cycle after it arrives, so
  // the input register is always free again.
  assign sb_down_ready_o = 1'b1;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      down_q <= '0;
    end else begin
      down_q <= sb_down_i;
    end
  end

  logic msg_start;
  logic msg_abort;
  logic msg_grant;
  logic msg_deny;
  logic msg_pause;
  logic msg_resume;
  logic msg_collar_abort;
  logic collar_live;
  logic names_collar;
  logic stopping;

  assign stopping = abort_q || collar_abort_q;

  // A collar is live from its grant until its result is decided, which is
  // when RESTORE or RESULT is entered. A verify pass may still follow the
  // analysis, so messages taken there must act.
  assign collar_live = (state_q == RUN_OWN) || (state_q == RUN_TEST) || (state_q == RUN_DRAIN) ||
                       (state_q == RUN_ANALYZE) || (state_q == RUN_APPLY);
  assign names_collar = collar_live && (down_q.collar == collar_q);

  assign msg_start = down_q.valid && (down_q.kind == SB_START);
  assign msg_abort = down_q.valid && (down_q.kind == SB_ABORT);
  assign msg_grant = down_q.valid && (down_q.kind == SB_GRANT);
  assign msg_deny = down_q.valid && (down_q.kind == SB_DENY);
  assign msg_pause = down_q.valid && (down_q.kind == SB_PAUSE) && names_collar && !stopping;
  assign msg_resume = down_q.valid && (down_q.kind == SB_RESUME) && names_collar && !stopping;
  assign msg_collar_abort = down_q.valid && (down_q.kind == SB_ABORT_COLLAR) && names_collar &&
                            !stopping;

  // ==========================================================================
  // Next collar
  // ==========================================================================

  logic                found;
  logic [COLLAR_W-1:0] next_collar;

  always_comb begin
    found       = 1'b0;
    next_collar = '0;
    for (int index = int'(COLLARS_PER_CTRL) - 1; index >= 0; index--) begin
      if (pending_q[index]) begin
        found       = 1'b1;
        next_collar = COLLAR_W'(index);
      end
    end
  end

  // ==========================================================================
  // Collar verdict
  // ==========================================================================

  sno_err_e     stop_reason;
  sno_verdict_e verdict;

  // ABORT_COLLAR is ignored once an ABORT is taken, so a set collar abort
  // always came first and its reason wins.
  assign stop_reason = collar_abort_q ? collar_reason_q : abort_reason_q;
  assign verdict = stopping ? VERDICT_ABORTED :
                   ((fail_seen_i || any_fail_q) ? VERDICT_FAIL : VERDICT_PASS);

  // A stop is shown once issue has halted and the operations in flight have
  // drained, so the records and the resume point no longer change.
  logic stopped;

  assign stopped = stop_q && !stopping && !pipe_busy_i && !cmp_busy_i &&
                   (state_q == RUN_TEST || state_q == RUN_DRAIN);

  function automatic sno_err_e first_error(sno_err_e current, sno_err_e candidate);
    return (current == ERR_NONE) ? candidate : current;
  endfunction

  // ==========================================================================
  // Repair write check
  // ==========================================================================

  // The collar shows its update stage on the test bus in the cycle after a
  // write, while it is still owned.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      check_q       <= 1'b0;
      check_entry_q <= '0;
    end else begin
      check_q <= repair_we_q;
      if (repair_we_q) check_entry_q <= repair_o[CHAIN_W-1:0];
    end
  end

  assign check_equal = repair_back_i == check_entry_q;
  assign held_now    = check_q ? check_equal : held_q;

  // ==========================================================================
  // Session state machine
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q         <= RUN_IDLE;
      finished_q      <= 1'b0;
      pending_q       <= '0;
      collar_q        <= '0;
      own_q           <= 1'b0;
      abort_q         <= 1'b0;
      abort_reason_q  <= ERR_NONE;
      collar_abort_q  <= 1'b0;
      collar_reason_q <= ERR_NONE;
      pause_q         <= 1'b0;
      grant_q         <= 1'b0;
      deny_q          <= 1'b0;
      deny_reason_q   <= ERR_NONE;
      entry_q         <= '0;
      session_error_q <= ERR_NONE;
      up_q            <= '0;
      result_q        <= '0;
      repair_we_q     <= 1'b0;
      collar_start_q  <= 1'b0;
      seq_abort_q     <= 1'b0;
      cmp_clear_q     <= 1'b0;
      result_we_q     <= 1'b0;
      work_q          <= '0;
      any_fail_q      <= 1'b0;
      passes_q        <= '0;
      bira_finish_q   <= 1'b0;
      stop_q          <= 1'b0;
      restart_q       <= 1'b0;
      diagnostic_q    <= 1'b0;
      held_q          <= 1'b0;
      written_q       <= 1'b0;
    end else begin
      repair_we_q    <= 1'b0;
      collar_start_q <= 1'b0;
      seq_abort_q    <= 1'b0;
      cmp_clear_q    <= 1'b0;
      result_we_q    <= 1'b0;
      bira_finish_q  <= 1'b0;
      restart_q      <= 1'b0;

      // Held follows the check of the latest repair write
      if (repair_we_q) written_q <= 1'b1;
      if (check_q) held_q <= check_equal;

      // Stop and resume
      if (stop_hit_i && (state_q == RUN_TEST || state_q == RUN_DRAIN)) stop_q <= 1'b1;
      if (resume_i && stopped) begin
        stop_q <= 1'b0;
        if (restart_en_i) begin
          restart_q    <= 1'b1;
          diagnostic_q <= 1'b1;
        end
      end

      // Outgoing message
      if (up_q.valid && sb_up_ready_i) up_q.valid <= 1'b0;

      // Message flags
      if (msg_abort && !abort_q && state_q != RUN_IDLE && state_q != RUN_DONE) begin
        abort_q        <= 1'b1;
        abort_reason_q <= down_q.reason;
      end
      if (msg_grant) begin
        grant_q <= 1'b1;
        entry_q <= down_q.repair;
      end
      if (msg_deny) begin
        deny_q        <= 1'b1;
        deny_reason_q <= down_q.reason;
      end
      if (msg_pause) pause_q <= 1'b1;
      // An ABORT_COLLAR keeps a pause, so issue stays held until the
      // sequencer has taken the abort.
      if (msg_resume) pause_q <= 1'b0;
      if (msg_collar_abort) begin
        collar_abort_q  <= 1'b1;
        collar_reason_q <= down_q.reason;
      end

      unique case (state_q)
        RUN_IDLE, RUN_DONE: begin
          if (msg_start) begin
            finished_q      <= 1'b0;
            pending_q       <= mask_i & MAX_COLLARS_PER_CTRL'((1 << COLLARS_PER_CTRL) - 1);
            abort_q         <= 1'b0;
            collar_abort_q  <= 1'b0;
            pause_q         <= 1'b0;
            grant_q         <= 1'b0;
            deny_q          <= 1'b0;
            stop_q          <= 1'b0;
            diagnostic_q    <= 1'b0;
            session_error_q <= ERR_NONE;
            cmp_clear_q     <= 1'b1;
            if (needs_program_i && prog_state_i != PROG_COMMITTED) begin
              session_error_q <= ERR_ILLEGAL_PROGRAM;
              pending_q       <= '0;
            end
            state_q <= RUN_NEXT;
          end
        end

        RUN_NEXT: begin
          if (!up_q.valid) begin
            if (!found || abort_q || msg_abort) begin
              up_q.valid        <= 1'b1;
              up_q.kind         <= SB_DONE;
              up_q.collar       <= '0;
              up_q.result       <= '0;
              up_q.result.error <= session_error_q;
              state_q           <= RUN_DONE;
              finished_q        <= 1'b1;
            end else if (!own_gnt_i) begin
              collar_q               <= next_collar;
              pending_q[next_collar] <= 1'b0;
              collar_abort_q         <= 1'b0;
              pause_q                <= 1'b0;
              up_q.valid             <= 1'b1;
              up_q.kind              <= SB_ADMIT;
              up_q.collar            <= next_collar;
              up_q.result            <= '0;
              state_q                <= RUN_WAIT_GRANT;
            end
          end
        end

        RUN_WAIT_GRANT: begin
          if (grant_q) begin
            grant_q   <= 1'b0;
            held_q    <= 1'b0;
            written_q <= 1'b0;
            if (abort_q) begin
              // Grant overtaken by an abort, answered without the collar
              result_q            <= '0;
              result_q.verdict    <= VERDICT_ABORTED;
              result_q.error      <= abort_reason_q;
              result_q.diagnostic <= diagnostic_q;
              result_q.repair     <= entry_q;
              state_q             <= RUN_RESULT;
            end else begin
              own_q      <= 1'b1;
              work_q     <= granted;
              any_fail_q <= 1'b0;
              passes_q   <= '0;
              state_q    <= RUN_OWN;
            end
          end else if (deny_q) begin
            deny_q              <= 1'b0;
            result_we_q         <= 1'b1;
            result_q            <= '0;
            result_q.verdict    <= VERDICT_DENIED;
            result_q.error      <= deny_reason_q;
            result_q.diagnostic <= diagnostic_q;
            result_q.repair     <= entry_q;
            session_error_q     <= first_error(session_error_q, deny_reason_q);
            state_q             <= RUN_NEXT;
          end
        end

        RUN_OWN: begin
          if (stopping) begin
            state_q <= RUN_DRAIN;
          end else if (own_gnt_i) begin
            // The entry write leaves with the collar start, so the redundancy
            // pins have settled before the first operation reaches the macro.
            repair_we_q    <= 1'b1;
            collar_start_q <= 1'b1;
            state_q        <= RUN_TEST;
          end
        end

        RUN_TEST: begin
          if (stopping) begin
            seq_abort_q <= 1'b1;
            state_q     <= RUN_DRAIN;
          end else if (seq_done_i && !collar_start_q && !restart_q) begin
            state_q <= RUN_DRAIN;
          end
        end

        RUN_DRAIN: begin
          if (resume_i && stopped && restart_en_i) begin
            // A restart after the last operation runs the pair again
            state_q <= RUN_TEST;
          end else if (stop_q && !stopping) begin
            state_q <= RUN_DRAIN;
          end else if (!pipe_busy_i && !cmp_busy_i && !seq_abort_q && !stopping) begin
            bira_finish_q <= 1'b1;
            any_fail_q    <= any_fail_q || fail_seen_i;
            state_q       <= RUN_ANALYZE;
          end else if (!pipe_busy_i && !cmp_busy_i && !seq_abort_q) begin
            result_q             <= '0;
            result_q.verdict     <= verdict;
            result_q.error       <= stopping ? stop_reason : ERR_NONE;
            result_q.pair_na     <= pair_na_i;
            result_q.interact_na <= interact_na_i;
            result_q.diagnostic  <= diagnostic_q;
            result_q.repair      <= entry_q;
            if (stopping && written_q) begin
              // Aborted collars keep the repair they were granted with
              repair_we_q <= 1'b1;
              state_q     <= RUN_RESTORE;
            end else begin
              own_q   <= 1'b0;
              state_q <= RUN_RESULT;
            end
          end
        end

        RUN_ANALYZE: begin
          if (stopping || msg_collar_abort) begin
            state_q <= RUN_DRAIN;
          end else if (bira_done_i) begin
            if (bira_status_i == BIRA_REPAIRABLE && bira_new_alloc_i &&
                ({1'b0, passes_q} + 4'd1) <= 4'(VERIFY_PASSES)) begin
              // New spares go into the collar and the pair list runs again
              work_q         <= bira_repair_i;
              work_q.applied <= 1'b1;
              repair_we_q    <= 1'b1;
              passes_q       <= passes_q + 1'b1;
              state_q        <= RUN_APPLY;
            end else begin
              result_q             <= '0;
              result_q.verdict     <= (any_fail_q) ? VERDICT_FAIL : VERDICT_PASS;
              result_q.pair_na     <= pair_na_i;
              result_q.interact_na <= interact_na_i;
              result_q.diagnostic  <= diagnostic_q;
              result_q.bira        <= bira_new_alloc_i ? BIRA_UNREPAIRABLE : bira_status_i;
              result_q.repair      <= work_q;
              if (bira_status_i == BIRA_REPAIRABLE && !bira_new_alloc_i) begin
                result_q.repair <= bira_repair_i;
              end
              result_q.repair.status <= bira_new_alloc_i ? BIRA_UNREPAIRABLE : bira_status_i;
              if (diagnostic_q) begin
                // The collar goes back to the entry of its grant, because a
                // diagnostic result never reaches the repair table.
                repair_we_q <= 1'b1;
                state_q     <= RUN_RESTORE;
              end else begin
                own_q   <= 1'b0;
                state_q <= RUN_RESULT;
              end
            end
          end
        end

        RUN_APPLY: begin
          collar_start_q <= 1'b1;
          state_q        <= RUN_TEST;
        end

        RUN_RESTORE: begin
          state_q <= RUN_RESULT;
        end

        // The write-back is read back in the first cycle here, so ownership
        // ends only after it and the RESULT keeps its timing.
        RUN_RESULT: begin
          if (!repair_we_q) own_q <= 1'b0;
          if (!up_q.valid) begin
            up_q.valid       <= 1'b1;
            up_q.kind        <= SB_RESULT;
            up_q.collar      <= collar_q;
            up_q.result      <= result_q;
            up_q.result.held <= held_now;
            result_q.held    <= held_now;
            result_we_q      <= 1'b1;
            session_error_q  <= first_error(session_error_q, result_q.error);
            collar_abort_q   <= 1'b0;
            pause_q          <= 1'b0;
            stop_q           <= 1'b0;
            state_q          <= RUN_NEXT;
          end
        end

        default: state_q <= RUN_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign sb_up_o         = up_q;
  assign own_o           = own_q;
  assign collar_o        = collar_q;
  assign repair_we_o     = repair_we_q;
  assign repair_o        = (state_q == RUN_RESTORE || stopping) ? granted : work_q;
  assign seq_restart_o   = restart_q;
  assign stopped_o       = stopped;
  assign collar_start_o  = collar_start_q;
  assign hold_o          = pause_q || stop_q || restart_q;
  assign seq_abort_o     = seq_abort_q;
  assign cmp_clear_o     = cmp_clear_q;
  assign bira_start_o    = collar_start_q;
  assign bira_finish_o   = bira_finish_q;
  assign bira_entry_o    = work_q;
  assign running_o       = (state_q != RUN_IDLE) && (state_q != RUN_DONE);
  assign finished_o      = finished_q;
  assign session_error_o = session_error_q;
  assign result_we_o     = result_we_q;
  assign result_index_o  = collar_q;
  assign result_o        = result_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Outgoing message held until taken
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   up_q.valid && !sb_up_ready_i |=> up_q.valid && $stable(
      up_q
  ))
  else $error("sno_ctrl_run: sideband message changed before it was taken");

  // One grant or denial per admission request
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   (msg_grant || msg_deny) |-> (state_q == RUN_WAIT_GRANT) && !grant_q && !deny_q)
  else $error("sno_ctrl_run: grant or denial without an open admission request");

  // Stop only while a collar is under test
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   stop_q |-> state_q == RUN_TEST || state_q == RUN_DRAIN ||
                              state_q == RUN_RESTORE || state_q == RUN_RESULT)
  else $error("sno_ctrl_run: stop held outside a collar test");

  // The granted entry reaches the collar with the collar start
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   collar_start_q && state_q == RUN_TEST && passes_q == '0 && !restart_q |->
                   (repair_we_o && repair_o == granted) || stopping)
  else $error("sno_ctrl_run: collar started without the granted entry written");

  // Held only for a collar the controller wrote
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   up_q.valid && up_q.kind == SB_RESULT && up_q.result.held |->
                   up_q.result.verdict != VERDICT_DENIED)
  else $error("sno_ctrl_run: held set on a denied collar");

  // Write-back only to a collar written in this grant
  assert property (@(posedge clk_i) disable iff (!rst_n_i) state_q == RUN_RESTORE |-> written_q)
  else $error("sno_ctrl_run: write-back to a collar never written in this grant");

  // Repair writes only to a collar with granted ownership
  assert property (@(posedge clk_i) disable iff (!rst_n_i) repair_we_o |-> own_o && own_gnt_i)
  else $error("sno_ctrl_run: repair write before own_gnt");

  // Every repair write is checked before the collar is released
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   repair_we_o |=> own_o && own_gnt_i && check_q)
  else $error("sno_ctrl_run: collar released before its repair write was read back");

  // The result is sent after the last write was checked
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   up_q.valid && up_q.kind == SB_RESULT |-> !repair_we_q && !check_q)
  else $error("sno_ctrl_run: result sent before the last repair write was read back");

  // Held only for a collar written in this grant
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   up_q.valid && up_q.kind == SB_RESULT && up_q.result.held |-> written_q)
  else $error("sno_ctrl_run: held set on a collar never written");

  // ABORT and ABORT_COLLAR are final for the grant
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   stopping && collar_live |=> stopping && $stable(
      stop_reason
  ) && $stable(
      pause_q
  ))
  else $error("sno_ctrl_run: message after an abort changed the collar");

  // No test while another collar still answers
  assert property (@(posedge clk_i) disable iff (!rst_n_i) collar_start_q |-> own_q)
  else $error("sno_ctrl_run: collar started without ownership");
`endif

endmodule
