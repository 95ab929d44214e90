// ============================================================================
// cov_transp.sv : transparent passes, results and the period timer
// ============================================================================

// ============================================================================
// Sequencer: collars, pairs and aborts
// ============================================================================

module cov_transp_seq
  import sno_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_n_i,
    input logic                 transparent_i,
    input logic                 collar_start_i,
    input sno_port_type_e       port_type_i,
    input logic     [LAT_W-1:0] latency_i,
    input logic                 abort_i,
    input sno_seq_op_t          op_o
);

  typedef enum logic [2:0] {
    ABORT_BEFORE_FIRST,
    ABORT_PREDICT,
    ABORT_TEST,
    ABORT_BETWEEN_PAIRS,
    ABORT_AFTER_LAST
  } abort_pass_e;

  logic        pass_op;
  logic        issued_q;
  sno_pass_e   pass_q;
  logic        pass_end_q;
  logic        final_q;
  logic        aborted_q;
  logic        issued;
  sno_pass_e   last_pass;
  logic        last_pass_end;
  logic        last_final;
  abort_pass_e abort_pass;

  // Pass history of the collar
  assign pass_op = op_o.valid && (op_o.pass == PASS_PREDICT || op_o.pass == PASS_TEST);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      issued_q   <= 1'b0;
      pass_q     <= PASS_NORMAL;
      pass_end_q <= 1'b0;
      final_q    <= 1'b0;
      aborted_q  <= 1'b0;
    end else if (collar_start_i) begin
      issued_q   <= 1'b0;
      pass_q     <= PASS_NORMAL;
      pass_end_q <= 1'b0;
      final_q    <= 1'b0;
      aborted_q  <= 1'b0;
    end else begin
      if (pass_op) begin
        issued_q   <= 1'b1;
        pass_q     <= op_o.pass;
        pass_end_q <= op_o.pass_last;
        final_q    <= op_o.last;
      end
      if (abort_i) aborted_q <= 1'b1;
    end
  end

  // The operation on op_o left issue a cycle before the abort arrived, so it
  // is counted as issued ahead of it.
  assign issued        = issued_q || pass_op;
  assign last_pass     = pass_op ? op_o.pass : pass_q;
  assign last_pass_end = pass_op ? op_o.pass_last : pass_end_q;
  assign last_final    = pass_op ? op_o.last : final_q;

  // Placed by what was issued, not by restore_o, so a missing sweep still
  // shows as a test pass abort. An abort after the last operation of the
  // collar has no bin, because it would otherwise count as one between pairs.
  always_comb begin
    if (!issued) abort_pass = ABORT_BEFORE_FIRST;
    else if (last_pass == PASS_PREDICT) abort_pass = ABORT_PREDICT;
    else if (!last_pass_end) abort_pass = ABORT_TEST;
    else if (last_final) abort_pass = ABORT_AFTER_LAST;
    else abort_pass = ABORT_BETWEEN_PAIRS;
  end

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  // Values go in through sample(). Under Verilator a covergroup that reads
  // module signals directly sees only one instance of the module.
  covergroup cg_transp_collar with function sample (sno_port_type_e port, logic [LAT_W-1:0] latency);
    cp_port_type: coverpoint port {
      bins single_port = {PORT_SP};
      bins two_port = {PORT_2P};
      bins dual_port = {PORT_DP};
    }
    cp_latency: coverpoint latency {
      bins rl1 = {2'd1};
      bins rl2 = {2'd2};
      bins rl3 = {2'd3};
    }
  endgroup

  covergroup cg_transp_pair with function sample (sno_bg_e background);
    cp_flip_mask: coverpoint background {
      bins solid = {BG_SOLID};
      bins intra_word = {BG_INTRA};
    }
  endgroup

  covergroup cg_transp_abort with function sample (abort_pass_e where);
    cp_pass: coverpoint where {
      bins before_first_pass = {ABORT_BEFORE_FIRST};
      bins prediction = {ABORT_PREDICT};
      bins test_with_sweep = {ABORT_TEST};
      bins between_pairs = {ABORT_BETWEEN_PAIRS};
    }
  endgroup

  cg_transp_collar transp_collar = new();
  cg_transp_pair   transp_pair = new();
  cg_transp_abort  transp_abort = new();

  // Only the first abort of a collar counts, because a sweep can take a second
  always_ff @(posedge clk_i) begin
    if (rst_n_i && transparent_i && collar_start_i) transp_collar.sample(port_type_i, latency_i);
    if (rst_n_i && op_o.valid && op_o.pass == PASS_PREDICT && op_o.pass_first) begin
      transp_pair.sample(op_o.desc.bg);
    end
    if (rst_n_i && transparent_i && abort_i && !aborted_q) transp_abort.sample(abort_pass);
  end

  // A covergroup left with no sample() call after optimization is freed, and
  // its bins are then written from freed memory. Reading each handle keeps it.
  final begin
    if (transp_collar == null || transp_pair == null || transp_abort == null) begin
      $error("cov_transp_seq: covergroup lost");
    end
  end

endmodule

// ============================================================================
// Controller: results and refused sessions
// ============================================================================

module cov_transp_run
  import sno_pkg::*;
(
    input logic         clk_i,
    input logic         rst_n_i,
    input logic         transparent_i,
    input sno_refusal_e refusal_o,
    input sno_sb_up_t   sb_up_o,
    input logic         sb_up_ready_i
);

  logic up_fire;
  logic result_up;
  logic refused_up;

  assign up_fire    = sb_up_o.valid && sb_up_ready_i;
  assign result_up  = up_fire && sb_up_o.kind == SB_RESULT && sb_up_o.result.transparent;
  assign refused_up = up_fire && sb_up_o.kind == SB_DONE &&
                      ((sb_up_o.result.error == ERR_ILLEGAL_PROGRAM && transparent_i) ||
                       sb_up_o.result.error == ERR_NOT_TRANSPARENT);

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  covergroup cg_transp_result with function sample (sno_verdict_e verdict, logic pair_na);
    cp_verdict: coverpoint verdict {
      bins pass = {VERDICT_PASS};
      bins signature_fail = {VERDICT_FAIL};
      bins aborted = {VERDICT_ABORTED};
    }
    cp_pair_na: coverpoint pair_na {bins skipped = {1'b1};}
  endgroup

  // A session refused as not transparent has no refusal code
  covergroup cg_transp_refusal with function sample (sno_refusal_e cause, logic not_transparent);
    cp_cause: coverpoint cause {
      bins algorithm = {REFUSE_ALGORITHM};
      bins background = {REFUSE_BACKGROUND};
      bins diagnosis = {REFUSE_DIAGNOSIS};
    }
    cp_not_transparent: coverpoint not_transparent {bins infield = {1'b1};}
  endgroup

  cg_transp_result  transp_result = new();
  cg_transp_refusal transp_refusal = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && result_up) transp_result.sample(sb_up_o.result.verdict, sb_up_o.result.pair_na);
    if (rst_n_i && refused_up) begin
      transp_refusal.sample(refusal_o, sb_up_o.result.error == ERR_NOT_TRANSPARENT);
    end
  end

  final begin
    if (transp_result == null || transp_refusal == null) $error("cov_transp_run: covergroup lost");
  end

endmodule

// ============================================================================
// Period timer
// ============================================================================

module cov_transp_period
  import sno_pkg::*;
(
    input logic clk_i,
    input logic rst_n_i,
    input logic start_i,
    input logic skip_event_o,
    input logic mask_empty_i,
    input logic mask_busy_i,
    input logic unlocked_i,
    input logic hold_i
);

  typedef enum logic [1:0] {
    SKIP_EMPTY_MASK,
    SKIP_RUNNING,
    SKIP_UNLOCKED,
    SKIP_HELD
  } skip_cause_e;

  skip_cause_e cause;
  skip_cause_e cause_q;

  // First condition of the start that fails
  always_comb begin
    if (mask_empty_i) cause = SKIP_EMPTY_MASK;
    else if (mask_busy_i) cause = SKIP_RUNNING;
    else if (unlocked_i) cause = SKIP_UNLOCKED;
    else cause = SKIP_HELD;
  end

  // The skip event trails the expiry by one cycle
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) cause_q <= SKIP_EMPTY_MASK;
    else cause_q <= cause;
  end

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  covergroup cg_period with function sample (logic started, logic skipped);
    cp_started: coverpoint started {bins started = {1'b1};}
    cp_skipped: coverpoint skipped {bins skipped = {1'b1};}
  endgroup

  covergroup cg_period_skip with function sample (skip_cause_e skip_cause);
    cp_cause: coverpoint skip_cause {
      bins empty_mask = {SKIP_EMPTY_MASK};
      bins running = {SKIP_RUNNING};
      bins unlocked = {SKIP_UNLOCKED};
      bins held = {SKIP_HELD};
    }
  endgroup

  cg_period      period = new();
  cg_period_skip period_skip = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && (start_i || skip_event_o)) period.sample(start_i, skip_event_o);
    if (rst_n_i && skip_event_o) period_skip.sample(cause_q);
  end

  final begin
    if (period == null || period_skip == null) $error("cov_transp_period: covergroup lost");
  end

endmodule
