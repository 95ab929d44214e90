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

  covergroup cg_tap_capture @(posedge tck_i iff (rst_n_i && capture_i));
    cp_status: coverpoint capture_word_o.status {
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
    cp_overrun: coverpoint capture_word_o.overrun {bins reported = {1'b1};}
  endgroup

  cg_tap_capture tap_capture = new();

endmodule
