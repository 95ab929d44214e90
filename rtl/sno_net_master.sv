// ============================================================================
// sno_net_master.sv : ring master with sequence numbers and retries
// ============================================================================

module sno_net_master #(
    parameter sno_pkg::sno_cfg_t CFG       = sno_pkg::SNO_CFG_DEFAULT,
    parameter type               flit_t    = sno_pkg::sno_flit_t,
    parameter type               net_req_t = sno_pkg::sno_net_req_t,
    parameter type               net_rsp_t = sno_pkg::sno_acc_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_n_i,
    input  logic                            req_valid_i,
    input  net_req_t                        req_i,
    output logic                            req_ready_o,
    output logic                            rsp_valid_o,
    output net_rsp_t                        rsp_o,
    output flit_t                           ring_o,
    input  flit_t                           ring_i,
    output logic     [sno_pkg::COUNT_W-1:0] retry_count_o,
    output logic     [sno_pkg::COUNT_W-1:0] link_count_o,
    output logic     [sno_pkg::COUNT_W-1:0] drop_count_o,
    output logic                            link_error_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Parameters and types
  // ==========================================================================

  localparam int unsigned NODES = int'(CFG.num_ctrl);
  localparam int unsigned TIMER_W = $clog2(RING_TIMEOUT + 1);
  localparam int unsigned ATTEMPT_W = $clog2(RING_RETRY_LIMIT + 1);
  localparam int unsigned INDEX_W = 3;
  localparam logic [TIMER_W-1:0] TIMER_LAST = TIMER_W'(RING_TIMEOUT - 1);
  localparam int unsigned STATUS_W = $bits(sno_status_e);
  localparam int unsigned HALF_W = REG_DATA_W / 2;
  localparam int unsigned RUN_W = $clog2(RING_DOWN_LIMIT + 1);
  localparam logic [RUN_W-1:0] RUN_LAST = RUN_W'(RING_DOWN_LIMIT - 1);

  typedef enum logic [1:0] {
    MASTER_IDLE,
    MASTER_SEND,
    MASTER_WAIT,
    MASTER_DOWN
  } master_state_e;

  // ==========================================================================
  // State
  // ==========================================================================

  master_state_e                            state_q;
  logic                                     ready_q;
  net_req_t                                 out_req_q;
  logic          [    SEQ_W-1:0]            out_seq_q;
  logic          [ATTEMPT_W-1:0]            resends_q;
  logic          [  TIMER_W-1:0]            timer_q;
  logic          [  INDEX_W-1:0]            tx_index_q;
  flit_t                                    tx_q;
  logic          [    NODES-1:0][SEQ_W-1:0] seq_table_q;
  logic          [    NODES-1:0][RUN_W-1:0] link_run_q;
  logic          [    NODES-1:0]            node_down_q;
  logic                                     rsp_valid_q;
  net_rsp_t                                 rsp_q;
  logic                                     link_error_q;
  logic          [  COUNT_W-1:0]            retry_count_q;
  logic          [  COUNT_W-1:0]            link_count_q;
  logic          [  COUNT_W-1:0]            drop_count_q;

  // ==========================================================================
  // Request accept
  // ==========================================================================

  logic                                     accept;
  logic          [    SEQ_W-1:0]            accept_seq;
  logic                                     accept_down;

  assign accept = req_valid_i && req_ready_o;

  always_comb begin
    accept_seq  = '0;
    accept_down = 1'b0;
    for (int node = 0; node < int'(NODES); node++) begin
      if (int'(req_i.node) == node) begin
        accept_seq  = seq_table_q[node];
        accept_down = node_down_q[node];
      end
    end
  end

  // ==========================================================================
  // Transmit
  // ==========================================================================

  logic         [ LEN_W-1:0] tx_len;
  logic                      tx_last;
  logic         [FLIT_W-1:0] tx_data;
  logic         [FLIT_W-1:0] tx_crc;
  sno_pkt_hdr_t              tx_header;

  assign tx_len  = out_req_q.write ? LEN_WRITE : LEN_READ;
  assign tx_last = tx_index_q == INDEX_W'(tx_len) + INDEX_W'(1);

  always_comb begin
    tx_header                         = '0;
    tx_header.ptype                   = out_req_q.write ? PKT_WRITE : PKT_READ;
    tx_header.node                    = out_req_q.node;
    tx_header.seq                     = out_seq_q;
    tx_header.len                     = tx_len;
    tx_header.reserved                = '0;
    tx_header.reserved[HDR_RETRY_BIT] = resends_q != '0;
  end

  always_comb begin
    case (tx_index_q)
      3'd0:    tx_data = tx_header;
      3'd1:    tx_data = FLIT_W'(out_req_q.offset);
      3'd2:    tx_data = out_req_q.wdata[HALF_W-1:0];
      3'd3:    tx_data = out_req_q.wdata[REG_DATA_W-1:HALF_W];
      default: tx_data = '0;
    endcase
    if (tx_last) tx_data = tx_crc;
  end

  sno_net_crc u_tx_crc (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .valid_i(state_q == MASTER_SEND && !tx_last),
      .first_i(tx_index_q == '0),
      .data_i (tx_data),
      .crc_o  (tx_crc)
  );

  // ==========================================================================
  // Receive parser
  // ==========================================================================

  logic [           2:0] rx_ptype;
  logic [    CTRL_W-1:0] rx_node;
  logic [     SEQ_W-1:0] rx_seq;
  logic [  STATUS_W-1:0] rx_status;
  logic [REG_DATA_W-1:0] rx_data;
  logic                  rx_match;
  logic                  rx_good;
  logic                  rx_bad_crc;
  logic [           1:0] rx_drops;

  // Responses carry no retry flag, and the master claims every packet
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  rx_retry;
  logic                  rx_forward;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rx_match = state_q == MASTER_WAIT
      && rx_ptype == PKT_RESP
      && rx_node == out_req_q.node
      && rx_seq == out_seq_q;

  sno_net_rx #(
      .CFG   (CFG),
      .NODE  (1'b0),
      .WORD_W(STATUS_W)
  ) u_rx (
      .clk_i    (clk_i),
      .rst_n_i  (rst_n_i),
      .valid_i  (ring_i.valid),
      .sop_i    (ring_i.sop),
      .eop_i    (ring_i.eop),
      .data_i   (ring_i.data),
      .match_i  (rx_match),
      .ptype_o  (rx_ptype),
      .node_o   (rx_node),
      .seq_o    (rx_seq),
      .retry_o  (rx_retry),
      .word_o   (rx_status),
      .data_o   (rx_data),
      .forward_o(rx_forward),
      .good_o   (rx_good),
      .bad_crc_o(rx_bad_crc),
      .drops_o  (rx_drops)
  );

  // ==========================================================================
  // Control
  // ==========================================================================

  logic          timeout;
  logic          resend;
  logic          give_up;
  logic          finish_ok;
  master_state_e state_d;

  assign timeout = state_q == MASTER_WAIT && timer_q == TIMER_LAST;
  assign resend = (timeout || rx_bad_crc) && resends_q != ATTEMPT_W'(RING_RETRY_LIMIT);
  assign give_up = (timeout || rx_bad_crc) && resends_q == ATTEMPT_W'(RING_RETRY_LIMIT);
  assign finish_ok = rx_good;

  always_comb begin
    state_d = state_q;
    case (state_q)
      MASTER_IDLE: begin
        if (accept && accept_down) state_d = MASTER_DOWN;
        else if (accept) state_d = MASTER_SEND;
      end
      MASTER_SEND: if (tx_last) state_d = MASTER_WAIT;
      MASTER_WAIT: begin
        if (finish_ok || give_up) state_d = MASTER_IDLE;
        else if (resend) state_d = MASTER_SEND;
      end
      MASTER_DOWN: state_d = MASTER_IDLE;
      default: state_d = MASTER_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q    <= MASTER_IDLE;
      ready_q    <= 1'b0;
      out_req_q  <= '0;
      out_seq_q  <= '0;
      resends_q  <= '0;
      timer_q    <= '0;
      tx_index_q <= '0;
      tx_q       <= '0;
    end else begin
      state_q <= state_d;
      ready_q <= state_d == MASTER_IDLE;

      if (accept) begin
        out_req_q <= req_i;
        out_seq_q <= accept_seq;
        resends_q <= '0;
      end else if (state_q == MASTER_WAIT && resend) begin
        resends_q <= resends_q + ATTEMPT_W'(1);
      end

      if (state_q == MASTER_SEND) timer_q <= '0;
      else if (state_q == MASTER_WAIT) timer_q <= timer_q + TIMER_W'(1);

      if (state_q == MASTER_SEND && !tx_last) tx_index_q <= tx_index_q + INDEX_W'(1);
      else if (state_q != MASTER_SEND) tx_index_q <= '0;

      tx_q <= '0;
      if (state_q == MASTER_SEND) begin
        tx_q.valid <= 1'b1;
        tx_q.sop   <= tx_index_q == '0;
        tx_q.eop   <= tx_last;
        tx_q.data  <= tx_data;
      end
    end
  end

  // ==========================================================================
  // Sequence numbers and down nodes
  // ==========================================================================

  // An access to a node marked down ends with LINK without a packet
  logic access_end;
  logic access_link;

  assign access_end  = (state_q == MASTER_WAIT && (finish_ok || give_up)) || state_q == MASTER_DOWN;
  assign access_link = (state_q == MASTER_WAIT && give_up && !finish_ok) || state_q == MASTER_DOWN;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      seq_table_q <= '0;
      link_run_q  <= '0;
      node_down_q <= '0;
    end else if (access_end) begin
      for (int node = 0; node < int'(NODES); node++) begin
        if (int'(out_req_q.node) == node) begin
          seq_table_q[node] <= out_seq_q + SEQ_W'(1);
          if (finish_ok) begin
            link_run_q[node] <= '0;
          end else if (state_q == MASTER_WAIT) begin
            link_run_q[node] <= link_run_q[node] + RUN_W'(1);
            if (link_run_q[node] == RUN_LAST) node_down_q[node] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Response and counters
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rsp_valid_q   <= 1'b0;
      rsp_q         <= '0;
      link_error_q  <= 1'b0;
      retry_count_q <= '0;
      link_count_q  <= '0;
      drop_count_q  <= '0;
    end else begin
      rsp_valid_q  <= access_end;
      link_error_q <= access_link;

      if (state_q == MASTER_WAIT && finish_ok) begin
        rsp_q.status <= sno_status_e'(rx_status);
        rsp_q.rdata  <= rx_data;
      end else if (access_link) begin
        rsp_q.status <= ST_LINK;
        rsp_q.rdata  <= '0;
      end

      if (state_q == MASTER_WAIT && resend && !finish_ok) retry_count_q <= retry_count_q + 1'b1;
      if (access_link) link_count_q <= link_count_q + 1'b1;
      if (rx_drops != '0) drop_count_q <= drop_count_q + COUNT_W'(rx_drops);
    end
  end

  assign req_ready_o   = ready_q && state_q == MASTER_IDLE;
  assign rsp_valid_o   = rsp_valid_q;
  assign rsp_o         = rsp_q;
  assign ring_o        = tx_q;
  assign retry_count_o = retry_count_q;
  assign link_count_o  = link_count_q;
  assign drop_count_o  = drop_count_q;
  assign link_error_o  = link_error_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS

  initial begin
    assert (NODES >= 1 && NODES <= MAX_CTRL)
    else $fatal(1, "sno_net_master: num_ctrl %0d out of range", NODES);
  end

  // The hub answers a window without a controller itself
  a_req_node_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    req_valid_i |-> int'(req_i.node) < int'(NODES));

  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ));

  a_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) req_ready_o |-> state_q == MASTER_IDLE);

  a_rsp_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) rsp_valid_o |=> !rsp_valid_o);

  a_link_error_with_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    link_error_o |-> rsp_valid_o && rsp_o.status == ST_LINK);

  a_down_sends_nothing :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) state_q == MASTER_DOWN |-> $past(
      state_q
  ) == MASTER_IDLE && !ring_o.valid);

  a_tx_only_when_sending :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) ring_o.valid |-> $past(
      state_q
  ) == MASTER_SEND);

`endif

endmodule
