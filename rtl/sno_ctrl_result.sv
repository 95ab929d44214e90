// ============================================================================
// sno_ctrl_result.sv : collar result and repair read-back
// ============================================================================

module sno_ctrl_result
  import sno_pkg::*;
#(
    parameter type result_t = sno_result_t
) (
    input  logic                      clk_i,
    input  logic                      rst_n_i,
    // Session
    input  logic                      transparent_i,
    input  logic                      diagnostic_i,
    // Repair writes and read-back
    input  logic                      grant_i,
    input  logic                      grant_check_i,
    input  logic        [CHAIN_W-1:0] granted_i,
    input  logic                      repair_we_i,
    input  logic        [CHAIN_W-1:0] repair_i,
    input  logic        [CHAIN_W-1:0] repair_back_i,
    output logic                      written_o,
    output logic                      check_o,
    // Collar outcome
    input  logic                      pass_end_i,
    input  logic                      fail_seen_i,
    input  logic                      stopping_i,
    input  sno_err_e                  stop_reason_i,
    input  sno_err_e                  deny_reason_i,
    input  logic                      pair_na_i,
    input  logic                      interact_na_i,
    input  sno_repair_t               entry_i,
    input  sno_repair_t               work_i,
    input  sno_bira_e                 bira_status_i,
    input  sno_repair_t               bira_repair_i,
    input  logic                      bira_new_alloc_i,
    // Result capture
    input  logic                      deny_i,
    input  logic                      unowned_i,
    input  logic                      drained_i,
    input  logic                      analyzed_i,
    input  logic                      send_i,
    output result_t                   result_o,
    output result_t                   final_result_o
);

  // ==========================================================================
  // Repair read-back
  // ==========================================================================

  logic               check_q;
  logic [CHAIN_W-1:0] check_entry_q;
  logic               written_q;
  logic               held_q;
  logic               readback_q;
  logic               any_fail_q;
  logic               check_equal;
  logic               grant_equal;
  logic               held_now;
  logic               readback_now;

  // The collar shows its update stage on the test bus from own_gnt on and in
  // the cycle after a write, while it is still owned.
  assign check_equal  = repair_back_i == check_entry_q;
  assign grant_equal  = repair_back_i == granted_i;
  assign held_now     = check_q ? check_equal : held_q;
  assign readback_now = check_q || readback_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      check_q       <= 1'b0;
      check_entry_q <= '0;
      written_q     <= 1'b0;
      held_q        <= 1'b0;
      readback_q    <= 1'b0;
      any_fail_q    <= 1'b0;
    end else begin
      check_q <= repair_we_i;
      if (repair_we_i) check_entry_q <= repair_i;

      if (grant_i) begin
        written_q  <= 1'b0;
        held_q     <= 1'b0;
        readback_q <= 1'b0;
        any_fail_q <= 1'b0;
      end else begin
        if (repair_we_i) written_q <= 1'b1;
        if (check_q) begin
          held_q     <= check_equal;
          readback_q <= 1'b1;
        end
        if (grant_check_i) begin
          held_q     <= grant_equal;
          readback_q <= 1'b1;
        end
        if (pass_end_i) any_fail_q <= any_fail_q || fail_seen_i;
      end
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  sno_verdict_e drained_verdict;
  sno_bira_e    final_bira;
  result_t      result_q;

  assign drained_verdict = stopping_i ? VERDICT_ABORTED :
                           ((fail_seen_i || any_fail_q) ? VERDICT_FAIL : VERDICT_PASS);

  // An allocation still pending after the last verify pass cannot be proved
  assign final_bira = bira_new_alloc_i ? BIRA_UNREPAIRABLE : bira_status_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      result_q <= '0;
    end else begin
      if (deny_i) begin
        result_q             <= '0;
        result_q.verdict     <= VERDICT_DENIED;
        result_q.error       <= deny_reason_i;
        result_q.diagnostic  <= diagnostic_i;
        result_q.transparent <= transparent_i;
        result_q.repair      <= entry_i;
      end

      // Grant overtaken by an abort, answered without the collar
      if (unowned_i) begin
        result_q             <= '0;
        result_q.verdict     <= VERDICT_ABORTED;
        result_q.error       <= stop_reason_i;
        result_q.diagnostic  <= diagnostic_i;
        result_q.transparent <= transparent_i;
        result_q.repair      <= entry_i;
      end

      if (drained_i) begin
        result_q             <= '0;
        result_q.verdict     <= drained_verdict;
        result_q.error       <= stopping_i ? stop_reason_i : ERR_NONE;
        result_q.pair_na     <= pair_na_i;
        result_q.interact_na <= interact_na_i;
        result_q.diagnostic  <= diagnostic_i;
        result_q.transparent <= transparent_i;
        result_q.repair      <= entry_i;
      end

      if (analyzed_i) begin
        result_q             <= '0;
        result_q.verdict     <= any_fail_q ? VERDICT_FAIL : VERDICT_PASS;
        result_q.pair_na     <= pair_na_i;
        result_q.interact_na <= interact_na_i;
        result_q.diagnostic  <= diagnostic_i;
        result_q.transparent <= transparent_i;
        result_q.bira        <= final_bira;
        result_q.repair      <= work_i;
        if (bira_status_i == BIRA_REPAIRABLE && !bira_new_alloc_i) begin
          result_q.repair <= bira_repair_i;
        end
        result_q.repair.status <= final_bira;
      end

      if (send_i) begin
        result_q.held     <= held_now;
        result_q.readback <= readback_now;
      end
    end
  end

  always_comb begin
    final_result_o          = result_q;
    final_result_o.held     = held_now;
    final_result_o.readback = readback_now;
  end

  assign result_o  = result_q;
  assign written_o = written_q;
  assign check_o   = check_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // One capture per cycle
  assert property (@(posedge clk_i) disable iff (!rst_n_i) $onehot0(
      {deny_i, unowned_i, drained_i, analyzed_i, send_i}
  ))
  else $error("sno_ctrl_result: two result captures in one cycle");

  // Held is a measurement
  assert property (@(posedge clk_i) disable iff (!rst_n_i) held_q |-> readback_q)
  else $error("sno_ctrl_result: held set without a read-back");

  // Read-back at grant only without a repair write
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   grant_check_i |-> transparent_i && !repair_we_i && !check_q && !written_q)
  else $error("sno_ctrl_result: read-back at grant in a collar that was written");

  // A transparent collar has no BIRA outcome
  assert property (@(posedge clk_i) disable iff (!rst_n_i) analyzed_i |-> !transparent_i)
  else $error("sno_ctrl_result: BIRA outcome in a transparent session");
`endif

endmodule
