// ============================================================================
// sno_ctrl_regs.sv : controller window register block
// ============================================================================

module sno_ctrl_regs
  import sno_pkg::*;
#(
    parameter sno_cfg_t CFG = SNO_CFG_DEFAULT,
    parameter type reg_req_t = sno_reg_req_t,
    parameter type reg_rsp_t = sno_acc_rsp_t,
    localparam int unsigned COLLARS_PER_CTRL = int'(CFG.collars_per_ctrl)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_n_i,
    // Node
    input  logic                                       reg_req_valid_i,
    input  reg_req_t                                   reg_req_i,
    output logic                                       reg_rsp_valid_o,
    output reg_rsp_t                                   reg_rsp_o,
    // Session configuration
    output logic            [MAX_COLLARS_PER_CTRL-1:0] mask_o,
    output logic                                       scramble_en_o,
    output logic                                       transparent_o,
    output logic            [                     4:0] pair_count_o,
    output logic            [                     4:0] prog_len_o,
    // Sequencer configuration port
    output logic                                       prog_we_o,
    output logic            [              ELEM_W-1:0] prog_index_o,
    output logic            [          REG_DATA_W-1:0] prog_wdata_o,
    input  logic                                       prog_word_ok_i,
    input  logic            [          REG_DATA_W-1:0] prog_rdata_i,
    output logic                                       pair_we_o,
    output logic            [              PAIR_W-1:0] pair_index_o,
    output logic            [          REG_DATA_W-1:0] pair_wdata_o,
    input  logic                                       pair_word_ok_i,
    input  logic            [          REG_DATA_W-1:0] pair_rdata_i,
    output logic                                       prog_len_we_o,
    output logic                                       commit_o,
    input  logic                                       commit_busy_i,
    input  sno_prog_state_e                            prog_state_i,
    input  sno_reject_e                                reject_i,
    input  logic                                       transp_ok_i,
    input  sno_trule_e                                 transp_rule_i,
    input  sno_refusal_e                               refusal_i,
    // Session status
    input  logic                                       running_i,
    input  logic                                       stopped_i,
    input  logic                                       finished_i,
    input  sno_err_e                                   session_error_i,
    input  logic            [            COLLAR_W-1:0] collar_i,
    input  logic                                       results_clear_i,
    input  logic                                       result_we_i,
    input  logic            [            COLLAR_W-1:0] result_index_i,
    input  sno_result_t                                result_i,
    input  logic            [          REG_DATA_W-1:0] resume_point_i,
    input  logic            [          REG_DATA_W-1:0] resume_addr_i,
    // Diagnosis
    output logic            [                    15:0] diag_stop_o,
    output logic            [                     1:0] read_copies_m1_o,
    output logic                                       restart_en_o,
    output logic            [              ELEM_W-1:0] restart_element_o,
    output logic            [              ADDR_W-1:0] restart_sweep_o,
    output logic                                       resume_o,
    // Fail FIFO and counters
    output logic                                       pop_o,
    input  logic                                       pop_valid_i,
    input  sno_fail_rec_t                              pop_rec_i,
    input  logic                                       pop_hit_i,
    input  logic            [                     5:0] fifo_count_i,
    input  logic            [             COUNT_W-1:0] fail_count_i,
    input  logic            [             COUNT_W-1:0] overflow_count_i,
    input  logic            [             COUNT_W-1:0] pop_count_i,
    // Transparent signature
    input  logic                                       sig_valid_i,
    input  logic            [            COLLAR_W-1:0] sig_collar_i,
    input  logic            [              PAIR_W-1:0] sig_pair_i,
    input  sno_bg_e                                    sig_bg_i,
    input  logic            [          MISR_MAX_W-1:0] sig_pred_i,
    input  logic            [          MISR_MAX_W-1:0] sig_seen_i,
    // Last signature pass
    input  logic                                       last_valid_i,
    input  logic                                       last_mismatch_i,
    input  logic            [            COLLAR_W-1:0] last_collar_i,
    input  logic            [              PAIR_W-1:0] last_pair_i,
    input  logic            [          MISR_MAX_W-1:0] last_sig_i,
    // Expected signature table
    output logic                                       expect_we_o,
    output logic                                       expect_re_o,
    output logic            [            COLLAR_W-1:0] expect_entry_o,
    output logic            [                     2:0] expect_word_o,
    output logic            [          REG_DATA_W-1:0] expect_wdata_o,
    input  logic            [          MISR_MAX_W-1:0] expect_entry_i,
    input  logic            [MAX_COLLARS_PER_CTRL-1:0] expect_valid_i,
    input  logic                                       expect_hold_i,
    // Node counters
    input  logic            [             COUNT_W-1:0] node_drop_i,
    input  logic            [             COUNT_W-1:0] node_stale_i,
    input  logic            [             COUNT_W-1:0] node_replay_i
);

  // ==========================================================================
  // Field layouts
  // ==========================================================================

  localparam int unsigned RESULT_W = 15;
  localparam int unsigned REC_HIGH_W = FAIL_REC_W - REG_DATA_W;
  localparam int unsigned POP_VALID_BIT = 31;
  localparam logic [7:0] MISR_WIDTH = 8'(misr_width(CFG));
  localparam logic [11:0] SIG_SPAN = 12'(4 * SIG_WORDS);

  // A run with the reset values, such as the power-on run, tests every collar
  localparam logic [MAX_COLLARS_PER_CTRL-1:0] ALL_COLLARS =
      MAX_COLLARS_PER_CTRL'((1 << COLLARS_PER_CTRL) - 1);
  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RUNNING = 2'd1;
  localparam logic [1:0] STATE_STOPPED = 2'd2;
  localparam logic [1:0] STATE_DONE = 2'd3;
  localparam int unsigned RESUME_BIT = 8;
  localparam int unsigned READ_COUNT_MAX = 4;
  localparam logic [REG_DATA_W-1:0] DIAG_CTRL_FIELDS = 32'h0000_010F;
  localparam int unsigned MISR_BITS = misr_width(CFG);
  localparam logic [11:0] EXPECT_SPAN = 12'(SIG_EXPECT_STRIDE * MAX_COLLARS_PER_CTRL);

  typedef enum logic [2:0] {
    ACC_IDLE,
    ACC_DECODE,
    ACC_POP,
    ACC_COMMIT,
    ACC_EXPECT_PORT,
    ACC_EXPECT_DATA
  } acc_state_e;

  // ==========================================================================
  // Registers
  // ==========================================================================

  acc_state_e                                           state_q;
  reg_req_t                                             req_q;
  logic                                                 rsp_valid_q;
  reg_rsp_t                                             rsp_q;
  logic        [MAX_COLLARS_PER_CTRL-1:0]               mask_q;
  logic                                                 scramble_q;
  logic                                                 transparent_q;
  logic        [                     4:0]               pair_count_q;
  logic        [                     4:0]               prog_len_q;
  logic        [                    15:0]               diag_stop_q;
  logic        [                     3:0]               diag_ctrl_q;
  logic        [              ELEM_W-1:0]               restart_elem_q;
  logic        [              ADDR_W-1:0]               restart_addr_q;
  logic        [          REG_DATA_W-1:0]               fifo_high_q;
  logic        [MAX_COLLARS_PER_CTRL-1:0][RESULT_W-1:0] results_q;
  sno_repair_t [MAX_COLLARS_PER_CTRL-1:0]               alloc_q;
  logic                                                 commit_wait_q;

  // ==========================================================================
  // Decode
  // ==========================================================================

  logic        [                    11:0]               offset;
  logic                                                 is_pair;
  logic                                                 is_prog;
  logic                                                 is_result;
  logic                                                 is_alloc;
  logic                                                 is_sig_pred;
  logic                                                 is_sig_seen;
  logic        [                    11:0]               sig_pred_offset;
  logic        [                    11:0]               sig_seen_offset;
  logic        [                     3:0]               table_index;
  logic        [                     1:0]               alloc_word;
  logic                                                 config_write;
  logic                                                 diag_write;

  assign offset = {req_q.offset[11:2], 2'b00};
  assign is_pair = (offset >= CTRL_PAIR_BASE) && (offset < CTRL_PAIR_BASE + 12'h040);
  assign is_prog = (offset >= CTRL_PROG_BASE) && (offset < CTRL_PROG_BASE + 12'h040);
  assign is_result = (offset >= CTRL_RESULT_BASE) && (offset < CTRL_RESULT_BASE + 12'h040);
  assign is_alloc = (offset >= CTRL_ALLOC_BASE) && (offset < CTRL_ALLOC_BASE + 12'h100);
  assign sig_pred_offset = offset - CTRL_SIG_PRED_BASE;
  assign sig_seen_offset = offset - CTRL_SIG_SEEN_BASE;
  assign is_sig_pred = (offset >= CTRL_SIG_PRED_BASE) && (sig_pred_offset < SIG_SPAN);
  assign is_sig_seen = (offset >= CTRL_SIG_SEEN_BASE) && (sig_seen_offset < SIG_SPAN);
  assign table_index = is_alloc ? offset[7:4] : offset[5:2];
  assign alloc_word = offset[3:2];
  // SIG_EXPECT entry k, word w at 0x400 + 32k + 4w
  logic                is_expect;
  logic                expect_hit;
  logic [        11:0] expect_offset;
  logic [COLLAR_W-1:0] expect_entry;
  logic [         2:0] expect_word;

  assign expect_offset = offset - CTRL_SIG_EXPECT_BASE;
  assign is_expect = (offset >= CTRL_SIG_EXPECT_BASE) && (expect_offset < EXPECT_SPAN);
  assign expect_entry = expect_offset[8:5];
  assign expect_word = expect_offset[4:2];
  assign expect_hit    = is_expect && (32'(expect_entry) < COLLARS_PER_CTRL) &&
                         (32'(expect_word) <= SIG_EXPECT_VALID_WORD);

  assign config_write = req_q.write &&
                        (is_pair || is_prog || offset == CTRL_MASK || offset == CTRL_SESSION ||
                         offset == CTRL_PAIR_COUNT || offset == CTRL_PROG_LEN ||
                         offset == CTRL_PROG_COMMIT || expect_hit);

  assign diag_write = req_q.write &&
                      (offset == CTRL_DIAG_STOP || offset == CTRL_DIAG_CTRL ||
                       offset == CTRL_RESTART_ELEM || offset == CTRL_RESTART_ADDR);

  assign prog_index_o = table_index;
  assign pair_index_o = table_index;
  assign prog_wdata_o = req_q.wdata;
  assign pair_wdata_o = req_q.wdata;

  // Read view
  logic [REG_DATA_W-1:0] read_data;
  logic                  read_hit;
  logic [           1:0] run_state;

  // Signature words
  // The word tables have a power-of-two size, so the word select never
  // leaves them.
  localparam int unsigned SIG_SLOTS = 8;

  logic [SIG_SLOTS-1:0][REG_DATA_W-1:0] sig_pred_words;
  logic [SIG_SLOTS-1:0][REG_DATA_W-1:0] sig_seen_words;

  assign sig_pred_words = (SIG_SLOTS * REG_DATA_W)'(sig_pred_i);
  assign sig_seen_words = (SIG_SLOTS * REG_DATA_W)'(sig_seen_i);

  // Last signature pass and the expected table
  logic                                 is_sig_last;
  logic [         11:0]                 sig_last_offset;
  logic [SIG_SLOTS-1:0][REG_DATA_W-1:0] sig_last_words;
  logic [SIG_SLOTS-1:0][REG_DATA_W-1:0] expect_words;

  assign sig_last_offset = offset - CTRL_SIG_LAST_BASE;
  assign is_sig_last = (offset >= CTRL_SIG_LAST_BASE) && (sig_last_offset < SIG_SPAN);
  assign sig_last_words = (SIG_SLOTS * REG_DATA_W)'(last_sig_i);
  assign expect_words = (SIG_SLOTS * REG_DATA_W)'(expect_entry_i);

  assign run_state = stopped_i ? STATE_STOPPED :
                     running_i ? STATE_RUNNING : (finished_i ? STATE_DONE : STATE_IDLE);

  always_comb begin
    read_hit  = 1'b1;
    read_data = '0;
    if (is_pair) begin
      read_data = pair_rdata_i;
    end else if (is_prog) begin
      read_data = prog_rdata_i;
    end else if (is_result) begin
      read_data[RESULT_W-1:0] = results_q[table_index];
    end else if (is_alloc) begin
      read_data = repair_word(alloc_q[table_index], alloc_word);
    end else if (is_sig_pred) begin
      read_data = sig_pred_words[sig_pred_offset[4:2]];
    end else if (is_sig_seen) begin
      read_data = sig_seen_words[sig_seen_offset[4:2]];
    end else if (is_sig_last) begin
      read_data = sig_last_words[sig_last_offset[4:2]];
    end else if (is_expect) begin
      // Read through the table port in ACC_EXPECT_DATA
      read_hit = expect_hit;
    end else begin
      unique case (offset)
        CTRL_STATUS: begin
          read_data[1:0]   = run_state;
          read_data[7:4]   = collar_i;
          read_data[11:8]  = session_error_i;
          read_data[13:12] = prog_state_i;
          read_data[16:14] = reject_i;
          read_data[19:17] = transp_rule_i;
          read_data[20]    = transp_ok_i;
          read_data[23:21] = refusal_i;
        end
        CTRL_MASK:           read_data[MAX_COLLARS_PER_CTRL-1:0] = mask_q;
        CTRL_SESSION: begin
          read_data[SESSION_SCRAMBLE]    = scramble_q;
          read_data[SESSION_TRANSPARENT] = transparent_q;
        end
        CTRL_PAIR_COUNT:     read_data[4:0] = pair_count_q;
        CTRL_PROG_LEN:       read_data[4:0] = prog_len_q;
        CTRL_PROG_COMMIT:    read_data = '0;
        CTRL_DIAG_STOP:      read_data[15:0] = diag_stop_q;
        CTRL_DIAG_CTRL:      read_data[3:0] = diag_ctrl_q;
        CTRL_RESTART_ELEM:   read_data[ELEM_W-1:0] = restart_elem_q;
        CTRL_RESTART_ADDR:   read_data[ADDR_W-1:0] = restart_addr_q;
        CTRL_FIFO_COUNT:     read_data[5:0] = fifo_count_i;
        CTRL_FIFO_POP:       read_data = '0;
        CTRL_FIFO_HIGH:      read_data = fifo_high_q;
        CTRL_FAIL_COUNT:     read_data = fail_count_i;
        CTRL_OVERFLOW_COUNT: read_data = overflow_count_i;
        CTRL_POP_COUNT:      read_data = pop_count_i;
        CTRL_RESUME_POINT:   read_data = resume_point_i;
        CTRL_RESUME_ADDR:    read_data = resume_addr_i;
        CTRL_NODE_DROP:      read_data = node_drop_i;
        CTRL_NODE_STALE:     read_data = node_stale_i;
        CTRL_NODE_REPLAY:    read_data = node_replay_i;
        CTRL_SIG_INFO: begin
          read_data[0]     = sig_valid_i;
          read_data[7:4]   = sig_collar_i;
          read_data[11:8]  = sig_pair_i;
          read_data[14:12] = sig_bg_i;
          read_data[23:16] = MISR_WIDTH;
        end
        CTRL_SIG_LAST_INFO: begin
          read_data[0] = last_valid_i;
          read_data[1] = last_mismatch_i;
          read_data[7:4] = last_collar_i;
          read_data[11:8] = last_pair_i;
        end
        default:             read_hit = 1'b0;
      endcase
    end
  end

  // Write checks
  logic read_only;
  logic last_read_only;
  logic value_bad;

  assign last_read_only = offset == CTRL_SIG_LAST_INFO || is_sig_last;

  assign read_only  = is_result || is_alloc || offset == CTRL_STATUS ||
                      (offset >= CTRL_FIFO_COUNT && offset <= CTRL_NODE_REPLAY) ||
                      offset == CTRL_SIG_INFO || is_sig_pred || is_sig_seen;

  always_comb begin
    value_bad = 1'b0;
    unique case (offset)
      CTRL_MASK: value_bad = (req_q.wdata[31:COLLARS_PER_CTRL] != '0);
      CTRL_SESSION: value_bad = (req_q.wdata[31:2] != '0);
      CTRL_PAIR_COUNT:
      value_bad = (req_q.wdata[31:5] != '0) || (req_q.wdata[4:0] == '0) ||
                                   (req_q.wdata[4:0] > 5'd16);
      CTRL_PROG_LEN: value_bad = (req_q.wdata[31:5] != '0) || (req_q.wdata[4:0] > 5'd16);
      CTRL_DIAG_STOP: value_bad = (req_q.wdata[31:16] != '0);
      CTRL_DIAG_CTRL:
      value_bad = ((req_q.wdata & ~DIAG_CTRL_FIELDS) != '0) ||
                                  (req_q.wdata[3:1] > 3'(READ_COUNT_MAX));
      CTRL_RESTART_ELEM: value_bad = (req_q.wdata[31:ELEM_W] != '0);
      CTRL_RESTART_ADDR: value_bad = (req_q.wdata[31:ADDR_W] != '0);
      default: value_bad = 1'b0;
    endcase
    if (is_prog && !prog_word_ok_i) value_bad = 1'b1;
    if (is_pair && !pair_word_ok_i) value_bad = 1'b1;
    if (expect_hit) value_bad = (req_q.wdata & ~expect_mask(expect_word)) != '0;
  end

  // Bits of SIG_EXPECT word w that a write may set: the signature below M,
  // or the valid bit
  function automatic logic [REG_DATA_W-1:0] expect_mask(logic [2:0] word);
    logic [REG_DATA_W-1:0] mask;
    for (int unsigned bit_index = 0; bit_index < REG_DATA_W; bit_index++) begin
      if (32'(word) == SIG_EXPECT_VALID_WORD) mask[bit_index] = bit_index == 0;
      else mask[bit_index] = 32'(word) * REG_DATA_W + bit_index < MISR_BITS;
    end
    return mask;
  endfunction

  // Word 1 of a popped record, with the valid flag on top
  logic [REG_DATA_W-1:0] pop_high;

  always_comb begin
    pop_high                 = '0;
    pop_high[REC_HIGH_W-1:0] = pop_rec_i[FAIL_REC_W-1:REG_DATA_W];
    pop_high[POP_VALID_BIT]  = 1'b1;
  end

  // ==========================================================================
  // Access state machine
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q        <= ACC_IDLE;
      req_q          <= '0;
      rsp_valid_q    <= 1'b0;
      rsp_q          <= '0;
      mask_q         <= ALL_COLLARS;
      scramble_q     <= 1'b1;
      transparent_q  <= 1'b0;
      pair_count_q   <= 5'd1;
      prog_len_q     <= '0;
      diag_stop_q    <= '0;
      diag_ctrl_q    <= '0;
      restart_elem_q <= '0;
      restart_addr_q <= '0;
      fifo_high_q    <= '0;
      prog_we_o      <= 1'b0;
      pair_we_o      <= 1'b0;
      prog_len_we_o  <= 1'b0;
      commit_o       <= 1'b0;
      pop_o          <= 1'b0;
      commit_wait_q  <= 1'b0;
      resume_o       <= 1'b0;
      expect_we_o    <= 1'b0;
    end else begin
      rsp_valid_q   <= 1'b0;
      prog_we_o     <= 1'b0;
      pair_we_o     <= 1'b0;
      prog_len_we_o <= 1'b0;
      commit_o      <= 1'b0;
      pop_o         <= 1'b0;
      resume_o      <= 1'b0;
      expect_we_o   <= 1'b0;

      unique case (state_q)
        ACC_IDLE: begin
          if (reg_req_valid_i) begin
            req_q   <= reg_req_i;
            state_q <= ACC_DECODE;
          end
        end

        ACC_DECODE: begin
          rsp_q.status <= ST_OK;
          rsp_q.rdata  <= '0;
          state_q      <= ACC_IDLE;
          if (!read_hit) begin
            rsp_q.status <= ST_DECODE;
            rsp_valid_q  <= 1'b1;
          end else if (!req_q.write) begin
            if (offset == CTRL_FIFO_POP) begin
              pop_o   <= 1'b1;
              state_q <= ACC_POP;
            end else if (is_expect) begin
              state_q <= ACC_EXPECT_PORT;
            end else begin
              rsp_q.rdata <= read_data;
              rsp_valid_q <= 1'b1;
            end
          end else if (read_only || last_read_only) begin
            rsp_q.status <= ST_ILLEGAL;
            rsp_valid_q  <= 1'b1;
          end else if ((config_write && running_i) || (diag_write && running_i && !stopped_i)) begin
            rsp_q.status <= ST_BUSY;
            rsp_valid_q  <= 1'b1;
          end else if (value_bad) begin
            rsp_q.status <= ST_ILLEGAL;
            rsp_valid_q  <= 1'b1;
          end else begin
            rsp_valid_q <= 1'b1;
            if (is_prog) prog_we_o <= 1'b1;
            if (is_pair) pair_we_o <= 1'b1;
            if (expect_hit) expect_we_o <= 1'b1;
            unique case (offset)
              CTRL_MASK:         mask_q <= req_q.wdata[MAX_COLLARS_PER_CTRL-1:0];
              CTRL_SESSION: begin
                scramble_q    <= req_q.wdata[SESSION_SCRAMBLE];
                transparent_q <= req_q.wdata[SESSION_TRANSPARENT];
              end
              CTRL_PAIR_COUNT:   pair_count_q <= req_q.wdata[4:0];
              CTRL_DIAG_STOP:    diag_stop_q <= req_q.wdata[15:0];
              CTRL_DIAG_CTRL: begin
                diag_ctrl_q <= req_q.wdata[3:0];
                resume_o    <= req_q.wdata[RESUME_BIT] && stopped_i;
              end
              CTRL_RESTART_ELEM: restart_elem_q <= req_q.wdata[ELEM_W-1:0];
              CTRL_RESTART_ADDR: restart_addr_q <= req_q.wdata[ADDR_W-1:0];
              CTRL_PROG_LEN: begin
                prog_len_q    <= req_q.wdata[4:0];
                prog_len_we_o <= 1'b1;
              end
              CTRL_PROG_COMMIT: begin
                commit_o      <= 1'b1;
                commit_wait_q <= 1'b1;
                rsp_valid_q   <= 1'b0;
                state_q       <= ACC_COMMIT;
              end
              default:           ;
            endcase
          end
        end

        ACC_POP: begin
          if (pop_valid_i) begin
            rsp_q.rdata <= pop_hit_i ? pop_rec_i[REG_DATA_W-1:0] : '0;
            fifo_high_q <= pop_hit_i ? pop_high : '0;
            rsp_valid_q <= 1'b1;
            state_q     <= ACC_IDLE;
          end
        end

        // The table port is lent only while no signature compare is pending
        ACC_EXPECT_PORT: begin
          if (!expect_hold_i) state_q <= ACC_EXPECT_DATA;
        end

        ACC_EXPECT_DATA: begin
          if (32'(expect_word) == SIG_EXPECT_VALID_WORD) begin
            rsp_q.rdata <= 32'(expect_valid_i[expect_entry]);
          end else begin
            rsp_q.rdata <= expect_words[expect_word] & expect_mask(expect_word);
          end
          rsp_valid_q <= 1'b1;
          state_q     <= ACC_IDLE;
        end

        ACC_COMMIT: begin
          // Busy rises the cycle after the commit pulse
          commit_wait_q <= 1'b0;
          if (!commit_wait_q && !commit_busy_i) begin
            rsp_valid_q <= 1'b1;
            state_q     <= ACC_IDLE;
          end
        end

        default: state_q <= ACC_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Results and allocations
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      results_q <= '0;
      alloc_q   <= '0;
    end else if (results_clear_i) begin
      results_q <= '0;
      alloc_q   <= '0;
    end else if (result_we_i) begin
      results_q[result_index_i] <= {
        result_i.readback,
        result_i.transparent,
        result_i.held,
        result_i.diagnostic,
        result_i.interact_na,
        result_i.pair_na,
        result_i.error,
        result_i.bira,
        result_i.verdict
      };
      alloc_q[result_index_i] <= result_i.repair;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign expect_re_o       = state_q == ACC_EXPECT_PORT && !expect_hold_i;
  assign expect_entry_o    = expect_entry;
  assign expect_word_o     = expect_word;
  assign expect_wdata_o    = req_q.wdata;
  assign reg_rsp_valid_o   = rsp_valid_q;
  assign reg_rsp_o         = rsp_q;
  assign mask_o            = mask_q;
  assign scramble_en_o     = scramble_q;
  assign transparent_o     = transparent_q;
  assign pair_count_o      = pair_count_q;
  assign prog_len_o        = prog_len_q;
  assign diag_stop_o       = diag_stop_q;
  assign restart_en_o      = diag_ctrl_q[0];
  assign restart_element_o = restart_elem_q;
  assign restart_sweep_o   = restart_addr_q;

  // Repeat-read count R in bits 3:1, where 0 and 1 both mean one read
  assign read_copies_m1_o  = diag_ctrl_q[3:1] > 3'd1 ? 2'(diag_ctrl_q[3:1] - 3'd1) : 2'd0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Signature words fit between their bases
  initial begin
    assert (SIG_WORDS * REG_DATA_W >= MISR_MAX_W && REC_HIGH_W < POP_VALID_BIT &&
            CTRL_SIG_PRED_BASE + SIG_SPAN <= CTRL_SIG_SEEN_BASE)
    else $fatal(1, "sno_ctrl_regs: signature or record words overlap");
  end

  // One request at a time from the node
  assert property (@(posedge clk_i) disable iff (!rst_n_i) reg_req_valid_i |-> state_q == ACC_IDLE)
  else $error("sno_ctrl_regs: request while another is open");

  // Every request answered in time
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
                   reg_req_valid_i |-> ##[1:REG_RSP_MAX] rsp_valid_q)
  else $error("sno_ctrl_regs: request not answered within the bound");
`endif

endmodule
