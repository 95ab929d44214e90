// ============================================================================
// sno_fuse_chain.sv : repair chain load, check and readback
// ============================================================================

module sno_fuse_chain #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    localparam int unsigned NUM_COLLARS = int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl),
    localparam int unsigned TABLE_AW = (NUM_COLLARS > 1) ? sno_pkg::clog2(NUM_COLLARS) : 1
) (
    input logic clk_i,
    input logic rst_n_i,
    input logic start_i,
    input logic readback_i,

    // Entry fetch
    output logic                        entry_req_o,
    output logic [        TABLE_AW-1:0] entry_index_o,
    input  logic                        entry_gnt_i,
    input  logic                        entry_valid_i,
    input  logic [sno_pkg::CHAIN_W-1:0] entry_i,

    // Chain
    output logic chain_o,
    input  logic chain_i,
    output logic chain_shift_o,
    output logic chain_update_o,
    output logic chain_capture_o,

    // Results
    output logic                word_valid_o,
    output logic [TABLE_AW-1:0] word_collar_o,
    output logic                word_match_o,
    output logic                done_o,
    output logic                error_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Chain stages
  // ==========================================================================

  // ROM and CAM collars have no stage, so the streams carry the words of the
  // other collars only. Each collar's next lower collar with a stage is a constant
  // of the build, wrapping to the top one, so the walk down the chain needs
  // no search at run time.
  typedef logic [(1 << TABLE_AW)-1:0][TABLE_AW-1:0] collar_table_t;

  localparam logic [(1 << TABLE_AW)-1:0] NO_REPAIR_MASK = (1 << TABLE_AW)'(norepair_collars(CFG));

  function automatic int unsigned top_staged();
    int unsigned top;
    top = 0;
    for (int i = 0; i < int'(NUM_COLLARS); i++) begin
      if (!NO_REPAIR_MASK[i]) top = i;
    end
    return top;
  endfunction

  function automatic collar_table_t next_down_table();
    collar_table_t next_down;
    logic [TABLE_AW-1:0] below;
    below = TABLE_AW'(top_staged());
    for (int i = 0; i < (1 << TABLE_AW); i++) begin
      next_down[i] = below;
      if (i < int'(NUM_COLLARS) && !NO_REPAIR_MASK[i]) below = TABLE_AW'(i);
    end
    return next_down;
  endfunction

  localparam int unsigned STAGED = NUM_COLLARS - mask_count(norepair_collars(CFG));
  localparam int unsigned CHAIN_LEN = STAGED * CHAIN_W;
  localparam logic [TABLE_AW-1:0] TOP_STAGED = TABLE_AW'(top_staged());
  localparam collar_table_t NEXT_DOWN = next_down_table();

  // ==========================================================================
  // Stream layout
  // ==========================================================================

  // Load: marker, data, CRC of the data, then the data again. The checked
  // copy has made the full round trip when the second copy fills the shift
  // stages. Readback: after the capture the marker is shifted in behind the
  // captured data and must come back whole after L shifts.
  localparam logic [15:0] MARKER = 16'hA5C3;
  localparam int unsigned FIELD_W = 16;
  localparam int unsigned CHAIN_LEN_W = clog2(CHAIN_LEN + 1);
  localparam int unsigned SENT_W = clog2(CHAIN_LEN + FIELD_W + 1);
  localparam int unsigned BIT_SEL_W = clog2(CHAIN_W);
  localparam int unsigned FIELD_SEL_W = 4;

  typedef enum logic [2:0] {
    TX_IDLE    = 3'd0,
    TX_MARKER  = 3'd1,
    TX_DATA    = 3'd2,
    TX_CRC     = 3'd3,
    TX_AGAIN   = 3'd4,
    TX_END     = 3'd5,
    TX_CAPTURE = 3'd6,
    TX_READ    = 3'd7
  } tx_state_e;

  typedef enum logic [2:0] {
    RX_IDLE    = 3'd0,
    RX_SKIP    = 3'd1,
    RX_MARKER  = 3'd2,
    RX_DATA    = 3'd3,
    RX_CRC     = 3'd4,
    RX_COMPARE = 3'd5
  } rx_state_e;

  function automatic logic [15:0] crc_bit(logic [15:0] crc, logic data);
    return (crc[15] ^ data) ? ({crc[14:0], 1'b0} ^ CRC_POLY) : {crc[14:0], 1'b0};
  endfunction

  // ==========================================================================
  // Entry fetch
  // ==========================================================================

  // Entries are fetched from the last staged collar down to the first,
  // because the first bits shifted in end up farthest from the unit and the
  // first bits shifted out come from the last stage. A load fetches them
  // twice.
  logic      [TABLE_AW-1:0] fetch_index_q;
  logic      [TABLE_AW+1:0] fetch_left_q;
  logic                     pending_q;
  logic      [ CHAIN_W-1:0] next_q;
  logic                     next_valid_q;
  logic                     readback_q;
  logic                     fetch;
  logic                     arrive;

  tx_state_e                tx_state_q;

  assign fetch = (tx_state_q != TX_IDLE) && !next_valid_q && !pending_q && (fetch_left_q != '0);
  assign arrive = pending_q && entry_valid_i;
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
  logic [     SENT_W-1:0] sent_q;
  logic [     SENT_W-1:0] allowed_q;
  logic                   tx_bit_q;
  logic                   shift_q;
  logic                   capture_q;
  logic                   word_last;
  logic                   take_next;
  logic                   take_expect;
  logic                   in_data;
  logic                   read_go;

  assign in_data   = (tx_state_q == TX_DATA) || (tx_state_q == TX_AGAIN);
  assign word_last = word_valid_q && (bit_q == BIT_SEL_W'(CHAIN_W - 1));
  assign take_next = !readback_q && next_valid_q && (!word_valid_q || (in_data && word_last));

  // A readback shift goes out only once the table entry of the bit it
  // returns has arrived, so the compare never waits for the table.
  assign read_go   = (sent_q >= SENT_W'(CHAIN_LEN)) || (sent_q < allowed_q);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      tx_state_q    <= TX_IDLE;
      readback_q    <= 1'b0;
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
      sent_q        <= '0;
      allowed_q     <= '0;
      tx_bit_q      <= 1'b0;
      shift_q       <= 1'b0;
      capture_q     <= 1'b0;
    end else begin
      shift_q   <= 1'b0;
      capture_q <= 1'b0;

      // Fetch
      if (fetch && entry_gnt_i) begin
        pending_q     <= 1'b1;
        fetch_left_q  <= fetch_left_q - 1'b1;
        fetch_index_q <= NEXT_DOWN[fetch_index_q];
      end
      if (arrive) begin
        pending_q    <= 1'b0;
        next_q       <= entry_i;
        next_valid_q <= 1'b1;
        if (readback_q) allowed_q <= allowed_q + SENT_W'(CHAIN_W);
      end

      // Stream
      unique case (tx_state_q)
        TX_IDLE: begin
          if (start_i) begin
            tx_state_q    <= readback_i ? TX_CAPTURE : TX_MARKER;
            readback_q    <= readback_i;
            fetch_index_q <= TOP_STAGED;
            fetch_left_q  <= (TABLE_AW + 2)'(readback_i ? STAGED : 2 * STAGED);
            field_q       <= '0;
            crc_tx_q      <= CRC_INIT;
            sent_q        <= '0;
            allowed_q     <= '0;
          end
        end

        TX_MARKER: begin
          tx_bit_q <= MARKER[field_q];
          shift_q  <= 1'b1;
          field_q  <= field_q + 1'b1;
          if (field_q == '1) begin
            tx_state_q   <= TX_DATA;
            words_left_q <= (TABLE_AW + 1)'(STAGED);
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
            words_left_q <= (TABLE_AW + 1)'(STAGED);
          end
        end

        TX_CAPTURE: begin
          capture_q  <= 1'b1;
          tx_state_q <= TX_READ;
        end

        // Marker first, then zeros until it has crossed the whole chain
        TX_READ: begin
          if (read_go) begin
            tx_bit_q <= (sent_q < SENT_W'(FIELD_W)) ? MARKER[sent_q[FIELD_SEL_W-1:0]] : 1'b0;
            shift_q  <= 1'b1;
            sent_q   <= sent_q + 1'b1;
            if (sent_q == SENT_W'(CHAIN_LEN + FIELD_W - 1)) tx_state_q <= TX_END;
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
      if (take_expect) next_valid_q <= 1'b0;
    end
  end

  assign chain_o         = tx_bit_q;
  assign chain_shift_o   = shift_q;
  assign chain_capture_o = capture_q;

  // ==========================================================================
  // Receive and check
  // ==========================================================================

  // The bit leaving the last stage is taken in each shift cycle. A load
  // skips the first L bits, which are the old contents. A readback compares
  // them with the table, collar N-1 first.
  rx_state_e                   rx_state_q;
  logic                        rx_valid_q;
  logic                        rx_bit_q;
  logic      [CHAIN_LEN_W-1:0] rx_count_q;
  logic      [  BIT_SEL_W-1:0] rx_offset_q;
  logic      [   TABLE_AW-1:0] rx_collar_q;
  logic      [           15:0] crc_rx_q;
  logic      [    CHAIN_W-1:0] expect_q;
  logic                        expect_valid_q;
  logic                        word_bad_q;
  logic                        bad_q;
  logic                        update_q;
  logic                        bit_bad;
  logic                        compare_bad;
  logic                        word_end;
  logic                        rx_field_last;
  logic                        rx_len_last;

  assign rx_field_last = (rx_count_q == CHAIN_LEN_W'(FIELD_W - 1));
  assign rx_len_last = (rx_count_q == CHAIN_LEN_W'(CHAIN_LEN - 1));
  assign compare_bad = (rx_bit_q != expect_q[0]);
  assign word_end      = rx_valid_q && (rx_state_q == RX_COMPARE) &&
      (rx_offset_q == BIT_SEL_W'(CHAIN_W - 1));
  assign take_expect = readback_q && next_valid_q && (!expect_valid_q || word_end);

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
      rx_state_q     <= RX_IDLE;
      rx_valid_q     <= 1'b0;
      rx_bit_q       <= 1'b0;
      rx_count_q     <= '0;
      rx_offset_q    <= '0;
      rx_collar_q    <= '0;
      crc_rx_q       <= CRC_INIT;
      expect_q       <= '0;
      expect_valid_q <= 1'b0;
      word_bad_q     <= 1'b0;
      bad_q          <= 1'b0;
      update_q       <= 1'b0;
      word_valid_o   <= 1'b0;
      word_collar_o  <= '0;
      word_match_o   <= 1'b0;
      done_o         <= 1'b0;
      error_o        <= 1'b0;
    end else begin
      rx_valid_q <= shift_q;
      if (shift_q) rx_bit_q <= chain_i;
      update_q     <= 1'b0;
      done_o       <= 1'b0;
      error_o      <= 1'b0;
      word_valid_o <= 1'b0;

      if (start_i && rx_state_q == RX_IDLE) begin
        rx_state_q     <= readback_i ? RX_COMPARE : RX_SKIP;
        rx_count_q     <= '0;
        rx_offset_q    <= '0;
        rx_collar_q    <= TOP_STAGED;
        crc_rx_q       <= CRC_INIT;
        expect_valid_q <= 1'b0;
        word_bad_q     <= 1'b0;
        bad_q          <= 1'b0;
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

          RX_COMPARE: begin
            expect_q    <= expect_q >> 1;
            rx_offset_q <= rx_offset_q + 1'b1;
            if (compare_bad) word_bad_q <= 1'b1;
            if (word_end) begin
              word_valid_o   <= 1'b1;
              word_collar_o  <= rx_collar_q;
              word_match_o   <= !word_bad_q && !compare_bad;
              word_bad_q     <= 1'b0;
              expect_valid_q <= 1'b0;
              rx_offset_q    <= '0;
              rx_collar_q    <= NEXT_DOWN[rx_collar_q];
            end
            if (rx_len_last) begin
              rx_state_q <= RX_MARKER;
              rx_count_q <= '0;
            end
          end

          RX_MARKER: begin
            if (rx_field_last) begin
              rx_count_q <= '0;
              if (readback_q) begin
                rx_state_q <= RX_IDLE;
                done_o     <= 1'b1;
                error_o    <= bad_q || bit_bad;
              end else begin
                rx_state_q <= RX_DATA;
              end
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

      if (take_expect) begin
        expect_q       <= next_q;
        expect_valid_q <= 1'b1;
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

  a_one_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) $onehot0(
      {chain_shift_o, chain_update_o, chain_capture_o}
  ))
  else $error("more than one chain strobe in a cycle");

  a_stream_ends_with_check :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      done_o |-> (tx_state_q == TX_END) && !shift_q)
  else $error("chain check ended before the stream");

  a_fetch_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      entry_req_o |-> int'(entry_index_o) < NUM_COLLARS)
  else $error("chain fetch of entry %0d", entry_index_o);

  a_entry_owed :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) entry_valid_i |-> pending_q)
  else $error("chain entry arrived without a fetch");

  a_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      start_i |-> (tx_state_q == TX_IDLE) && (rx_state_q == RX_IDLE))
  else $error("chain start while a stream runs");

  // A readback must leave every update stage as it found it
  a_readback_no_update :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      (readback_q && (tx_state_q != TX_IDLE)) |-> !chain_update_o)
  else $error("chain update during a readback");

  a_capture_only_in_readback :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) chain_capture_o |-> readback_q)
  else $error("chain capture outside a readback");

  // The chain of the build is (N - R - C) x CHAIN_W stages long, R and C
  // being the numbers of ROM and CAM collars. A load shifts it twice and a
  // readback once, each with a 16-bit field per pass.
  localparam int unsigned BUILD_STAGES = NUM_COLLARS - mask_count(norepair_collars(CFG));
  localparam int unsigned BUILD_CHAIN_LEN = BUILD_STAGES * CHAIN_W;

  int unsigned shifts_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) shifts_q <= 0;
    else if (start_i) shifts_q <= 0;
    else if (shift_q) shifts_q <= shifts_q + 1;
  end

  a_chain_length :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      done_o |-> shifts_q == (readback_q ? BUILD_CHAIN_LEN + FIELD_W : 2 * (BUILD_CHAIN_LEN + FIELD_W)))
  else $error("chain stream of %0d shifts for a chain of %0d stages", shifts_q, BUILD_CHAIN_LEN);

  a_fetch_has_stage :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) entry_req_o |-> !NO_REPAIR_MASK[entry_index_o])
  else $error("chain fetch of collar %0d, which has no stage", $sampled(entry_index_o));

  a_word_has_stage :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) word_valid_o |-> !NO_REPAIR_MASK[word_collar_o])
  else $error("readback word of collar %0d, which has no stage", $sampled(word_collar_o));

  a_compare_has_entry :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      rx_valid_q && (rx_state_q == RX_COMPARE) |-> expect_valid_q)
  else $error("readback bit arrived before its table entry");
`endif

endmodule
