// ============================================================================
// sno_collar_own.sv : collar ownership grant and functional drain
// ============================================================================

module sno_collar_own #(
    parameter int unsigned LOCAL   = 0,
    parameter int unsigned LATENCY = 1
) (
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  logic                         own_i,
    input  logic [sno_pkg::COLLAR_W-1:0] collar_i,
    input  logic                         fn_read_i,
    output logic                         own_here_o,
    output logic                         own_gnt_o,
    output logic                         drained_o,
    output logic                         blocked_o,
    output logic                         capture_o
);

  import sno_pkg::*;

  // Reads granted this many cycles ago or less still have data to come.
  localparam logic [LATENCY-1:0] DRAIN_MASK = LATENCY'((1 << (LATENCY - 1)) - 1);

  logic [LATENCY-1:0] fn_reads_q;
  logic               own_gnt_q;

  assign own_here_o = own_i && (collar_i == COLLAR_W'(LOCAL));
  assign drained_o  = (fn_reads_q & DRAIN_MASK) == '0;
  assign blocked_o  = own_here_o || own_gnt_q;
  assign capture_o  = own_here_o && own_gnt_q;
  assign own_gnt_o  = own_gnt_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      own_gnt_q  <= 1'b0;
      fn_reads_q <= '0;
    end else begin
      own_gnt_q  <= own_here_o && drained_o;
      fn_reads_q <= LATENCY'({fn_reads_q, fn_read_i});
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  grant_only_when_named :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) own_gnt_q |-> $past(own_here_o));

`endif

endmodule
