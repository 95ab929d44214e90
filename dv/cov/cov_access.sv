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

  covergroup cg_access_status @(posedge clk_i iff (rst_n_i && (jtag_rsp_valid_o || apb_rsp_valid_o)));
    cp_source: coverpoint source {
      bins jtag = {SRC_JTAG};
      bins apb = {SRC_APB};
    }
    cp_status: coverpoint rsp_o.status {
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

  covergroup cg_access_lock @(posedge clk_i iff (rst_n_i && |lock_forced_o));
    cp_forced: coverpoint 1'b1 {bins forced = {1'b1};}
  endgroup

  cg_access_status access_status = new();
  cg_access_lock   access_lock = new();

endmodule
