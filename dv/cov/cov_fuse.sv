// ============================================================================
// cov_fuse.sv : fuse load, program and chain outcomes
// ============================================================================

module cov_fuse
  import sno_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_n_i,
    input sno_otp_req_t              otp_req_o,
    input logic                      program_i,
    input sno_err_e                  error_o,
    input logic                      busy_o,
    input logic        [COUNT_W-1:0] warn_count_o,
    input logic                      fuse_event_o,
    input logic                      chain_event_o
);

  typedef enum logic {
    RUN_LOAD,
    RUN_PROGRAM
  } run_e;

  logic               busy_q;
  logic               programming_q;
  logic [COUNT_W-1:0] warn_q;
  run_e               run;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      busy_q        <= 1'b0;
      programming_q <= 1'b0;
      warn_q        <= '0;
    end else begin
      busy_q <= busy_o;
      warn_q <= warn_count_o;
      if (program_i) programming_q <= 1'b1;
      else if (busy_q && !busy_o) programming_q <= 1'b0;
    end
  end

  assign run = programming_q ? RUN_PROGRAM : RUN_LOAD;

  // Values are passed to sample(), because a covergroup that reads module
  // signals itself sees one instance only under Verilator
  covergroup cg_fuse_run with function sample (run_e kind, sno_err_e error);
    cp_run: coverpoint kind {
      bins load = {RUN_LOAD};
      bins programming = {RUN_PROGRAM};
    }
    cp_error: coverpoint error {
      bins none = {ERR_NONE};
      bins fuse = {ERR_FUSE};
      bins program_verify = {ERR_PROGRAM_VERIFY};
      bins otp_full = {ERR_OTP_FULL};
      bins chain = {ERR_CHAIN};
    }
  endgroup

  covergroup cg_fuse_event with function sample (logic bad_copy, logic damaged, logic chain_error, logic otp_write);
    cp_bad_copy: coverpoint bad_copy {bins seen = {1'b1};}
    cp_damaged: coverpoint damaged {bins seen = {1'b1};}
    cp_chain_error: coverpoint chain_error {bins seen = {1'b1};}
    cp_otp_write: coverpoint otp_write {bins seen = {1'b1};}
  endgroup

  cg_fuse_run   fuse_run = new();
  cg_fuse_event fuse_event = new();

  // Runs are sampled as they end
  always_ff @(posedge clk_i) begin
    if (rst_n_i && busy_q && !busy_o) fuse_run.sample(run, error_o);
    if (rst_n_i) begin
      fuse_event.sample(warn_count_o != warn_q, fuse_event_o, chain_event_o, otp_req_o.req && otp_req_o.prog);
    end
  end

  // A covergroup whose sample() calls were optimized away is freed by Verilator,
  // which then writes its bins from freed memory. Reading the handles keeps them.
  final begin
    if (fuse_run == null || fuse_event == null) $error("cov_fuse: covergroup lost");
  end

endmodule
