// ============================================================================
// sno_sched_run.sv : run state, watchdog and power-on run
// ============================================================================

module sno_sched_run #(
    parameter int unsigned NUM_CTRL   = 1,
    parameter int unsigned WATCHDOG_W = 32
) (
    input logic clk_i,
    input logic rst_n_i,

    // Run commands and settings
    input logic                  run_start_i,
    input logic [  NUM_CTRL-1:0] run_start_mask_i,
    input logic                  run_abort_i,
    input logic [  NUM_CTRL-1:0] run_abort_mask_i,
    input logic [  NUM_CTRL-1:0] period_start_i,
    input logic [WATCHDOG_W-1:0] watchdog_i,
    input logic                  por_run_i,
    input logic                  repair_ready_i,

    // Sideband
    input logic [NUM_CTRL-1:0] done_msg_i,
    input logic [NUM_CTRL-1:0] done_error_i,

    // Run state
    output logic [NUM_CTRL-1:0] running_o,
    output logic [NUM_CTRL-1:0] done_o,
    output logic [NUM_CTRL-1:0] error_o,
    output logic [NUM_CTRL-1:0] aborting_o,
    output logic [NUM_CTRL-1:0] start_now_o,
    output logic [NUM_CTRL-1:0] abort_now_o,
    output logic                abort_watchdog_o,
    output logic                por_owed_o,
    output logic                watchdog_event_o,
    output logic                run_done_event_o,
    output logic                run_error_event_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Declarations
  // ==========================================================================

  logic [NUM_CTRL-1:0] running_q, done_q, error_q;
  logic [NUM_CTRL-1:0][NUM_CTRL-1:0] group_q;
  logic [NUM_CTRL-1:0] aborting_q;

  logic [WATCHDOG_W-1:0] watchdog_count_q;
  logic watchdog_armed_q;
  logic strap_sampled_q;
  logic por_owed_q;

  logic [NUM_CTRL-1:0] start_now, abort_now;
  logic por_start;
  logic watchdog_expire;
  logic [NUM_CTRL-1:0] all_ctrl;
  logic [NUM_CTRL-1:0] running_next;

  assign all_ctrl = '1;

  // ==========================================================================
  // Run commands
  // ==========================================================================

  assign por_start = por_owed_q && repair_ready_i && !run_start_i;
  assign watchdog_expire = watchdog_armed_q && (running_q != '0) && (watchdog_i != '0)
                           && (watchdog_count_q >= watchdog_i);

  // The period timer starts only controllers that are idle and not named by
  // the RUN_START of this cycle, so its mask simply joins the others.
  always_comb begin
    start_now = '0;
    if (run_start_i) start_now = run_start_mask_i & ~running_q;
    else if (por_start) start_now = all_ctrl & ~running_q;
    start_now = start_now | period_start_i;

    abort_now = '0;
    if (watchdog_expire) abort_now = running_q & ~aborting_q & ~done_msg_i;
    else if (run_abort_i) abort_now = run_abort_mask_i & running_q & ~aborting_q & ~done_msg_i;

    running_next = (running_q & ~done_msg_i) | start_now;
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
      aborting_q        <= '0;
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
        if (done_msg_i[c] && running_q[c]) begin
          running_q[c]  <= 1'b0;
          done_q[c]     <= 1'b1;
          aborting_q[c] <= 1'b0;
          if (error_q[c] || done_error_i[c]) begin
            error_q[c]        <= 1'b1;
            run_error_event_o <= 1'b1;
          end
          // A member started again in this cycle has left the run
          if ((running_next & group_q[c] & ~start_now) == '0) run_done_event_o <= 1'b1;
        end

        // A controller leaves the group of its earlier run when it starts again
        if (start_now[c]) begin
          running_q[c] <= 1'b1;
          done_q[c]    <= 1'b0;
          error_q[c]   <= 1'b0;
          group_q[c]   <= start_now;
        end else begin
          group_q[c] <= group_q[c] & ~start_now;
        end

        if (abort_now[c]) begin
          aborting_q[c] <= 1'b1;
          if (watchdog_expire) error_q[c] <= 1'b1;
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
  // Outputs
  // ==========================================================================

  assign running_o        = running_q;
  assign done_o           = done_q;
  assign error_o          = error_q;
  assign aborting_o       = aborting_q;
  assign start_now_o      = start_now;
  assign abort_now_o      = abort_now;
  assign abort_watchdog_o = watchdog_expire;
  assign por_owed_o       = por_owed_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_period_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      period_start_i != '0 |-> ((period_start_i & running_q) == '0) && !por_start &&
                               !(run_start_i && ((period_start_i & run_start_mask_i) != '0)))
  else $error("period start meets a running or starting controller");
`endif

endmodule
