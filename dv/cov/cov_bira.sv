// ============================================================================
// cov_bira.sv : redundancy analysis outcomes
// ============================================================================

module cov_bira
  import sno_pkg::*;
(
    input logic        clk_i,
    input logic        rst_n_i,
    input logic        start_i,
    input sno_repair_t entry_i,
    input logic        fail_valid_i,
    input logic        done_o,
    input sno_bira_e   status_o,
    input sno_repair_t repair_o,
    input logic        new_alloc_o
);

  typedef enum logic [1:0] {
    OUTCOME_CLEAN,
    OUTCOME_NEW_SPARES,
    OUTCOME_UNREPAIRABLE,
    OUTCOME_OVERFLOWED
  } outcome_e;

  logic     reused_q;
  logic     failed_q;
  logic     spare_bad;
  outcome_e outcome;

  function automatic logic any_state(sno_repair_t entry, sno_spare_e state);
    for (int row = 0; row < int'(MAX_SPARE_ROWS); row++) if (entry.rows[row].state == state) return 1'b1;
    for (int col = 0; col < int'(MAX_SPARE_COLS); col++) if (entry.cols[col].state == state) return 1'b1;
    return 1'b0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reused_q <= 1'b0;
      failed_q <= 1'b0;
    end else if (start_i) begin
      reused_q <= any_state(entry_i, SPARE_USED);
      failed_q <= 1'b0;
    end else if (fail_valid_i) begin
      failed_q <= 1'b1;
    end
  end

  assign spare_bad = any_state(repair_o, SPARE_BAD);

  always_comb begin
    unique case (status_o)
      BIRA_UNREPAIRABLE: outcome = OUTCOME_UNREPAIRABLE;
      BIRA_OVERFLOWED:   outcome = OUTCOME_OVERFLOWED;
      default:           outcome = new_alloc_o ? OUTCOME_NEW_SPARES : OUTCOME_CLEAN;
    endcase
  end

  // Values are passed to sample(), because a covergroup that reads module
  // signals itself sees one instance only under Verilator
  covergroup cg_bira with function sample (outcome_e result, logic reused, logic marked, logic failed);
    cp_outcome: coverpoint result {
      bins clean = {OUTCOME_CLEAN};
      bins new_spares = {OUTCOME_NEW_SPARES};
      bins unrepairable = {OUTCOME_UNREPAIRABLE};
      bins overflowed = {OUTCOME_OVERFLOWED};
    }
    cp_start_entry: coverpoint reused {
      bins fresh = {1'b0};
      bins with_repairs = {1'b1};
    }
    cp_spare_bad: coverpoint marked {bins marked = {1'b1};}
    cp_failed: coverpoint failed {bins fails = {1'b1};}
    x_entry_outcome: cross cp_start_entry, cp_outcome;
  endgroup

  cg_bira bira = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && done_o) bira.sample(outcome, reused_q, spare_bad, failed_q);
  end

  // A covergroup whose sample() calls were optimized away is freed by Verilator,
  // which then writes its bins from freed memory. Reading the handles keeps them.
  final begin
    if (bira == null) $error("cov_bira: covergroup lost");
  end

endmodule
