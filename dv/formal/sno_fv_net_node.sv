// ============================================================================
// sno_fv_net_node.sv : ring node execution proof
// ============================================================================

module sno_fv_net_node (
    input logic                        clk_i,
    input logic                        rst_n_i,
    input sno_pkg::sno_flit_t          ring_i,
    input logic                  [2:0] payload_i,
    input logic                        reg_rsp_valid_i,
    input sno_pkg::sno_acc_rsp_t       reg_rsp_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  localparam int unsigned NUM_CTRL = 2;
  localparam int unsigned IDX = 0;
  localparam int unsigned WAIT_W = 6;

  function automatic sno_cfg_t small_cfg();
    sno_cfg_t cfg;
    cfg                  = '0;
    cfg.num_ctrl         = 4'(NUM_CTRL);
    cfg.collars_per_ctrl = 5'd1;
    cfg.spare_rows       = 3'd2;
    cfg.spare_cols       = 2'd1;
    cfg.fail_list        = 5'd4;
    for (int i = 0; i < NUM_CTRL; i++) begin
      cfg.collar[i] = collar_entry(PORT_SP, 64, 8, 1, 4, perm_identity(), 1'b0, 1);
    end
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = small_cfg();

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  sno_flit_t                  ring_out;
  logic                       reg_req_valid;
  sno_reg_req_t               reg_req;
  logic         [COUNT_W-1:0] drop_count;
  logic         [COUNT_W-1:0] stale_count;
  logic         [COUNT_W-1:0] replay_count;

  sno_net_node #(
      .CFG(CFG),
      .IDX(IDX)
  ) u_node (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .ring_i         (ring_i),
      .ring_o         (ring_out),
      .reg_req_valid_o(reg_req_valid),
      .reg_req_o      (reg_req),
      .reg_rsp_valid_i(reg_rsp_valid_i),
      .reg_rsp_i      (reg_rsp_i),
      .drop_count_o   (drop_count),
      .stale_count_o  (stale_count),
      .replay_count_o (replay_count)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Flits arrive in whole packets: a header with sop, payload_i payload flits
  // chosen at the header, and a CRC flit with eop, in consecutive cycles.
  // Header fields, payload and CRC are free, so packets can still be
  // malformed or corrupted. The registers answer every request once, within
  // REG_RSP_MAX cycles.
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  logic              in_packet_q;
  logic [       3:0] flits_left_q;
  logic              reg_open_q;
  logic [WAIT_W-1:0] reg_wait_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      in_packet_q  <= 1'b0;
      flits_left_q <= '0;
      reg_open_q   <= 1'b0;
      reg_wait_q   <= '0;
    end else begin
      if (!in_packet_q && ring_i.valid) begin
        in_packet_q  <= 1'b1;
        flits_left_q <= 4'(payload_i) + 4'd1;
      end else if (in_packet_q) begin
        in_packet_q  <= flits_left_q != 4'd1;
        flits_left_q <= flits_left_q - 4'd1;
      end

      if (reg_rsp_valid_i) begin
        reg_open_q <= 1'b0;
      end else if (reg_req_valid) begin
        reg_open_q <= 1'b1;
        reg_wait_q <= WAIT_W'(1);
      end else if (reg_open_q) begin
        reg_wait_q <= reg_wait_q + 1'b1;
      end
    end
  end

  always_comb begin
    if (!started) assume (!rst_n_i);
    if (!in_packet_q) assume (!ring_i.valid || (ring_i.sop && !ring_i.eop));
    if (in_packet_q) assume (ring_i.valid && !ring_i.sop && ring_i.eop == (flits_left_q == 4'd1));
    assume (!reg_rsp_valid_i || reg_open_q || reg_req_valid);
    if (reg_open_q && reg_wait_q == WAIT_W'(REG_RSP_MAX - 1)) assume (reg_rsp_valid_i);
  end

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
  logic                     past_valid_q;
  sno_pkt_hdr_t             in_header;
  logic         [LEN_W-1:0] expect_len;

  assign in_header = sno_pkt_hdr_t'(ring_i.data);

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
      past_valid_q     <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      ended_q      <= ring_i.valid && ring_i.eop;
      if (ring_i.valid && ring_i.sop) begin
        header_q        <= in_header;
        payload_count_q <= '0;
        crc_q           <= crc16_flit(CRC_INIT, ring_i.data);
      end else if (ring_i.valid && !ring_i.eop) begin
        payload_count_q <= payload_count_q + 4'd1;
        crc_q           <= crc16_flit(crc_q, ring_i.data);
        case (payload_count_q)
          4'd0:    offset_q <= ring_i.data[11:0];
          4'd1:    data_low_q <= ring_i.data;
          4'd2:    data_high_q <= ring_i.data;
          default: ;
        endcase
      end
      if (ring_i.valid && ring_i.eop) crc_good_q <= ring_i.data == crc_q;

      if (reg_req_valid) begin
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

  // Nothing duplicated
  no_replay_executed :
  assert property (@(posedge clk_i) !rst_n_i || !reg_req_valid ||
    !(header_q.reserved[HDR_RETRY_BIT] && executed_valid_q && header_q.seq == executed_seq_q));

  no_uncached_resend_executed :
  assert property (@(posedge clk_i) !rst_n_i || !reg_req_valid ||
    !header_q.reserved[HDR_RETRY_BIT] || executed_valid_q);

  one_execution_per_packet :
  assert property (@(posedge clk_i) !rst_n_i || !reg_req_valid || (past_valid_q && ended_q));

  // Never a malformed packet
  executed_well_formed :
  assert property (@(posedge clk_i) !rst_n_i || !reg_req_valid ||
    ((header_q.ptype == PKT_READ || header_q.ptype == PKT_WRITE) &&
     (header_q.node == CTRL_W'(IDX) || int'(header_q.node) >= NUM_CTRL) &&
     header_q.len == expect_len && payload_count_q == 4'(expect_len) &&
     header_q.reserved[1:0] == '0 && crc_good_q));

  executed_as_sent :
  assert property (@(posedge clk_i) !rst_n_i || !reg_req_valid ||
    (reg_req.offset == offset_q && reg_req.write == (header_q.ptype == PKT_WRITE) &&
     (header_q.ptype != PKT_WRITE || reg_req.wdata == {data_high_q, data_low_q})));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n_i) begin
      cover_first_send : cover (reg_req_valid && !header_q.reserved[HDR_RETRY_BIT]);
      cover_resend_new_seq : cover (reg_req_valid && header_q.reserved[HDR_RETRY_BIT]);
      cover_replay :
      cover (ended_q && crc_good_q && header_q.reserved[HDR_RETRY_BIT] &&
                            executed_valid_q && header_q.seq == executed_seq_q &&
                            header_q.ptype == PKT_WRITE && header_q.node == CTRL_W'(IDX) &&
                            replay_count != '0);
    end
  end

endmodule
