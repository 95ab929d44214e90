// ============================================================================
// sno_sched_period.sv : period timer for in-field runs
// ============================================================================

module sno_sched_period #(
    parameter int unsigned NUM_CTRL = 1,
    parameter int unsigned PERIOD_W = sno_pkg::PERIOD_W,
    parameter int unsigned COUNT_W  = sno_pkg::COUNT_W
) (
    input logic clk_i,
    input logic rst_n_i,

    // Settings
    input logic [PERIOD_W-1:0] period_i,
    input logic                restart_i,
    input logic [NUM_CTRL-1:0] mask_i,

    // Start conditions
    input logic [NUM_CTRL-1:0] busy_i,
    input logic [NUM_CTRL-1:0] lock_apb_i,
    input logic                hold_i,

    // Decision
    output logic [NUM_CTRL-1:0] start_o,
    output logic [ COUNT_W-1:0] started_o,
    output logic [ COUNT_W-1:0] skipped_o,
    output logic                skip_event_o
);

  import sno_pkg::*;

  localparam int unsigned PRESCALE_W = clog2(PERIOD_UNIT);

  // ==========================================================================
  // Count
  // ==========================================================================

  logic [PRESCALE_W-1:0] prescale_q;
  logic [  PERIOD_W-1:0] remaining_q;
  logic                  expire_q;
  logic                  enabled;
  logic                  unit_end;
  logic                  last_unit;

  assign enabled   = period_i != '0;
  assign unit_end  = enabled && (&prescale_q);
  assign last_unit = unit_end && (remaining_q == PERIOD_W'(1));

  // The count runs down from PERIOD, so the end test is against a constant
  // and no adder sits beside the counter's own decrement.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      prescale_q  <= '0;
      remaining_q <= '0;
      expire_q    <= 1'b0;
    end else begin
      expire_q <= 1'b0;
      if (restart_i) begin
        prescale_q  <= '0;
        remaining_q <= period_i;
      end else if (enabled) begin
        prescale_q <= prescale_q + 1'b1;
        expire_q   <= last_unit;
        if (last_unit) remaining_q <= period_i;
        else if (unit_end) remaining_q <= remaining_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Start or skip
  // ==========================================================================

  logic go;
  logic skip;

  assign go = expire_q && (mask_i != '0) && ((mask_i & busy_i) == '0) &&
              ((mask_i & ~lock_apb_i) == '0) && !hold_i;
  assign skip = expire_q && !go;

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [COUNT_W-1:0] started_q;
  logic [COUNT_W-1:0] skipped_q;
  logic               skip_event_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      started_q    <= '0;
      skipped_q    <= '0;
      skip_event_q <= 1'b0;
    end else begin
      skip_event_q <= skip;
      if (go && (started_q != '1)) started_q <= started_q + 1'b1;
      if (skip && (skipped_q != '1)) skipped_q <= skipped_q + 1'b1;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign start_o      = go ? mask_i : '0;
  assign started_o    = started_q;
  assign skipped_o    = skipped_q;
  assign skip_event_o = skip_event_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic [COUNT_W:0] total;

  assign total = {1'b0, started_q} + {1'b0, skipped_q};

  a_start_only_when_allowed :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      (start_o != '0) |-> expire_q && (start_o == mask_i) && ((mask_i & busy_i) == '0) &&
                          ((mask_i & ~lock_apb_i) == '0) && !hold_i)
  else $error("period start without every condition");

  a_one_count_per_expiry :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      expire_q && (started_q != '1) && (skipped_q != '1) |=> total == $past(
      total
  ) + 1'b1)
  else $error("period expiry not counted exactly once");

  a_no_count_without_expiry :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !expire_q |=> $stable(
      started_q
  ) && $stable(
      skipped_q
  ))
  else $error("period counter moved without an expiry");

  a_skip_raises_event :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) skip |=> skip_event_q)
  else $error("skipped period without its event");

  a_stopped_never_expires :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !enabled || restart_i |=> !expire_q)
  else $error("period expiry while the timer is stopped or restarting");
`endif

endmodule
