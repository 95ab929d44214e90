// ============================================================================
// tb_sched_pkg.sv : stub controller for the scheduler testbench
// ============================================================================

package tb_sched_pkg;

  import sno_pkg::*;

  localparam sno_cfg_t TB_CFG = SNO_CFG_DEFAULT;
  localparam int unsigned TB_CTRL = int'(TB_CFG.num_ctrl);
  localparam int unsigned TB_CPC = int'(TB_CFG.collars_per_ctrl);
  localparam int unsigned TB_COLLARS = TB_CTRL * TB_CPC;

  int unsigned stub_failures = 0;

  function automatic void stub_fail(string text);
    stub_failures++;
    $error("%s", text);
  endfunction

  function automatic int unsigned collar_weight(int unsigned ctrl, int unsigned collar);
    return int'(TB_CFG.collar[ctrl*TB_CPC+collar].weight);
  endfunction

  // Random repair entry with legal spare states
  function automatic sno_repair_t random_repair();
    sno_repair_t entry;
    entry = '0;
    for (int s = 0; s < MAX_SPARE_ROWS; s++) begin
      entry.rows[s].state = sno_spare_e'($urandom_range(2));
      entry.rows[s].row   = ROW_W'($urandom);
    end
    for (int s = 0; s < MAX_SPARE_COLS; s++) begin
      entry.cols[s].state = sno_spare_e'($urandom_range(2));
      entry.cols[s].io    = BIT_W'($urandom);
    end
    entry.applied = 1'($urandom);
    entry.status  = sno_bira_e'($urandom_range(3));
    return entry;
  endfunction

  // ==========================================================================
  // Stub controller
  // ==========================================================================

  class sched_ctrl_stub;

    virtual tb_sched_if #(.NUM_CTRL(TB_CTRL)) vif;
    int unsigned index;

    // Knobs
    int unsigned ready_percent = 70;
    int unsigned gap_max = 3;
    int unsigned test_min = 5;
    int unsigned test_max = 40;
    int unsigned diagnostic_percent = 10;
    int unsigned collars[$];
    bit transparent = 0;
    sno_verdict_e verdict = VERDICT_NONE;
    bit hold_done = 0;

    // Observed
    sno_sb_down_t rx_q[$];
    bit start_infield[$];
    int unsigned sessions;
    int unsigned grants, denies, results, aborted_results;
    int unsigned pauses, resumes, collar_aborts, aborts;
    sno_err_e deny_reasons[$];
    sno_err_e abort_reason;
    sno_err_e session_error;
    bit done_waiting = 0;
    sno_result_t done_result;

    function new(virtual tb_sched_if #(.NUM_CTRL(TB_CTRL)) vif, int unsigned index);
      this.vif   = vif;
      this.index = index;
      clear();
    endfunction

    function void clear();
      rx_q.delete();
      deny_reasons.delete();
      start_infield.delete();
      sessions        = 0;
      grants          = 0;
      denies          = 0;
      results         = 0;
      aborted_results = 0;
      pauses          = 0;
      resumes         = 0;
      collar_aborts   = 0;
      aborts          = 0;
      abort_reason    = ERR_NONE;
    endfunction

    // Receiver with random ready
    task automatic receive();
      forever begin
        @(posedge vif.clk);
        if (vif.sb_down[index].valid && vif.sb_down_ready[index]) begin
          rx_q.push_back(vif.sb_down[index]);
        end
        @(negedge vif.clk);
        vif.sb_down_ready[index] = ($urandom_range(99) < ready_percent);
      end
    endtask

    task automatic send(sno_sb_up_e kind, int unsigned collar, sno_result_t result);
      repeat ($urandom_range(gap_max)) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.sb_up[index].valid  = 1'b1;
      vif.sb_up[index].kind   = kind;
      vif.sb_up[index].collar = COLLAR_W'(collar);
      vif.sb_up[index].result = result;
      forever begin
        @(posedge vif.clk);
        if (vif.sb_up_ready[index]) break;
      end
      @(negedge vif.clk);
      vif.sb_up[index] = '0;
    endtask

    // With hold_done set, DONE waits until the bench raises it, so the bench
    // picks the cycle in which it is taken
    task automatic hold(sno_result_t result);
      done_result  = result;
      done_waiting = 1;
      forever begin
        @(posedge vif.clk);
        if (vif.sb_up[index].valid && vif.sb_up_ready[index]) break;
      end
      @(negedge vif.clk);
      vif.sb_up[index] = '0;
      done_waiting = 0;
      hold_done    = 0;
    endtask

    task automatic next_message(output sno_sb_down_t message);
      while (rx_q.size() == 0) @(posedge vif.clk);
      message = rx_q.pop_front();
    endtask

    // Idle until START. An ABORT that finds the stub idle is answered with
    // DONE at once.
    task automatic wait_start();
      sno_sb_down_t message;
      sno_result_t  empty;
      empty = '0;
      forever begin
        next_message(message);
        if (message.kind == SB_START) begin
          start_infield.push_back(message.infield);
          return;
        end
        if (message.kind == SB_ABORT) begin
          send(SB_DONE, 0, empty);
        end else if (!(message.kind inside {SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR})) begin
          stub_fail($sformatf("ctrl %0d: %s while idle", index, message.kind.name()));
        end
      end
    endtask

    task automatic session();
      sno_sb_down_t message;
      sno_result_t  result;
      bit           aborted;
      bit           answered;
      bit           granted;
      bit           paused;
      bit           finished;
      int unsigned  remaining;

      wait_start();
      sessions++;
      aborted       = 0;
      session_error = ERR_NONE;

      foreach (collars[i]) begin
        if (aborted) break;
        send(SB_ADMIT, collars[i], '0);

        // Answer
        answered = 0;
        granted  = 0;
        while (!answered) begin
          next_message(message);
          unique case (message.kind)
            SB_GRANT, SB_DENY: begin
              if (int'(message.collar) != int'(collars[i])) begin
                stub_fail(
                    $sformatf(
                    "ctrl %0d: answer for collar %0d, asked %0d", index, message.collar, collars[i]
                    ));
              end
              answered = 1;
              granted  = (message.kind == SB_GRANT);
              if (!granted) begin
                denies++;
                deny_reasons.push_back(message.reason);
                if (session_error == ERR_NONE) session_error = message.reason;
              end
            end
            SB_ABORT: begin
              aborted = 1;
              aborts++;
              abort_reason = message.reason;
            end
            SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR: ;
            default:
            stub_fail($sformatf("ctrl %0d: %s during admission", index, message.kind.name()));
          endcase
        end
        if (!granted) continue;
        grants++;

        // Test
        result       = '0;
        result.error = ERR_NONE;
        remaining    = $urandom_range(test_max, test_min);
        paused       = 0;
        finished     = 0;
        if (aborted) begin
          result.verdict = VERDICT_ABORTED;
          result.error   = abort_reason;
          finished       = 1;
        end
        while (!finished) begin
          @(posedge vif.clk);
          while (rx_q.size() != 0 && !finished) begin
            message = rx_q.pop_front();
            if ((message.kind inside {SB_PAUSE, SB_RESUME, SB_ABORT_COLLAR})
                && (int'(message.collar) != int'(collars[i]))) begin
              continue;
            end
            unique case (message.kind)
              SB_PAUSE: begin
                if (paused) stub_fail($sformatf("ctrl %0d: PAUSE while paused", index));
                paused = 1;
                pauses++;
              end
              SB_RESUME: begin
                if (!paused) stub_fail($sformatf("ctrl %0d: RESUME without PAUSE", index));
                paused = 0;
                resumes++;
              end
              SB_ABORT_COLLAR: begin
                collar_aborts++;
                result.verdict = VERDICT_ABORTED;
                result.error   = message.reason;
                finished       = 1;
              end
              SB_ABORT: begin
                aborts++;
                aborted        = 1;
                abort_reason   = message.reason;
                result.verdict = VERDICT_ABORTED;
                result.error   = message.reason;
                finished       = 1;
              end
              default:
              stub_fail($sformatf("ctrl %0d: %s during a test", index, message.kind.name()));
            endcase
          end
          if (!finished && !paused) begin
            remaining--;
            if (remaining == 0) begin
              finished          = 1;
              result.verdict    = ($urandom_range(1) != 0) ? VERDICT_FAIL : VERDICT_PASS;
              result.bira       = BIRA_REPAIRABLE;
              result.repair     = random_repair();
              result.diagnostic = ($urandom_range(99) < diagnostic_percent);
              if (verdict != VERDICT_NONE) result.verdict = verdict;
              if (transparent) begin
                result.transparent = 1'b1;
                result.bira        = BIRA_NONE;
                result.diagnostic  = 1'b0;
              end
            end
          end
        end
        if (result.verdict == VERDICT_ABORTED) aborted_results++;
        if (session_error == ERR_NONE) session_error = result.error;
        results++;
        send(SB_RESULT, collars[i], result);
      end

      result       = '0;
      result.error = session_error;
      if (hold_done) hold(result);
      else send(SB_DONE, 0, result);
    endtask

  endclass

endpackage
