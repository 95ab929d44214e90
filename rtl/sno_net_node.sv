// ============================================================================
// sno_net_node.sv : ring node with response cache
// ============================================================================

module sno_net_node #(
    parameter sno_pkg::sno_cfg_t CFG       = sno_pkg::SNO_CFG_DEFAULT,
    parameter int unsigned       IDX       = 0,
    parameter type               flit_t    = sno_pkg::sno_flit_t,
    parameter type               reg_req_t = sno_pkg::sno_reg_req_t,
    parameter type               reg_rsp_t = sno_pkg::sno_acc_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_n_i,
    input  flit_t                           ring_i,
    output flit_t                           ring_o,
    output logic                            reg_req_valid_o,
    output reg_req_t                        reg_req_o,
    input  logic                            reg_rsp_valid_i,
    input  reg_rsp_t                        reg_rsp_i,
    output logic     [sno_pkg::COUNT_W-1:0] drop_count_o,
    output logic     [sno_pkg::COUNT_W-1:0] stale_count_o,
    output logic     [sno_pkg::COUNT_W-1:0] replay_count_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NODES = int'(CFG.num_ctrl);
  localparam logic [CTRL_W-1:0] SELF = CTRL_W'(IDX);
  localparam int unsigned INDEX_W = 3;
  localparam logic [INDEX_W-1:0] RSP_LAST = INDEX_W'(LEN_RESP) + INDEX_W'(1);
  localparam int unsigned STATUS_W = $bits(sno_status_e);
  localparam int unsigned HALF_W = REG_DATA_W / 2;
  localparam int unsigned OFFSET_W = 12;
  localparam int unsigned WAIT_W = $clog2(REG_RSP_MAX + 1);

  typedef enum logic [1:0] {
    NODE_IDLE,
    NODE_EXEC,
    NODE_PEND,
    NODE_SEND
  } node_state_e;

  // ==========================================================================
  // State
  // ==========================================================================

  node_state_e                  state_q;
  logic        [   INDEX_W-1:0] tx_index_q;
  flit_t                        out_q;
  logic                         stale_run_q;

  logic                         cache_valid_q;
  logic        [     SEQ_W-1:0] cache_seq_q;
  logic        [  STATUS_W-1:0] cache_status_q;
  logic        [REG_DATA_W-1:0] cache_data_q;

  logic                         reg_req_valid_q;
  reg_req_t                     reg_req_q;
  logic        [     SEQ_W-1:0] exec_seq_q;
  logic        [    WAIT_W-1:0] exec_wait_q;

  logic        [   COUNT_W-1:0] drop_count_q;
  logic        [   COUNT_W-1:0] stale_count_q;
  logic        [   COUNT_W-1:0] replay_count_q;

  // ==========================================================================
  // Stale flits
  // ==========================================================================

  // A run of flits that began during our response stays stale after it, so a
  // packet cut by the response is counted once as stale and never as lone
  // flits.
  logic                         sending;
  logic                         stale_flit;
  logic                         parse_valid;

  assign sending     = state_q == NODE_SEND;
  assign stale_flit  = ring_i.valid && (sending || (stale_run_q && !ring_i.sop));
  assign parse_valid = ring_i.valid && !stale_flit;

  // ==========================================================================
  // Receive parser
  // ==========================================================================

  logic [           2:0] rx_ptype;
  logic [     SEQ_W-1:0] rx_seq;
  logic                  rx_retry;
  logic [  OFFSET_W-1:0] rx_offset;
  logic [REG_DATA_W-1:0] rx_data;
  logic                  rx_good;
  logic [           1:0] rx_drops;
  logic                  forward;

  // The claim has already checked the node field. A bad CRC is only a drop
  // here, because the master resends on its timeout.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    CTRL_W-1:0] rx_node;
  logic                  rx_bad_crc;
  /* verilator lint_on UNUSEDSIGNAL */

  sno_net_rx #(
      .CFG   (CFG),
      .NODE  (1'b1),
      .IDX   (IDX),
      .WORD_W(OFFSET_W)
  ) u_rx (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_i),
      .valid_i  (parse_valid),
      .sop_i    (ring_i.sop),
      .eop_i    (ring_i.eop),
      .data_i   (ring_i.data),
      .match_i  (1'b1),
      .ptype_o  (rx_ptype),
      .node_o   (rx_node),
      .seq_o    (rx_seq),
      .retry_o  (rx_retry),
      .word_o   (rx_offset),
      .data_o   (rx_data),
      .forward_o(forward),
      .good_o   (rx_good),
      .bad_crc_o(rx_bad_crc),
      .drops_o  (rx_drops)
  );

  logic busy;
  logic replay;
  logic refuse;
  logic execute;

  // A resend that finds no cache is refused, because its first send may have
  // executed before a reset of this node
  assign busy = state_q != NODE_IDLE;
  assign replay = rx_good && !busy && rx_retry && cache_valid_q && cache_seq_q == rx_seq;
  assign refuse = rx_good && !busy && rx_retry && !cache_valid_q;
  assign execute = rx_good && !busy && !replay && !refuse;

  // ==========================================================================
  // Register request
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      reg_req_valid_q <= 1'b0;
      reg_req_q       <= '0;
      exec_seq_q      <= '0;
      exec_wait_q     <= '0;
    end else begin
      reg_req_valid_q <= execute;
      if (execute) begin
        reg_req_q.offset <= rx_offset;
        reg_req_q.write  <= rx_ptype == PKT_WRITE;
        reg_req_q.wdata  <= rx_data;
        exec_seq_q       <= rx_seq;
        exec_wait_q      <= '0;
      end else if (state_q == NODE_EXEC && exec_wait_q != '1) begin
        exec_wait_q <= exec_wait_q + WAIT_W'(1);
      end
    end
  end

  // ==========================================================================
  // Response cache
  // ==========================================================================

  // The response registers always hold the last response sent. The valid bit
  // marks it as the answer of an executed request.
  logic rsp_done;

  assign rsp_done = state_q == NODE_EXEC && reg_rsp_valid_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cache_valid_q  <= 1'b0;
      cache_seq_q    <= '0;
      cache_status_q <= '0;
      cache_data_q   <= '0;
    end else if (rsp_done) begin
      cache_valid_q  <= 1'b1;
      cache_seq_q    <= exec_seq_q;
      cache_status_q <= reg_rsp_i.status;
      cache_data_q   <= reg_rsp_i.rdata;
    end else if (refuse) begin
      cache_seq_q    <= rx_seq;
      cache_status_q <= ST_NOT_READY;
      cache_data_q   <= '0;
    end
  end

  // ==========================================================================
  // Response transmit
  // ==========================================================================

  logic                       start;
  logic                       tx_active;
  logic         [INDEX_W-1:0] tx_index;
  logic                       tx_last;
  logic         [ FLIT_W-1:0] tx_data;
  logic         [ FLIT_W-1:0] tx_crc;
  sno_pkt_hdr_t               tx_header;

  // The header leaves in the idle input cycle, so no forwarded flit is lost
  assign start     = state_q == NODE_PEND && !ring_i.valid;
  assign tx_active = start || sending;
  assign tx_index  = start ? '0 : tx_index_q;
  assign tx_last   = sending && tx_index_q == RSP_LAST;

  always_comb begin
    tx_header          = '0;
    tx_header.ptype    = PKT_RESP;
    tx_header.node     = SELF;
    tx_header.seq      = cache_seq_q;
    tx_header.len      = LEN_RESP;
    tx_header.reserved = '0;
  end

  always_comb begin
    case (tx_index)
      3'd0:    tx_data = tx_header;
      3'd1:    tx_data = FLIT_W'(cache_status_q);
      3'd2:    tx_data = cache_data_q[HALF_W-1:0];
      3'd3:    tx_data = cache_data_q[REG_DATA_W-1:HALF_W];
      default: tx_data = tx_crc;
    endcase
  end

  sno_net_crc u_tx_crc (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .valid_i(tx_active && !tx_last),
      .first_i(start),
      .data_i (tx_data),
      .crc_o  (tx_crc)
  );

  // ==========================================================================
  // Control and output stage
  // ==========================================================================

  node_state_e state_d;

  always_comb begin
    state_d = state_q;
    case (state_q)
      NODE_IDLE: begin
        if (execute) state_d = NODE_EXEC;
        else if (replay || refuse) state_d = NODE_PEND;
      end
      NODE_EXEC: if (reg_rsp_valid_i) state_d = NODE_PEND;
      NODE_PEND: if (start) state_d = NODE_SEND;
      NODE_SEND: if (tx_last) state_d = NODE_IDLE;
      default:   state_d = NODE_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q     <= NODE_IDLE;
      tx_index_q  <= '0;
      out_q       <= '0;
      stale_run_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      stale_run_q <= stale_flit;

      if (tx_active) tx_index_q <= tx_index + INDEX_W'(1);
      else tx_index_q <= '0;

      out_q <= '0;
      if (tx_active) begin
        out_q.valid <= 1'b1;
        out_q.sop   <= start;
        out_q.eop   <= tx_last;
        out_q.data  <= tx_data;
      end else if (forward) begin
        out_q <= ring_i;
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      drop_count_q   <= '0;
      stale_count_q  <= '0;
      replay_count_q <= '0;
    end else begin
      if (rx_drops != '0) drop_count_q <= drop_count_q + COUNT_W'(rx_drops);
      if (stale_flit || (rx_good && busy)) stale_count_q <= stale_count_q + 1'b1;
      if (replay) replay_count_q <= replay_count_q + 1'b1;
    end
  end

  assign ring_o          = out_q;
  assign reg_req_valid_o = reg_req_valid_q;
  assign reg_req_o       = reg_req_q;
  assign drop_count_o    = drop_count_q;
  assign stale_count_o   = stale_count_q;
  assign replay_count_o  = replay_count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  initial begin
    assert (NODES >= 1 && NODES <= MAX_CTRL && IDX < NODES)
    else $fatal(1, "sno_net_node: IDX %0d outside num_ctrl %0d", IDX, NODES);
  end

  a_reg_rsp_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    state_q == NODE_EXEC |-> exec_wait_q < WAIT_W'(REG_RSP_MAX));

  a_reg_rsp_expected :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    reg_rsp_valid_i |-> state_q == NODE_EXEC);

  a_reg_req_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) reg_req_valid_o |=> !reg_req_valid_o);

  a_response_starts_on_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) ring_o.valid && ring_o.sop && $past(
      state_q
  ) == NODE_PEND |-> !$past(
      ring_i.valid
  ));

  a_response_length :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    start |=> sending [* 4] ##1 state_q == NODE_IDLE);

  a_cache_valid_after_execute :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) rsp_done |=> cache_valid_q);

`endif

endmodule
