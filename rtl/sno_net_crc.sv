// ============================================================================
// sno_net_crc.sv : running CRC-16 over packet flits
// ============================================================================

module sno_net_crc (
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic                       valid_i,
    input  logic                       first_i,
    input  logic [sno_pkg::FLIT_W-1:0] data_i,
    output logic [sno_pkg::FLIT_W-1:0] crc_o
);

  logic [sno_pkg::FLIT_W-1:0] crc_q;
  logic [sno_pkg::FLIT_W-1:0] crc_base;

  // The first flit of a packet restarts from the initial value
  assign crc_base = first_i ? sno_pkg::CRC_INIT : crc_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      crc_q <= sno_pkg::CRC_INIT;
    end else if (valid_i) begin
      crc_q <= sno_pkg::crc16_flit(crc_base, data_i);
    end
  end

  assign crc_o = crc_q;

endmodule
