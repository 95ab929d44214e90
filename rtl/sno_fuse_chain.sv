// ============================================================================
// sno_fuse_chain.sv : repair chain load with marker and CRC check
// ============================================================================

module sno_fuse_chain #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    localparam int unsigned NUM_COLLARS = int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl),
    localparam int unsigned TABLE_AW = (NUM_COLLARS > 1) ? sno_pkg::clog2(NUM_COLLARS) : 1
) (
    input  logic                        clk_i,
    input  logic                        rst_n_i,
    input  logic                        start_i,
    output logic                        entry_req_o,
    output logic [        TABLE_AW-1:0] entry_index_o,
    input  logic [sno_pkg::CHAIN_W-1:0] entry_i,
    output logic                        chain_o,
    input  logic                        chain_i,
    output logic                        chain_shift_o,
    output logic                        chain_update_o,
    output logic                        done_o,
    output logic                        error_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Stream layout
  // ==========================================================================

  // Marker, data, CRC of the data, then the data again. The checked copy has
  // made the full round trip when the second copy fills the shift stages.
  localparam logic [15:0] MARKER = 16'hA5C3;
  localparam int unsigned FIELD_W = 16;
  localparam int unsigned CHAIN_LEN = NUM_COLLARS * CHAIN_W;
  localparam int unsigned CHAIN_LEN_W = clog2(CHAIN_LEN + 1);
  localparam int unsigned BIT_SEL_W = clog2(CHAIN_W);
  localparam int unsigned FIELD_SEL_W = 4;

  typedef enum logic [2:0] {
    TX_IDLE   = 3'd0,
    TX_MARKER = 3'd1,
    TX_DATA   = 3'd2,
    TX_CRC    = 3'd3,
    TX_AGAIN  = 3'd4,
    TX_END    = 3'd5
  } tx_state_e;

  typedef enum logic [2:0] {
    RX_IDLE   = 3'd0,
    RX_SKIP   = 3'd1,
    RX_MARKER = 3'd2,
    RX_DATA   = 3'd3,
    RX_CRC    = 3'd4
  } rx_state_e;

  function automatic logic [15:0] crc_bit(logic [15:0] crc, logic data);
    return (crc[15] ^ data) ? ({crc[14:0], 1'b0} ^ CRC_POLY) : {crc[14:0], 1'b0};
  endfunction

  // ==========================================================================
  // Entry fetch
  // ==========================================================================

  // Entries go out from the last collar down to collar 0, twice, because the
  // first bits shifted end up farthest from the unit.
  logic      [TABLE_AW-1:0] fetch_index_q;
  logic      [TABLE_AW+1:0] fetch_left_q;
  logic                     pending_q;
  logic      [ CHAIN_W-1:0] next_q;
  logic                     next_valid_q;
  logic                     fetch;

  tx_state_e                tx_state_q;

  assign fetch = (tx_state_q != TX_IDLE) && !next_valid_q && !pending_q && (fetch_left_q != '0);
  assign entry_req_o = fetch;
  assign entry_index_o = fetch_index_q;

  // ==========================================================================
  // Transmit
  // ==========================================================================

  logic [    CHAIN_W-1:0] word_q;
  logic                   word_valid_q;
  logic [  BIT_SEL_W-1:0] bit_q;
  logic [FIELD_SEL_W-1:0] field_q;
  logic [     TABLE_AW:0] words_left_q;
  logic [           15:0] crc_tx_q;
  logic                   tx_bit_q;
  logic                   shift_q;
  logic                   word_last;
  logic                   take_next;
  logic                   in_data;

  assign in_data   = (tx_state_q == TX_DATA) || (tx_state_q == TX_AGAIN);
  assign word_last = word_valid_q && (bit_q == BIT_SEL_W'(CHAIN_W - 1));
  assign take_next = next_valid_q && (!word_valid_q || (in_data && word_last));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tx_state_q    <= TX_IDLE;
      fetch_index_q <= '0;
      fetch_left_q  <= '0;
      pending_q     <= 1'b0;
      next_q        <= '0;
      next_valid_q  <= 1'b0;
      word_q        <= '0;
      word_valid_q  <= 1'b0;
      bit_q         <= '0;
      field_q       <= '0;
      words_left_q  <= '0;
      crc_tx_q      <= CRC_INIT;
      tx_bit_q      <= 1'b0;
      shift_q       <= 1'b0;
    end else begin
      shift_q   <= 1'b0;
      pending_q <= fetch;

      // Fetch
      if (fetch) begin
        fetch_left_q  <= fetch_left_q - 1'b1;
        fetch_index_q <= (fetch_index_q == '0) ? TABLE_AW'(NUM_COLLARS - 1) : fetch_index_q - 1'b1;
      end
      if (pending_q) begin
        next_q       <= entry_i;
        next_valid_q <= 1'b1;
      end

      // Stream
      unique case (tx_state_q)
        TX_IDLE: begin
          if (start_i) begin
            tx_state_q    <= TX_MARKER;
            fetch_index_q <= TABLE_AW'(NUM_COLLARS - 1);
            fetch_left_q  <= (TABLE_AW + 2)'(2 * NUM_COLLARS);
            field_q       <= '0;
            crc_tx_q      <= CRC_INIT;
          end
        end

        TX_MARKER: begin
          tx_bit_q <= MARKER[field_q];
          shift_q  <= 1'b1;
          field_q  <= field_q + 1'b1;
          if (field_q == '1) begin
            tx_state_q   <= TX_DATA;
            words_left_q <= (TABLE_AW + 1)'(NUM_COLLARS);
          end
        end

        TX_DATA, TX_AGAIN: begin
          if (word_valid_q) begin
            tx_bit_q <= word_q[0];
            shift_q  <= 1'b1;
            word_q   <= word_q >> 1;
            bit_q    <= bit_q + 1'b1;
            if (tx_state_q == TX_DATA) crc_tx_q <= crc_bit(crc_tx_q, word_q[0]);
            if (word_last) begin
              bit_q        <= '0;
              word_valid_q <= 1'b0;
              words_left_q <= words_left_q - 1'b1;
              if (words_left_q == (TABLE_AW + 1)'(1)) begin
                tx_state_q <= (tx_state_q == TX_DATA) ? TX_CRC : TX_END;
                field_q    <= '0;
              end
            end
          end
        end

        TX_CRC: begin
          tx_bit_q <= crc_tx_q[FIELD_W-1-int'(field_q)];
          shift_q  <= 1'b1;
          field_q  <= field_q + 1'b1;
          if (field_q == '1) begin
            tx_state_q   <= TX_AGAIN;
            words_left_q <= (TABLE_AW + 1)'(NUM_COLLARS);
          end
        end

        TX_END: begin
          if (done_o) tx_state_q <= TX_IDLE;
        end

        default: tx_state_q <= TX_IDLE;
      endcase

      if (take_next) begin
        word_q       <= next_q;
        word_valid_q <= 1'b1;
        next_valid_q <= 1'b0;
      end
    end
  end

  assign chain_o       = tx_bit_q;
  assign chain_shift_o = shift_q;

  // ==========================================================================
  // Receive and check
  // ==========================================================================

  // The bit leaving the last stage is taken in each shift cycle. The first
  // CHAIN_LEN bits are the old contents and are skipped.
  rx_state_e                   rx_state_q;
  logic                        rx_valid_q;
  logic                        rx_bit_q;
  logic      [CHAIN_LEN_W-1:0] rx_count_q;
  logic      [           15:0] crc_rx_q;
  logic                        bad_q;
  logic                        update_q;
  logic                        bit_bad;
  logic                        rx_field_last;
  logic                        rx_len_last;

  assign rx_field_last = (rx_count_q == CHAIN_LEN_W'(FIELD_W - 1));
  assign rx_len_last   = (rx_count_q == CHAIN_LEN_W'(CHAIN_LEN - 1));

  always_comb begin
    bit_bad = 1'b0;
    unique case (rx_state_q)
      RX_MARKER: bit_bad = (rx_bit_q != MARKER[rx_count_q[FIELD_SEL_W-1:0]]);
      RX_CRC: begin
        bit_bad = (rx_bit_q != crc_rx_q[FIELD_W-1-int'(rx_count_q[FIELD_SEL_W-1:0])]) ||
            (rx_bit_q != crc_tx_q[FIELD_W-1-int'(rx_count_q[FIELD_SEL_W-1:0])]);
      end
      default:   bit_bad = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      rx_state_q <= RX_IDLE;
      rx_valid_q <= 1'b0;
      rx_bit_q   <= 1'b0;
      rx_count_q <= '0;
      crc_rx_q   <= CRC_INIT;
      bad_q      <= 1'b0;
      update_q   <= 1'b0;
      done_o     <= 1'b0;
      error_o    <= 1'b0;
    end else begin
      rx_valid_q <= shift_q;
      if (shift_q) rx_bit_q <= chain_i;
      update_q <= 1'b0;
      done_o   <= 1'b0;
      error_o  <= 1'b0;

      if (start_i && rx_state_q == RX_IDLE) begin
        rx_state_q <= RX_SKIP;
        rx_count_q <= '0;
        crc_rx_q   <= CRC_INIT;
        bad_q      <= 1'b0;
      end else if (rx_valid_q) begin
        rx_count_q <= rx_count_q + 1'b1;
        if (bit_bad) bad_q <= 1'b1;

        unique case (rx_state_q)
          RX_SKIP: begin
            if (rx_len_last) begin
              rx_state_q <= RX_MARKER;
              rx_count_q <= '0;
            end
          end

          RX_MARKER: begin
            if (rx_field_last) begin
              rx_state_q <= RX_DATA;
              rx_count_q <= '0;
            end
          end

          RX_DATA: begin
            crc_rx_q <= crc_bit(crc_rx_q, rx_bit_q);
            if (rx_len_last) begin
              rx_state_q <= RX_CRC;
              rx_count_q <= '0;
            end
          end

          RX_CRC: begin
            if (rx_field_last) begin
              rx_state_q <= RX_IDLE;
              update_q   <= !bad_q && !bit_bad;
              done_o     <= 1'b1;
              error_o    <= bad_q || bit_bad;
            end
          end

          default: rx_state_q <= RX_IDLE;
        endcase
      end
    end
  end

  assign chain_update_o = update_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_no_update_while_shifting :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) chain_update_o |-> !chain_shift_o)
  else $error("chain update during a shift");

  a_stream_ends_with_check :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      done_o |-> (tx_state_q == TX_END) && !shift_q)
  else $error("chain check ended before the stream");

  a_fetch_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      entry_req_o |-> int'(entry_index_o) < NUM_COLLARS)
  else $error("chain fetch of entry %0d", entry_index_o);
`endif

endmodule
