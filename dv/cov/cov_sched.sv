// ============================================================================
// cov_sched.sv : scheduler sideband messages, reasons and run events
// ============================================================================

module cov_sched
  import sno_pkg::*;
#(
    parameter int unsigned NUM_CTRL = 1
) (
    input logic                                clk_i,
    input logic                                rst_n_i,
    input sno_sb_down_t [NUM_CTRL-1:0]         sb_down_o,
    input logic         [NUM_CTRL-1:0]         sb_down_ready_i,
    input sno_sb_up_t   [NUM_CTRL-1:0]         sb_up_i,
    input logic         [NUM_CTRL-1:0]         sb_up_ready_o,
    input logic         [BUDGET_W-1:0]         budget_i,
    input logic         [BUDGET_W-1:0]         weight_sum_o,
    input logic                                watchdog_event_o,
    input logic                                run_done_event_o,
    input logic                                run_error_event_o
);

  typedef enum logic [3:0] {
    MSG_START,
    MSG_ABORT_RUN,
    MSG_ABORT_WATCHDOG,
    MSG_GRANT,
    MSG_DENY_BUDGET,
    MSG_DENY_TIMEOUT,
    MSG_DENY_ABORTED,
    MSG_PAUSE,
    MSG_RESUME,
    MSG_ABORT_COLLAR,
    MSG_OTHER
  } message_e;

  function automatic message_e classify(sno_sb_down_t message);
    unique case (message.kind)
      SB_START: return MSG_START;
      SB_ABORT: return message.reason == ERR_WATCHDOG ? MSG_ABORT_WATCHDOG : MSG_ABORT_RUN;
      SB_GRANT: return MSG_GRANT;
      SB_DENY: begin
        if (message.reason == ERR_BUDGET) return MSG_DENY_BUDGET;
        if (message.reason == ERR_QUIESCE_TIMEOUT) return MSG_DENY_TIMEOUT;
        if (message.reason == ERR_ABORTED) return MSG_DENY_ABORTED;
        return MSG_OTHER;
      end
      SB_PAUSE: return MSG_PAUSE;
      SB_RESUME: return MSG_RESUME;
      SB_ABORT_COLLAR: return MSG_ABORT_COLLAR;
      default: return MSG_OTHER;
    endcase
  endfunction

  covergroup cg_sched_down with function sample (message_e down);
    cp_message: coverpoint down {
      bins start = {MSG_START};
      bins abort_run = {MSG_ABORT_RUN};
      bins abort_watchdog = {MSG_ABORT_WATCHDOG};
      bins grant = {MSG_GRANT};
      bins deny_budget = {MSG_DENY_BUDGET};
      bins deny_timeout = {MSG_DENY_TIMEOUT};
      bins deny_aborted = {MSG_DENY_ABORTED};
      bins pause = {MSG_PAUSE};
      bins resume = {MSG_RESUME};
      bins abort_collar = {MSG_ABORT_COLLAR};
    }
  endgroup

  covergroup cg_sched_up with function sample (sno_sb_up_e up);
    cp_kind: coverpoint up {
      bins admit = {SB_ADMIT};
      bins result = {SB_RESULT};
      bins done = {SB_DONE};
    }
  endgroup

  // Values are passed to sample(), because a covergroup that reads module
  // signals itself sees one instance only under Verilator
  covergroup cg_sched_run with function sample (logic budget_full, logic watchdog, logic run_done, logic run_error);
    cp_budget_full: coverpoint budget_full {bins reached = {1'b1};}
    cp_watchdog: coverpoint watchdog {bins expired = {1'b1};}
    cp_run_done: coverpoint run_done {bins done = {1'b1};}
    cp_run_error: coverpoint run_error {bins error = {1'b1};}
  endgroup

  cg_sched_down sched_down = new();
  cg_sched_up   sched_up = new();
  cg_sched_run  sched_run = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i) begin
      for (int ctrl = 0; ctrl < int'(NUM_CTRL); ctrl++) begin
        if (sb_down_o[ctrl].valid && sb_down_ready_i[ctrl]) sched_down.sample(classify(sb_down_o[ctrl]));
        if (sb_up_i[ctrl].valid && sb_up_ready_o[ctrl]) sched_up.sample(sb_up_i[ctrl].kind);
      end
      sched_run.sample(weight_sum_o == budget_i && weight_sum_o != 0, watchdog_event_o, run_done_event_o,
                       run_error_event_o);
    end
  end

  // A covergroup whose sample() calls were optimized away is freed by Verilator,
  // which then writes its bins from freed memory. Reading the handles keeps them.
  final begin
    if (sched_down == null || sched_up == null || sched_run == null) $error("cov_sched: covergroup lost");
  end

endmodule
