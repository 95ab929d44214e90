// ============================================================================
// sva_seq.sv : transparent spacing and origin order checks
// ============================================================================

module sno_sva_seq #(
    parameter type op_t = sno_pkg::sno_seq_op_t
) (
    input logic                      clk_i,
    input logic                      rst_n_i,
    input logic                      collar_start_i,
    input logic [sno_pkg::LAT_W-1:0] collar_latency,
    input op_t                       op_o
);

  import sno_pkg::*;

  localparam int unsigned SINCE_W = 3;

  // ==========================================================================
  // Observers
  // ==========================================================================

  logic               origin_read;
  logic               origin_write;
  logic [  LAT_W-1:0] latency_q;
  logic               origin_valid_q;
  logic [ ADDR_W-1:0] origin_addr_q;
  logic [SINCE_W-1:0] since_q;

  assign origin_read  = op_o.valid && !op_o.we && op_o.desc.origin;
  assign origin_write = op_o.valid && op_o.we && op_o.desc.origin;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      latency_q      <= '0;
      origin_valid_q <= 1'b0;
      origin_addr_q  <= '0;
      since_q        <= '1;
    end else if (collar_start_i) begin
      latency_q      <= collar_latency;
      origin_valid_q <= 1'b0;
      since_q        <= '1;
    end else if (origin_read) begin
      origin_valid_q <= 1'b1;
      origin_addr_q  <= op_o.addr;
      since_q        <= SINCE_W'(1);
    end else if (since_q != '1) begin
      since_q <= since_q + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  origin_write_spaced_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    origin_write |-> origin_valid_q && origin_addr_q == op_o.addr &&
                     since_q >= SINCE_W'(latency_q) + 1'b1);

  pair_never_origin_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !op_o.pair_desc.origin);

  origin_write_reached_c :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
    origin_write && op_o.pass == PASS_TEST && since_q == SINCE_W'(latency_q) + 1'b1);

  sweep_write_reached_c :
  cover property (@(posedge clk_i) disable iff (!rst_n_i)
    origin_write && op_o.pass == PASS_RESTORE);

endmodule

bind sno_seq sno_sva_seq #(
    .op_t(op_t)
) u_sva_seq (
    .clk_i         (clk_i),
    .rst_n_i       (rst_n_i),
    .collar_start_i(collar_start_i),
    .collar_latency(collar_latency),
    .op_o          (op_o)
);
