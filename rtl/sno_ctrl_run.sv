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
    input  logic                                       transparent_i,
    input  sno_refusal_e                               transp_refusal_i,
    input  logic                                       sig_named_i,
    output sno_refusal_e                               refusal_o,
    // Collar ownership
    output logic                                       own_o,
    output logic            [            COLLAR_W-1:0] collar_o,
    input  logic                                       own_gnt_i,
    input  logic                                       rom_i,
    input  logic                                       cam_i,
    input  logic                                       norepair_i,
    output logic                                       repair_we_o,
    output sno_repair_t                                repair_o,
    input  logic            [             CHAIN_W-1:0] repair_back_i,
    // Sequencer
    output logic                                       collar_start_o,
    output logic                                       hold_o,
    output logic                                       seq_abort_o,
    input  logic                                       seq_done_i,
    input  logic                                       restore_i,
    input  logic                                       pair_na_i,
    input  logic                                       interact_na_i,
    // Redundancy analysis
    output logic                                       bira_start_o,
    output logic                                       bira_finish_o,
    output sno_repair_t                                bira_entry_o,
    input  logic                                       bira_done_i,
    input  sno_bira_e                                  bira_status_i,
    input  sno_repair_t                                bira_repair_i,
    input  logic                                       bira_new_alloc_i,
    // Comparator and issue pipeline
    output logic                                       cmp_clear_o,
    input  logic                                       pipe_busy_i,
    input  logic                                       cmp_busy_i,
    input  logic                                       fail_seen_i,
    // Diagnosis
    input  logic            [                    15:0] diag_stop_i,
    input  logic            [                     1:0] read_copies_m1_i,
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

  run_state_e                              state_q;
  sb_down_t                                down_q;
  logic                                    finished_q;
  logic         [MAX_COLLARS_PER_CTRL-1:0] pending_q;
  logic         [            COLLAR_W-1:0] collar_q;
  logic                                    own_q;
  logic                                    abort_q;
  sno_err_e                                abort_reason_q;
  logic                                    collar_abort_q;
  sno_err_e                                collar_reason_q;
  logic                                    pause_q;
  logic                                    grant_q;
  logic                                    deny_q;
  sno_err_e                                deny_reason_q;
  sno_repair_t                             entry_q;
  sno_err_e                                session_error_q;
  sb_up_t                                  up_q;
  logic                                    repair_we_q;
  logic                                    collar_start_q;
  logic                                    seq_abort_q;
  logic                                    cmp_clear_q;
  logic                                    result_we_q;
  sno_repair_t                             work_q;
  logic         [                     2:0] passes_q;
  logic                                    bira_finish_q;
  logic                                    stop_q;
  logic                                    restart_q;
  logic                                    diagnostic_q;
  sno_refusal_e                            refusal_q;
  sno_repair_t                             granted;
  logic                                    written;
  logic                                    check;
  sno_result_t                             result;
  sno_result_t                             final_result;

  // Granted entry as the write at grant leaves it in the collar
  always_comb begin
    granted         = entry_q;
    granted.applied = 1'b1;
  end

  // ==========================================================================
  // Session checks
  // ==========================================================================

  sno_refusal_e refusal;
  logic         diagnosis_on;
  logic         refused;

  assign diagnosis_on = diag_stop_i != '0 || restart_en_i || read_copies_m1_i != '0;

  // Causes in priority order. SIGNATURE is refused in a session that is not
  // transparent, whatever else the pairs hold.
  always_comb begin
    refusal = REFUSE_NONE;
    if (transparent_i) begin
      if (transp_refusal_i != REFUSE_NONE) refusal = transp_refusal_i;
      else if (diagnosis_on) refusal = REFUSE_DIAGNOSIS;
    end else if (sig_named_i) begin
      refusal = REFUSE_SIGNATURE;
    end
  end

  assign refused = (needs_program_i && prog_state_i != PROG_COMMITTED) || refusal != REFUSE_NONE;

  // An in-field START ends a session that is not transparent at once. This
  // check comes ahead of the program checks.
  logic not_transparent;

  assign not_transparent = down_q.infield && !transparent_i;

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
  // analysis, so messages taken there must act. The GRANT is taken a cycle
  // before the state leaves RUN_WAIT_GRANT, so a message sent right after
  // it is taken while grant_q is still set.
  assign collar_live = (state_q == RUN_WAIT_GRANT && grant_q) || (state_q == RUN_OWN) ||
                       (state_q == RUN_TEST) || (state_q == RUN_DRAIN) ||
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
  // Collar stop
  // ==========================================================================

  sno_err_e stop_reason;

  // ABORT_COLLAR is ignored once an ABORT is taken, so a set collar abort
  // always came first and its reason wins.
  assign stop_reason = collar_abort_q ? collar_reason_q : abort_reason_q;

  // A stop is shown once issue has halted and the operations in flight have
  // drained, so the records and the resume point no longer change.
  logic stopped;

  assign stopped = stop_q && !stopping && !pipe_busy_i && !cmp_busy_i &&
                   (state_q == RUN_TEST || state_q == RUN_DRAIN);

  function automatic sno_err_e first_error(sno_err_e current, sno_err_e candidate);
    return (current == ERR_NONE) ? candidate : current;
  endfunction

  // ==========================================================================
  // Collar events
  // ==========================================================================

  logic drained;
  logic drain_hold;
  logic verify;
  logic take_grant;
  logic take_deny;
  logic grant_check;
  logic pass_end;
  logic collar_end;
  logic analysis_end;
  logic send_result;
  logic grant_unowned;

  // The sequencer keeps issuing through a restore sweep or a CAM invalidate
  // sweep, so the drain also waits for the sweep's last write.
  // A collar without a repair register (ROM signature pass, CAM-ML) runs with
  // no BIRA, verify pass or repair write. The nth fail can be the last
  // record of its run, whose stop is seen in the cycle the comparator
  // drains, so that cycle holds the drain too.
  logic no_analysis;

  assign no_analysis = norepair_i && (state_q != RUN_IDLE) && (state_q != RUN_DONE);
  assign drained = !pipe_busy_i && !cmp_busy_i && !seq_abort_q && !restore_i;
  assign drain_hold = (stop_q || stop_hit_i) && !stopping;
  assign verify = bira_status_i == BIRA_REPAIRABLE && bira_new_alloc_i &&
                  ({1'b0, passes_q} + 4'd1) <= 4'(VERIFY_PASSES);

  assign take_grant = state_q == RUN_WAIT_GRANT && grant_q;
  assign take_deny = state_q == RUN_WAIT_GRANT && !grant_q && deny_q;
  assign grant_unowned = take_grant && abort_q;
  assign grant_check = state_q == RUN_OWN && !stopping && own_gnt_i && transparent_i && !norepair_i;
  assign pass_end = state_q == RUN_DRAIN && !drain_hold && drained && !stopping && !transparent_i &&
                    !no_analysis;
  assign collar_end = state_q == RUN_DRAIN && !drain_hold && drained &&
                      (stopping || transparent_i || no_analysis);
  assign analysis_end = state_q == RUN_ANALYZE && !stopping && !msg_collar_abort && bira_done_i &&
                        !verify;
  assign send_result = state_q == RUN_RESULT && !up_q.valid;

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
      repair_we_q     <= 1'b0;
      collar_start_q  <= 1'b0;
      seq_abort_q     <= 1'b0;
      cmp_clear_q     <= 1'b0;
      result_we_q     <= 1'b0;
      work_q          <= '0;
      passes_q        <= '0;
      bira_finish_q   <= 1'b0;
      stop_q          <= 1'b0;
      restart_q       <= 1'b0;
      diagnostic_q    <= 1'b0;
      refusal_q       <= REFUSE_NONE;
    end else begin
      repair_we_q    <= 1'b0;
      collar_start_q <= 1'b0;
      seq_abort_q    <= 1'b0;
      cmp_clear_q    <= 1'b0;
      result_we_q    <= 1'b0;
      bira_finish_q  <= 1'b0;
      restart_q      <= 1'b0;

      // Stop and resume
      if (stop_hit_i && (state_q == RUN_TEST || state_q == RUN_DRAIN)) stop_q <= 1'b1;
      if (resume_i && stopped) begin
        stop_q <= 1'b0;
        if (restart_en_i && !norepair_i) begin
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
            refusal_q       <= refusal;
            if (not_transparent) begin
              session_error_q <= ERR_NOT_TRANSPARENT;
              pending_q       <= '0;
            end else if (refused) begin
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
          if (take_grant) begin
            grant_q <= 1'b0;
            if (abort_q) begin
              state_q <= RUN_RESULT;
            end else begin
              own_q    <= 1'b1;
              work_q   <= granted;
              passes_q <= '0;
              state_q  <= RUN_OWN;
            end
          end else if (take_deny) begin
            deny_q          <= 1'b0;
            result_we_q     <= 1'b1;
            session_error_q <= first_error(session_error_q, deny_reason_q);
            state_q         <= RUN_NEXT;
          end
        end

        RUN_OWN: begin
          if (stopping) begin
            state_q <= RUN_DRAIN;
          end else if (own_gnt_i) begin
            // The entry write leaves with the collar start, so the redundancy
            // pins have settled before the first operation reaches the macro.
            // A transparent session only reads the entry back, and ROM and
            // CAM collars have no repair register.
            repair_we_q    <= !transparent_i && !norepair_i;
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
          if (resume_i && stopped && restart_en_i && !norepair_i) begin
            // A restart after the last operation runs the pair again
            state_q <= RUN_TEST;
          end else if (pass_end) begin
            bira_finish_q <= 1'b1;
            state_q       <= RUN_ANALYZE;
          end else if (collar_end) begin
            if (stopping && written) begin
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
            if (verify) begin
              // New spares go into the collar and the pair list runs again
              work_q         <= bira_repair_i;
              work_q.applied <= 1'b1;
              repair_we_q    <= 1'b1;
              passes_q       <= passes_q + 1'b1;
              state_q        <= RUN_APPLY;
            end else if (diagnostic_q) begin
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
          if (send_result) begin
            up_q.valid      <= 1'b1;
            up_q.kind       <= SB_RESULT;
            up_q.collar     <= collar_q;
            up_q.result     <= final_result;
            result_we_q     <= 1'b1;
            session_error_q <= first_error(session_error_q, result.error);
            collar_abort_q  <= 1'b0;
            pause_q         <= 1'b0;
            stop_q          <= 1'b0;
            state_q         <= RUN_NEXT;
          end
        end

        default: state_q <= RUN_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Collar result
  // ==========================================================================

  // A transparent grant writes nothing, so the read-back at grant compares
  // the collar with the table entry as it came, applied flag included.
  sno_ctrl_result u_result (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .transparent_i   (transparent_i),
      .diagnostic_i    (diagnostic_q && !norepair_i),
      .grant_i         (take_grant),
      .grant_check_i   (grant_check),
      .granted_i       (entry_q[CHAIN_W-1:0]),
      .repair_we_i     (repair_we_q),
      .repair_i        (repair_o[CHAIN_W-1:0]),
      .repair_back_i   (repair_back_i),
      .written_o       (written),
      .check_o         (check),
      .pass_end_i      (pass_end),
      .fail_seen_i     (fail_seen_i),
      .stopping_i      (stopping),
      .stop_reason_i   (stop_reason),
      .deny_reason_i   (deny_reason_q),
      .pair_na_i       (pair_na_i && !rom_i),
      .interact_na_i   (interact_na_i && !norepair_i),
      .entry_i         (entry_q),
      .work_i          (work_q),
      .bira_status_i   (bira_status_i),
      .bira_repair_i   (bira_repair_i),
      .bira_new_alloc_i(bira_new_alloc_i),
      .deny_i          (take_deny),
      .unowned_i       (grant_unowned),
      .drained_i       (collar_end),
      .analyzed_i      (analysis_end),
      .send_i          (send_result),
      .result_o        (result),
      .final_result_o  (final_result)
  );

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
  assign bira_start_o    = collar_start_q && !cam_i;
  assign bira_finish_o   = bira_finish_q;
  assign bira_entry_o    = work_q;
  assign running_o       = (state_q != RUN_IDLE) && (state_q != RUN_DONE);
  assign finished_o      = finished_q;
  assign session_error_o = session_error_q;
  assign result_we_o     = result_we_q;
  assign result_index_o  = collar_q;
  assign result_o        = result;
  assign refusal_o       = refusal_q;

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
                   collar_start_q && state_q == RUN_TEST && passes_q == '0 && !restart_q &&
                   !transparent_i && !norepair_i |-> (repair_we_o && repair_o == granted) || stopping)
  else $error("sno_ctrl_run: collar started without the granted entry written");

  // Held only for a collar the controller wrote
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   up_q.valid && up_q.kind == SB_RESULT && up_q.result.held |->
                   up_q.result.verdict != VERDICT_DENIED)
  else $error("sno_ctrl_run: held set on a denied collar");

  // Write-back only to a collar written in this grant
  assert property (@(posedge clk_i) disable iff (!rst_n_i) state_q == RUN_RESTORE |-> written)
  else $error("sno_ctrl_run: write-back to a collar never written in this grant");

  // Repair writes only to a collar with granted ownership
  assert property (@(posedge clk_i) disable iff (!rst_n_i) repair_we_o |-> own_o && own_gnt_i)
  else $error("sno_ctrl_run: repair write before own_gnt");

  // Every repair write is checked before the collar is released
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   repair_we_o |=> own_o && own_gnt_i && check)
  else $error("sno_ctrl_run: collar released before its repair write was read back");

  // The result is sent after the last write was checked
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   up_q.valid && up_q.kind == SB_RESULT |-> !repair_we_q && !check)
  else $error("sno_ctrl_run: result sent before the last repair write was read back");

  // Held only for a collar written or read back in this grant
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   up_q.valid && up_q.kind == SB_RESULT && up_q.result.held |->
                   up_q.result.readback && (written || transparent_i))
  else $error("sno_ctrl_run: held set on a collar never written or read back");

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

  // No sequencer abort with a collar start
  start_without_abort :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) collar_start_q |-> !seq_abort_q)
  else $error("sno_ctrl_run: collar start and sequencer abort in one cycle");

  // Transparent sessions write no repair register
  assert property (@(posedge clk_i) disable iff (!rst_n_i) repair_we_o |-> !transparent_i)
  else $error("sno_ctrl_run: repair write in a transparent session");

  // Transparent results carry the flag and no BIRA outcome
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   transparent_i && up_q.valid && up_q.kind == SB_RESULT |->
                   up_q.result.transparent && up_q.result.bira == BIRA_NONE)
  else $error("sno_ctrl_run: transparent RESULT without its flag or with a BIRA outcome");

  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   transparent_i && result_we_q |-> result.transparent && result.bira == BIRA_NONE)
  else $error("sno_ctrl_run: transparent RESULT register without its flag or with a BIRA outcome");

  // The sweep runs on an owned collar and the RESULT waits for it
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   restore_i |-> own_q && state_q == RUN_DRAIN &&
                                 !(up_q.valid && up_q.kind == SB_RESULT))
  else $error("sno_ctrl_run: RESULT or release during a restore sweep");

  // An in-field START of a session that is not transparent admits nothing
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   msg_start && not_transparent && (state_q == RUN_IDLE || state_q == RUN_DONE)
                   |=> pending_q == '0 && session_error_q == ERR_NOT_TRANSPARENT)
  else $error("sno_ctrl_run: in-field START of a session that is not transparent went on");

  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   up_q.valid && up_q.kind == SB_ADMIT |-> session_error_q != ERR_NOT_TRANSPARENT)
  else $error("sno_ctrl_run: ADMIT in a session refused as not transparent");

  // A session that is not transparent and names SIGNATURE admits nothing
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   msg_start && sig_named_i && !transparent_i &&
                   (state_q == RUN_IDLE || state_q == RUN_DONE) |=>
                   pending_q == '0 && refusal_q == REFUSE_SIGNATURE && session_error_q != ERR_NONE)
  else $error("sno_ctrl_run: SIGNATURE accepted in a session that is not transparent");

  // A ROM collar is never written, read back or analysed, and its RESULT has
  // no BIRA outcome and no allocation change
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   rom_i && own_q |-> !repair_we_o && !grant_check && !bira_finish_q &&
                                      state_q != RUN_ANALYZE && state_q != RUN_APPLY)
  else $error("sno_ctrl_run: ROM collar written, read back or analysed");

  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   rom_i && up_q.valid && up_q.kind == SB_RESULT |->
                   up_q.result.bira == BIRA_NONE && up_q.result.repair == entry_q &&
                   !up_q.result.pair_na && !up_q.result.interact_na && !up_q.result.diagnostic &&
                   !up_q.result.held && !up_q.result.readback &&
                   up_q.result.transparent == transparent_i)
  else $error("sno_ctrl_run: ROM collar RESULT with BIRA status, allocation or flags");

  // A restart on a ROM collar acts as a plain resume
  assert property (@(posedge clk_i) disable iff (!rst_n_i) rom_i |-> !restart_q)
  else $error("sno_ctrl_run: restart on a ROM collar");

  // The sequencer runs a ROM collar's pass whatever the pair list holds
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   rom_i && state_q == RUN_DRAIN |-> !pair_na_i && !interact_na_i)
  else $error("sno_ctrl_run: pair not applicable on a ROM collar");

  // A CAM collar is never written, read back, analysed or given to BIRA, and
  // its RESULT carries PASS, FAIL or ABORTED with the entry of its grant
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   cam_i && own_q |-> !repair_we_o && !grant_check && !bira_start_o &&
                                      !bira_finish_q && state_q != RUN_ANALYZE &&
                                      state_q != RUN_APPLY && state_q != RUN_RESTORE)
  else $error("sno_ctrl_run: CAM collar written, read back or analysed");

  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   cam_i && up_q.valid && up_q.kind == SB_RESULT |->
                   up_q.result.bira == BIRA_NONE && up_q.result.repair == entry_q &&
                   !up_q.result.interact_na && !up_q.result.diagnostic && !up_q.result.held &&
                   !up_q.result.readback && up_q.result.transparent == transparent_i &&
                   up_q.result.verdict inside {VERDICT_PASS, VERDICT_FAIL, VERDICT_ABORTED})
  else $error("sno_ctrl_run: CAM collar RESULT with BIRA status, allocation or flags");

  // A restart on a CAM collar acts as a plain resume
  assert property (@(posedge clk_i) disable iff (!rst_n_i) cam_i |-> !restart_q)
  else $error("sno_ctrl_run: restart on a CAM collar");

  // SESSION is configuration and holds through a run
  assert property (@(posedge clk_i) disable iff (!rst_n_i) running_o && $past(
      running_o
  ) |-> $stable(
      transparent_i
  ))
  else $error("sno_ctrl_run: transparent setting changed during a run");

  // A PAUSE for the granted collar holds issue until its RESUME or RESULT,
  // also when it is taken before the state leaves RUN_WAIT_GRANT
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   down_q.valid && down_q.kind == SB_PAUSE && down_q.collar == collar_q &&
                   (grant_q || own_q) && !stopping &&
                   !(state_q inside {RUN_RESTORE, RUN_RESULT}) |=>
                   hold_o until (send_result || (down_q.valid && down_q.kind == SB_RESUME &&
                                                 down_q.collar == collar_q && !stopping)))
  else $error("sno_ctrl_run: PAUSE for the granted collar did not hold issue until its RESUME");
`endif

endmodule
