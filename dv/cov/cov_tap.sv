// ============================================================================
// cov_tap.sv : ACCESS register capture statuses and overrun
// ============================================================================

module cov_tap
  import sno_pkg::*;
(
    input logic            tck_i,
    input logic            rst_n_i,
    input logic            capture_i,
    input sno_access_out_t capture_word_o
);

  // Values are passed to sample(), because a covergroup that reads module
  // signals itself sees one instance only under Verilator
  covergroup cg_tap_capture with function sample (sno_status_e status, logic overrun);
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins pending = {ST_PENDING};
      bins not_ready = {ST_NOT_READY};
      bins decode = {ST_DECODE};
      bins lock = {ST_LOCK};
      bins busy = {ST_BUSY};
      bins illegal = {ST_ILLEGAL};
      bins link = {ST_LINK};
      bins idle = {ST_IDLE};
    }
    cp_overrun: coverpoint overrun {bins reported = {1'b1};}
  endgroup

  cg_tap_capture tap_capture = new();

  always_ff @(posedge tck_i) begin
    if (rst_n_i && capture_i) tap_capture.sample(capture_word_o.status, capture_word_o.overrun);
  end

  // A covergroup whose sample() calls were optimized away is freed by Verilator,
  // which then writes its bins from freed memory. Reading the handles keeps them.
  final begin
    if (tap_capture == null) $error("cov_tap: covergroup lost");
  end

endmodule
