// ============================================================================
// cov_access.sv : access statuses per source and lock forcing
// ============================================================================

module cov_access
  import sno_pkg::*;
(
    input logic                          clk_i,
    input logic                          rst_n_i,
    input logic                          jtag_rsp_valid_o,
    input logic                          apb_rsp_valid_o,
    input sno_acc_rsp_t                  rsp_o,
    input logic         [MAX_CTRL-1:0]   lock_forced_o
);

  sno_src_e source;

  assign source = apb_rsp_valid_o ? SRC_APB : SRC_JTAG;

  // Values are passed to sample(), because a covergroup that reads module
  // signals itself sees one instance only under Verilator
  covergroup cg_access_status with function sample (sno_src_e src, sno_status_e status);
    cp_source: coverpoint src {
      bins jtag = {SRC_JTAG};
      bins apb = {SRC_APB};
    }
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins not_ready = {ST_NOT_READY};
      bins decode = {ST_DECODE};
      bins lock = {ST_LOCK};
      bins busy = {ST_BUSY};
      bins illegal = {ST_ILLEGAL};
      bins link = {ST_LINK};
    }
    x_source_status: cross cp_source, cp_status;
  endgroup

  covergroup cg_access_lock with function sample (logic forced);
    cp_forced: coverpoint forced {bins forced = {1'b1};}
  endgroup

  cg_access_status access_status = new();
  cg_access_lock   access_lock = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && (jtag_rsp_valid_o || apb_rsp_valid_o)) access_status.sample(source, rsp_o.status);
    if (rst_n_i && |lock_forced_o) access_lock.sample(1'b1);
  end

  // A covergroup whose sample() calls were optimized away is freed by Verilator,
  // which then writes its bins from freed memory. Reading the handles keeps them.
  final begin
    if (access_status == null || access_lock == null) $error("cov_access: covergroup lost");
  end

endmodule
