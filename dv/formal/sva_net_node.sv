// ============================================================================
// sva_net_node.sv : ring node execution checks
// ============================================================================

module sno_sva_net_node #(
    parameter sno_pkg::sno_cfg_t CFG       = sno_pkg::SNO_CFG_DEFAULT,
    parameter int unsigned       IDX       = 0,
    parameter type               flit_t    = sno_pkg::sno_flit_t,
    parameter type               reg_req_t = sno_pkg::sno_reg_req_t
) (
    input logic     clk_i,
    input logic     rst_n_i,
    input flit_t    ring_i,
    input logic     reg_req_valid_o,
    input reg_req_t reg_req_o
);

  import sno_pkg::*;

  localparam int unsigned NODES = int'(CFG.num_ctrl);

  // ==========================================================================
  // Packet observer
  // ==========================================================================

  // Header, payload, flit count and CRC of the packet now arriving. A request
  // is executed on its last flit, so reg_req_valid in the next cycle belongs
  // to the packet held here.
  sno_pkt_hdr_t             header_q;
  logic         [      3:0] payload_count_q;
  logic         [     11:0] offset_q;
  logic         [     15:0] data_low_q;
  logic         [     15:0] data_high_q;
  logic         [     15:0] crc_q;
  logic                     crc_good_q;
  logic                     ended_q;
  logic                     executed_valid_q;
  logic         [SEQ_W-1:0] executed_seq_q;
  logic         [LEN_W-1:0] expect_len;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      header_q         <= '0;
      payload_count_q  <= '0;
      offset_q         <= '0;
      data_low_q       <= '0;
      data_high_q      <= '0;
      crc_q            <= CRC_INIT;
      crc_good_q       <= 1'b0;
      ended_q          <= 1'b0;
      executed_valid_q <= 1'b0;
      executed_seq_q   <= '0;
    end else begin
      ended_q <= ring_i.valid && ring_i.eop;
      if (ring_i.valid && ring_i.sop) begin
        header_q        <= sno_pkt_hdr_t'(ring_i.data);
        payload_count_q <= '0;
        crc_q           <= crc16_flit(CRC_INIT, ring_i.data);
      end else if (ring_i.valid && !ring_i.eop) begin
        payload_count_q <= (payload_count_q == '1) ? payload_count_q : payload_count_q + 4'd1;
        crc_q           <= crc16_flit(crc_q, ring_i.data);
        case (payload_count_q)
          4'd0:    offset_q <= ring_i.data[11:0];
          4'd1:    data_low_q <= ring_i.data;
          4'd2:    data_high_q <= ring_i.data;
          default: ;
        endcase
      end
      if (ring_i.valid && ring_i.eop) crc_good_q <= ring_i.data == crc_q;

      if (reg_req_valid_o) begin
        executed_valid_q <= 1'b1;
        executed_seq_q   <= header_q.seq;
      end
    end
  end

  always_comb begin
    case (header_q.ptype)
      PKT_READ:  expect_len = LEN_READ;
      PKT_WRITE: expect_len = LEN_WRITE;
      default:   expect_len = '0;
    endcase
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  no_replay_executed_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    reg_req_valid_o |->
      !(header_q.reserved[HDR_RETRY_BIT] && executed_valid_q && header_q.seq == executed_seq_q));

  no_uncached_resend_executed_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    reg_req_valid_o && header_q.reserved[HDR_RETRY_BIT] |-> executed_valid_q);

  one_execution_per_packet_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) reg_req_valid_o |-> ended_q);

  executed_well_formed_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    reg_req_valid_o |->
      (header_q.ptype == PKT_READ || header_q.ptype == PKT_WRITE) &&
      (header_q.node == CTRL_W'(IDX) || int'(header_q.node) >= int'(NODES)) &&
      header_q.len == expect_len && payload_count_q == 4'(expect_len) &&
      header_q.reserved[1:0] == '0 && crc_good_q);

  executed_as_sent_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    reg_req_valid_o |->
      reg_req_o.offset == offset_q && reg_req_o.write == (header_q.ptype == PKT_WRITE) &&
      (header_q.ptype != PKT_WRITE || reg_req_o.wdata == {data_high_q, data_low_q}));

endmodule

bind sno_net_node sno_sva_net_node #(
    .CFG      (CFG),
    .IDX      (IDX),
    .flit_t   (flit_t),
    .reg_req_t(reg_req_t)
) u_sva_net_node (
    .clk_i          (clk_i),
    .rst_n_i        (rst_n_i),
    .ring_i         (ring_i),
    .reg_req_valid_o(reg_req_valid_o),
    .reg_req_o      (reg_req_o)
);
