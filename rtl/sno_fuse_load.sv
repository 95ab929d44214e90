// ============================================================================
// sno_fuse_load.sv : power-up record reader with copy checks
// ============================================================================

module sno_fuse_load #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    parameter type otp_req_t = sno_pkg::sno_otp_req_t,
    parameter type otp_rsp_t = sno_pkg::sno_otp_rsp_t,
    localparam int unsigned NUM_COLLARS = int'(CFG.num_ctrl) * int'(CFG.collars_per_ctrl),
    localparam int unsigned TABLE_AW = (NUM_COLLARS > 1) ? sno_pkg::clog2(NUM_COLLARS) : 1,
    localparam int unsigned SLOT_W = sno_pkg::OTP_ADDR_W - 3
) (
    input  logic                            clk_i,
    input  logic                            rst_n_i,
    input  logic                            start_i,
    output otp_req_t                        otp_req_o,
    input  otp_rsp_t                        otp_rsp_i,
    output logic                            record_valid_o,
    output logic     [        TABLE_AW-1:0] record_collar_o,
    output logic     [sno_pkg::CHAIN_W-2:0] record_spares_o,
    output logic     [                 1:0] bad_copies_o,
    output logic                            fuse_error_o,
    output logic                            done_o,
    output logic     [            SLOT_W:0] next_slot_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Record layout
  // ==========================================================================

  localparam int unsigned RECORD_WORDS = 4;
  localparam int unsigned WORD_SEL_W = 3;
  localparam int unsigned COPY_B_BASE = 1 << (OTP_ADDR_W - 1);
  localparam int unsigned SLOTS = COPY_B_BASE / RECORD_WORDS;
  localparam logic [7:0] RECORD_MARK = 8'h5A;
  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);

  typedef enum logic [1:0] {
    LOAD_IDLE   = 2'd0,
    LOAD_READ   = 2'd1,
    LOAD_DECIDE = 2'd2
  } load_state_e;

  typedef logic [RECORD_WORDS-1:0][OTP_DATA_W-1:0] copy_t;

  // A record of a ROM or CAM collar is bad, as is one of a collar at or
  // above N
  function automatic logic [(1 << GCOLLAR_W)-1:0] repairable_mask();
    logic [(1 << GCOLLAR_W)-1:0] mask;
    logic [     MAX_COLLARS-1:0] no_repair;
    mask = '0;
    no_repair = norepair_collars(CFG);
    for (int i = 0; i < int'(NUM_COLLARS); i++) mask[i] = !no_repair[i];
    return mask;
  endfunction

  localparam logic [(1 << GCOLLAR_W)-1:0] REPAIRABLE = repairable_mask();

  // ==========================================================================
  // Copy checks
  // ==========================================================================

  function automatic logic [15:0] crc_word(logic [15:0] crc, logic [OTP_DATA_W-1:0] word);
    return crc16_flit(crc16_flit(crc, word[31:16]), word[15:0]);
  endfunction

  // Spares as {cols, rows} of sno_repair_t
  function automatic logic [CHAIN_W-2:0] copy_spares(logic [2:0][OTP_DATA_W-1:0] words);
    return {
      words[2][25:16],
      words[2][9:0],
      words[1][29:16],
      words[1][13:0],
      words[0][29:16],
      words[0][13:0]
    };
  endfunction

  // The CRC field is the last 16 bits of the record, so a whole good copy
  // leaves a zero remainder.
  function automatic logic copy_good(copy_t words, logic [15:0] remainder);
    logic [MAX_SPARE_ROWS-1:0][1:0] row_state;
    logic [MAX_SPARE_COLS-1:0][1:0] col_state;
    logic                           good;
    row_state = {words[1][29:28], words[1][13:12], words[0][29:28], words[0][13:12]};
    col_state = {words[2][25:24], words[2][9:8]};
    good = (remainder == '0) && (words[3][31:24] == RECORD_MARK) && REPAIRABLE[words[3][22:16]];
    for (int spare = 0; spare < int'(MAX_SPARE_ROWS); spare++) begin
      if (row_state[spare] == 2'd3) good = 1'b0;
      if (spare >= int'(SPARE_ROWS) && row_state[spare] != SPARE_FREE) good = 1'b0;
    end
    for (int spare = 0; spare < int'(MAX_SPARE_COLS); spare++) begin
      if (col_state[spare] == 2'd3) good = 1'b0;
      if (spare >= int'(SPARE_COLS) && col_state[spare] != SPARE_FREE) good = 1'b0;
    end
    return good;
  endfunction

  // Copy A fills the lower half of the OTP and copy B the upper half
  function automatic logic [OTP_ADDR_W-1:0] word_addr(logic [SLOT_W-1:0] slot,
                                                      logic [WORD_SEL_W-1:0] word);
    return {word[2], slot, word[1:0]};
  endfunction

  // ==========================================================================
  // Slot reader
  // ==========================================================================

  load_state_e                  state_q;
  logic        [      SLOT_W:0] slot_q;
  logic        [WORD_SEL_W-1:0] word_q;
  otp_req_t                     req_q;
  copy_t                        copy_a_q;
  copy_t                        copy_b_q;
  logic        [          15:0] crc_a_q;
  logic        [          15:0] crc_b_q;
  logic                         blank_a_q;
  logic                         blank_b_q;
  logic                         differ_q;
  logic                         in_copy_b;
  logic        [           1:0] word_index;
  logic                         good_a;
  logic                         good_b;
  logic                         slot_blank;
  logic                         last_slot;

  assign in_copy_b  = word_q[2];
  assign word_index = word_q[1:0];
  assign good_a     = copy_good(copy_a_q, crc_a_q);
  assign good_b     = copy_good(copy_b_q, crc_b_q);
  assign slot_blank = blank_a_q && blank_b_q;
  assign last_slot  = (slot_q == (SLOT_W + 1)'(SLOTS - 1));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q         <= LOAD_IDLE;
      slot_q          <= '0;
      word_q          <= '0;
      req_q           <= '0;
      copy_a_q        <= '0;
      copy_b_q        <= '0;
      crc_a_q         <= CRC_INIT;
      crc_b_q         <= CRC_INIT;
      blank_a_q       <= 1'b1;
      blank_b_q       <= 1'b1;
      differ_q        <= 1'b0;
      record_valid_o  <= 1'b0;
      record_collar_o <= '0;
      record_spares_o <= '0;
      bad_copies_o    <= '0;
      fuse_error_o    <= 1'b0;
      done_o          <= 1'b0;
      next_slot_o     <= '0;
    end else begin
      record_valid_o <= 1'b0;
      bad_copies_o   <= '0;
      fuse_error_o   <= 1'b0;
      done_o         <= 1'b0;

      unique case (state_q)
        LOAD_IDLE: begin
          if (start_i) begin
            state_q    <= LOAD_READ;
            slot_q     <= '0;
            word_q     <= '0;
            req_q.req  <= 1'b1;
            req_q.prog <= 1'b0;
            req_q.addr <= word_addr(SLOT_W'(0), '0);
          end
        end

        // One word at a time, copy A then copy B. The next address goes out
        // with the acknowledge, so the request stays high across a slot.
        LOAD_READ: begin
          if (otp_rsp_i.ack) begin
            if (in_copy_b) begin
              copy_b_q[word_index] <= otp_rsp_i.rdata;
              crc_b_q              <= crc_word(crc_b_q, otp_rsp_i.rdata);
              if (otp_rsp_i.rdata != '0) blank_b_q <= 1'b0;
              if (otp_rsp_i.rdata != copy_a_q[word_index]) differ_q <= 1'b1;
            end else begin
              copy_a_q[word_index] <= otp_rsp_i.rdata;
              crc_a_q              <= crc_word(crc_a_q, otp_rsp_i.rdata);
              if (otp_rsp_i.rdata != '0) blank_a_q <= 1'b0;
            end
            word_q     <= word_q + 1'b1;
            req_q.addr <= word_addr(slot_q[SLOT_W-1:0], word_q + 1'b1);
            if (word_q == '1) begin
              req_q.req <= 1'b0;
              state_q   <= LOAD_DECIDE;
            end
          end
        end

        LOAD_DECIDE: begin
          crc_a_q   <= CRC_INIT;
          crc_b_q   <= CRC_INIT;
          blank_a_q <= 1'b1;
          blank_b_q <= 1'b1;
          differ_q  <= 1'b0;
          if (slot_blank) begin
            state_q     <= LOAD_IDLE;
            done_o      <= 1'b1;
            next_slot_o <= slot_q;
          end else begin
            if (good_a && good_b && differ_q) begin
              fuse_error_o <= 1'b1;
            end else if (good_a || good_b) begin
              record_valid_o  <= 1'b1;
              record_collar_o <= TABLE_AW'(good_a ? copy_a_q[3][22:16] : copy_b_q[3][22:16]);
              record_spares_o <= good_a ? copy_spares(copy_a_q[2:0]) : copy_spares(copy_b_q[2:0]);
              bad_copies_o    <= (good_a && good_b) ? 2'd0 : 2'd1;
            end else begin
              fuse_error_o <= 1'b1;
              bad_copies_o <= 2'd2;
            end

            if (last_slot) begin
              state_q     <= LOAD_IDLE;
              done_o      <= 1'b1;
              next_slot_o <= (SLOT_W + 1)'(SLOTS);
            end else begin
              state_q    <= LOAD_READ;
              slot_q     <= slot_q + 1'b1;
              req_q.req  <= 1'b1;
              req_q.addr <= word_addr(slot_q[SLOT_W-1:0] + 1'b1, '0);
            end
          end
        end

        default: state_q <= LOAD_IDLE;
      endcase
    end
  end

  assign otp_req_o = req_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      req_q.req && !otp_rsp_i.ack |=> req_q.req && $stable(
      req_q.addr
  ))
  else $error("OTP read request dropped before its acknowledge");

  a_ack_owed :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      otp_rsp_i.ack && (state_q == LOAD_READ) |-> req_q.req)
  else $error("OTP acknowledge without a read request");

  a_record_collar :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      record_valid_o |-> REPAIRABLE[GCOLLAR_W'(record_collar_o)])
  else $error("fuse record for collar %0d", record_collar_o);
`endif

endmodule
