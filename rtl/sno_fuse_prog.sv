// ============================================================================
// sno_fuse_prog.sv : record writer with read-back verify
// ============================================================================

module sno_fuse_prog #(
    parameter type otp_req_t = sno_pkg::sno_otp_req_t,
    parameter type otp_rsp_t = sno_pkg::sno_otp_rsp_t,
    localparam int unsigned SLOT_W = sno_pkg::OTP_ADDR_W - 3
) (
    input  logic                                          clk_i,
    input  logic                                          rst_n_i,
    input  logic                                          start_i,
    input  logic                 [            SLOT_W-1:0] slot_i,
    input  logic                 [sno_pkg::GCOLLAR_W-1:0] collar_i,
    input  sno_pkg::sno_repair_t                          entry_i,
    output otp_req_t                                      otp_req_o,
    input  otp_rsp_t                                      otp_rsp_i,
    output logic                                          done_o,
    output logic                                          verified_o,
    output logic                                          used_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Record layout
  // ==========================================================================

  localparam int unsigned RECORD_WORDS = 4;
  localparam int unsigned WORD_SEL_W = 3;
  localparam int unsigned RETRIES = 2;
  localparam logic [7:0] RECORD_MARK = 8'h5A;

  typedef enum logic [1:0] {
    PROG_IDLE   = 2'd0,
    PROG_ENCODE = 2'd1,
    PROG_WRITE  = 2'd2,
    PROG_CHECK  = 2'd3
  } prog_state_e;

  function automatic logic [15:0] crc_word(logic [15:0] crc, logic [OTP_DATA_W-1:0] word);
    return crc16_flit(crc16_flit(crc, word[31:16]), word[15:0]);
  endfunction

  // ==========================================================================
  // Writer
  // ==========================================================================

  prog_state_e                                    state_q;
  logic        [RECORD_WORDS-1:0][OTP_DATA_W-1:0] words_q;
  logic        [            15:0]                 crc_q;
  logic        [  WORD_SEL_W-1:0]                 word_q;
  logic        [             1:0]                 tries_q;
  logic        [      SLOT_W-1:0]                 slot_q;
  logic                                           failed_q;
  logic                                           used_q;
  logic                                           req_q;
  logic                                           prog_q;
  logic        [             1:0]                 word_index;
  logic        [  OTP_ADDR_W-1:0]                 word_addr;
  logic        [  OTP_DATA_W-1:0]                 word_data;

  // Copy A sits in the lower half of the OTP and copy B in the upper half
  assign word_index = word_q[1:0];
  assign word_addr  = {word_q[2], slot_q, word_index};
  assign word_data  = words_q[word_index];

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q    <= PROG_IDLE;
      words_q    <= '0;
      crc_q      <= CRC_INIT;
      word_q     <= '0;
      tries_q    <= '0;
      slot_q     <= '0;
      failed_q   <= 1'b0;
      used_q     <= 1'b0;
      req_q      <= 1'b0;
      prog_q     <= 1'b0;
      done_o     <= 1'b0;
      verified_o <= 1'b0;
      used_o     <= 1'b0;
    end else begin
      done_o <= 1'b0;

      unique case (state_q)
        PROG_IDLE: begin
          if (start_i) begin
            state_q    <= PROG_ENCODE;
            words_q[0] <= repair_word(entry_i, 2'd0);
            words_q[1] <= repair_word(entry_i, 2'd1);
            words_q[2] <= repair_word(entry_i, 2'd2);
            words_q[3] <= {RECORD_MARK, 1'b0, collar_i, 16'h0000};
            crc_q      <= CRC_INIT;
            word_q     <= '0;
            tries_q    <= '0;
            slot_q     <= slot_i;
            failed_q   <= 1'b0;
            used_q     <= 1'b0;
          end
        end

        // One word of CRC per cycle, the upper half of word 3 last
        PROG_ENCODE: begin
          word_q <= word_q + 1'b1;
          if (word_index == 2'd3) begin
            words_q[3][15:0] <= crc16_flit(crc_q, words_q[3][31:16]);
            word_q           <= '0;
            state_q          <= PROG_WRITE;
            req_q            <= 1'b1;
            prog_q           <= 1'b1;
          end else begin
            crc_q <= crc_word(crc_q, words_q[word_index]);
          end
        end

        PROG_WRITE: begin
          if (otp_rsp_i.ack) begin
            state_q <= PROG_CHECK;
            prog_q  <= 1'b0;
          end
        end

        // A word that reads back wrong is programmed again, at most RETRIES
        // times, and the remaining words are still written so that the other
        // copy can carry the record.
        PROG_CHECK: begin
          if (otp_rsp_i.ack) begin
            if (otp_rsp_i.rdata != '0) used_q <= 1'b1;
            if (otp_rsp_i.rdata != word_data && tries_q != 2'(RETRIES)) begin
              state_q <= PROG_WRITE;
              tries_q <= tries_q + 1'b1;
              prog_q  <= 1'b1;
            end else begin
              if (otp_rsp_i.rdata != word_data) failed_q <= 1'b1;
              tries_q <= '0;
              word_q  <= word_q + 1'b1;
              if (word_q == '1) begin
                state_q    <= PROG_IDLE;
                req_q      <= 1'b0;
                done_o     <= 1'b1;
                verified_o <= !failed_q && (otp_rsp_i.rdata == word_data);
                used_o     <= used_q || (otp_rsp_i.rdata != '0);
              end else begin
                state_q <= PROG_WRITE;
                prog_q  <= 1'b1;
              end
            end
          end
        end

        default: state_q <= PROG_IDLE;
      endcase
    end
  end

  always_comb begin
    otp_req_o       = '0;
    otp_req_o.req   = req_q;
    otp_req_o.prog  = prog_q;
    otp_req_o.addr  = word_addr;
    otp_req_o.wdata = prog_q ? word_data : '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      req_q && !otp_rsp_i.ack |=> req_q && $stable(
      otp_req_o
  ))
  else $error("OTP request changed before its acknowledge");

  a_ack_owed :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      otp_rsp_i.ack && (state_q != PROG_IDLE) |-> req_q)
  else $error("OTP acknowledge without a request");
`endif

endmodule
