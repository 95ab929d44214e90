// ============================================================================
// sno_collar_rdata.sv : collar read data register at S4+RL
// ============================================================================

module sno_collar_rdata #(
    parameter int unsigned                       LATENCY   = 1,
    parameter logic        [sno_pkg::DATA_W-1:0] READ_MASK = '1
) (
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic                       read_i,
    input  logic [sno_pkg::DATA_W-1:0] data_i,
    output logic                       back_o,
    output logic                       pending_o,
    output logic                       rvalid_o,
    output logic [sno_pkg::DATA_W-1:0] rdata_o
);

  import sno_pkg::*;

  logic [LATENCY-1:0] read_pipe_q;
  logic               rvalid_q;
  logic [ DATA_W-1:0] rdata_q;

  assign back_o    = read_pipe_q[LATENCY-1];
  assign pending_o = read_i || (read_pipe_q != '0) || rvalid_q;
  assign rvalid_o  = rvalid_q;
  assign rdata_o   = rdata_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      read_pipe_q <= '0;
      rvalid_q    <= 1'b0;
      rdata_q     <= '0;
    end else begin
      read_pipe_q <= LATENCY'({read_pipe_q, read_i});
      rvalid_q    <= back_o;
      rdata_q     <= back_o ? (data_i & READ_MASK) : '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  valid_after_latency :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) rvalid_q == $past(
      read_pipe_q[LATENCY-1]
  ));

  data_only_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    (rvalid_q || rdata_q == '0) && (rdata_q & ~READ_MASK) == '0);
`endif

endmodule
