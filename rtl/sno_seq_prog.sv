// ============================================================================
// sno_seq_prog.sv : program store, pair list and commit checker
// ============================================================================

module sno_seq_prog (
    input  logic                                                       clk_i,
    input  logic                                                       rst_n_i,
    // Program words
    input  logic                                                       prog_we_i,
    input  logic                     [                      3:0]       prog_index_i,
    input  logic                     [                     31:0]       prog_wdata_i,
    output logic                                                       prog_word_ok_o,
    output logic                     [                     31:0]       prog_rdata_o,
    // Pair entries
    input  logic                                                       pair_we_i,
    input  logic                     [                      3:0]       pair_index_i,
    input  logic                     [                     31:0]       pair_wdata_i,
    output logic                                                       pair_word_ok_o,
    output logic                     [                     31:0]       pair_rdata_o,
    // Length, count and commit
    input  logic                     [                      4:0]       prog_len_i,
    input  logic                                                       prog_len_we_i,
    input  logic                     [                      4:0]       pair_count_i,
    input  logic                                                       commit_i,
    output logic                                                       commit_busy_o,
    output sno_pkg::sno_prog_state_e                                   prog_state_o,
    output sno_pkg::sno_reject_e                                       reject_o,
    output logic                                                       needs_program_o,
    // Transparent form and session refusal
    output logic                                                       transp_ok_o,
    output sno_pkg::sno_trule_e                                        transp_rule_o,
    output sno_pkg::sno_refusal_e                                      transp_refusal_o,
    output logic                                                       sig_named_o,
    // Stored state for the sequencer
    output logic                     [sno_pkg::MAX_ELEMENTS-1:0][31:0] prog_o,
    output sno_pkg::sno_pair_word_t  [   sno_pkg::MAX_PAIRS-1:0]       pairs_o,
    output logic                     [sno_pkg::MAX_ELEMENTS-1:0]       prog_left_o,
    output logic                     [      sno_pkg::ELEM_W-1:0]       prog_last_o
);

  import sno_pkg::*;

  // A pair word with a reserved bit set is refused, so only its fields are
  // stored and the reserved bits read as zero.
  typedef struct packed {
    logic       main_b;
    logic       col_fast;
    logic [3:0] intra_k;
    logic [2:0] bg;
    logic [2:0] alg;
  } pair_fields_t;

  localparam pair_fields_t PAIR_RESET = '{alg: 3'(ALG_MATS_PLUS), default: '0};

  function automatic sno_pair_word_t pair_word(pair_fields_t fields);
    sno_pair_word_t word;
    word          = '0;
    word.main_b   = fields.main_b;
    word.col_fast = fields.col_fast;
    word.intra_k  = fields.intra_k;
    word.bg       = fields.bg;
    word.alg      = fields.alg;
    return word;
  endfunction

  // ==========================================================================
  // Word legality
  // ==========================================================================

  sno_march_word_t wdata_march;
  sno_pause_word_t wdata_pause;
  sno_pair_word_t  wdata_pair;

  assign wdata_march = sno_march_word_t'(prog_wdata_i);
  assign wdata_pause = sno_pause_word_t'(prog_wdata_i);
  assign wdata_pair  = sno_pair_word_t'(pair_wdata_i);

  always_comb begin
    case (wdata_march.kind)
      ELEM_MARCH: prog_word_ok_o = wdata_march.dir != 2'd3 && wdata_march.reserved == '0;
      ELEM_PAUSE: prog_word_ok_o = wdata_pause.reserved == '0;
      default:    prog_word_ok_o = 1'b0;
    endcase
  end

  // A signature pair has no background and no order of its own.
  logic pair_fields_ok;

  assign pair_fields_ok = wdata_pair.alg == ALG_SIGNATURE ?
      wdata_pair.bg == '0 && wdata_pair.intra_k == '0 && !wdata_pair.col_fast :
      wdata_pair.alg <= ALG_BWE && wdata_pair.bg <= BG_INTRA && wdata_pair.intra_k <= 4'(INTRA_MAX);
  assign pair_word_ok_o = wdata_pair.reserved_high == '0 && !wdata_pair.reserved_bg &&
      !wdata_pair.reserved_alg && pair_fields_ok;

  // Only the reserved bits are tested here.
  logic unused_wdata_fields;

  assign unused_wdata_fields = ^{
          wdata_march.port_interact,
          wdata_march.repeat_m1,
          wdata_march.ops_m1,
          wdata_march.ops,
          wdata_pause.kind,
          wdata_pause.cycles_m1
      };

  // ==========================================================================
  // Storage
  // ==========================================================================

  logic         [MAX_ELEMENTS-1:0][31:0] prog_q;
  pair_fields_t [   MAX_PAIRS-1:0]       pair_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      prog_q <= '0;
    end else if (prog_we_i && prog_word_ok_o) begin
      prog_q[prog_index_i] <= prog_wdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pair_q    <= '0;
      pair_q[0] <= PAIR_RESET;
    end else if (pair_we_i && pair_word_ok_o) begin
      pair_q[pair_index_i].main_b   <= wdata_pair.main_b;
      pair_q[pair_index_i].col_fast <= wdata_pair.col_fast;
      pair_q[pair_index_i].intra_k  <= wdata_pair.intra_k;
      pair_q[pair_index_i].bg       <= wdata_pair.bg;
      pair_q[pair_index_i].alg      <= wdata_pair.alg;
    end
  end

  assign prog_rdata_o = prog_q[prog_index_i];
  assign pair_rdata_o = pair_word(pair_q[pair_index_i]);
  assign prog_o       = prog_q;

  always_comb begin
    for (int unsigned p = 0; p < MAX_PAIRS; p++) pairs_o[p] = pair_word(pair_q[p]);
  end

  // Pairs in use
  always_comb begin
    needs_program_o = 1'b0;
    sig_named_o     = 1'b0;
    for (int unsigned p = 0; p < MAX_PAIRS; p++) begin
      if ((PAIR_W + 1)'(p) < pair_count_i && pairs_o[p].alg == ALG_USER) needs_program_o = 1'b1;
      if ((PAIR_W + 1)'(p) < pair_count_i && pairs_o[p].alg == ALG_SIGNATURE) sig_named_o = 1'b1;
    end
  end

  // ==========================================================================
  // Commit checker
  // ==========================================================================

  // One pass of an operation list from a known cell value
  function automatic logic pass_value(logic [OPIDX_W-1:0] ops_m1, sno_op_e [MAX_OPS-1:0] ops,
                                      logic value_in);
    logic value;
    value = value_in;
    for (int unsigned i = 0; i < MAX_OPS; i++) begin
      if (OPIDX_W'(i) <= ops_m1 && ops[i][1]) value = ops[i][0];
    end
    return value;
  endfunction

  function automatic logic pass_read_bad(logic [OPIDX_W-1:0] ops_m1, sno_op_e [MAX_OPS-1:0] ops,
                                         logic value_in);
    logic value;
    logic bad;
    value = value_in;
    bad   = 1'b0;
    for (int unsigned i = 0; i < MAX_OPS; i++) begin
      if (OPIDX_W'(i) <= ops_m1) begin
        if (ops[i][1]) value = ops[i][0];
        else if (ops[i][0] != value) bad = 1'b1;
      end
    end
    return bad;
  endfunction

  // Reads and writes among the operations of one pass
  function automatic logic [1:0] op_kinds(logic [OPIDX_W-1:0] ops_m1, sno_op_e [MAX_OPS-1:0] ops);
    logic has_read;
    logic has_write;
    has_read  = 1'b0;
    has_write = 1'b0;
    for (int unsigned i = 0; i < MAX_OPS; i++) begin
      if (OPIDX_W'(i) <= ops_m1) begin
        if (ops[i][1]) has_write = 1'b1;
        else has_read = 1'b1;
      end
    end
    return {has_read, has_write};
  endfunction

  typedef enum logic {
    CHECK_IDLE,
    CHECK_RUN
  } check_state_e;

  check_state_e                       check_state_q;
  logic            [      ELEM_W-1:0] check_index_q;
  logic                               check_value_q;
  logic                               read_bad_q;
  logic                               word_bad_q;
  logic            [MAX_ELEMENTS-1:0] left_q;
  logic            [      ELEM_W-1:0] last_march_q;
  sno_prog_state_e                    state_q;
  sno_reject_e                        reject_q;
  logic                               all_writes_bad_q;
  logic                               read_first_bad_q;
  logic                               interact_bad_q;
  logic                               read_after_q;
  logic                               last_writes_q;
  logic                               transp_ok_q;
  sno_trule_e                         transp_rule_q;

  logic                               program_changed;
  logic                               length_bad;
  logic                               first_bad;
  logic                               check_last;
  sno_march_word_t                    check_word;
  logic                               unused_check_fields;
  logic                               first_value;
  logic                               element_march;
  logic                               element_pause;
  logic                               element_read_bad;
  logic                               element_value;

  assign program_changed = (prog_we_i && prog_word_ok_o) || prog_len_we_i;
  assign length_bad = prog_len_i == '0 || prog_len_i > 5'(MAX_ELEMENTS);
  assign first_bad = check_word.kind != ELEM_MARCH || !check_word.ops[0][1];
  assign unused_check_fields = ^{check_word.dir, check_word.port_interact, check_word.reserved};
  assign check_word = sno_march_word_t'(prog_q[check_index_q]);
  assign check_last = {1'b0, check_index_q} == prog_len_i - 5'd1;
  assign element_march = check_word.kind == ELEM_MARCH;
  assign element_pause = check_word.kind == ELEM_PAUSE;

  // A second pass starts from the value the first one left, and any further
  // pass repeats the second.
  assign first_value = pass_value(check_word.ops_m1, check_word.ops, check_value_q);
  assign element_read_bad = element_march && (pass_read_bad(
      check_word.ops_m1, check_word.ops, check_value_q
  ) || (check_word.repeat_m1 != '0 && pass_read_bad(
      check_word.ops_m1, check_word.ops, first_value
  )));
  assign element_value = element_march ? first_value : check_value_q;

  // ==========================================================================
  // Transparent rules
  // ==========================================================================

  // Rule flags, gathered on the commit walk
  logic       element_reads;
  logic       element_writes;
  logic       later_march;
  logic       p0;
  logic       all_writes_bad;
  logic       read_first_bad;
  logic       interact_bad;
  logic       restore_bad;
  logic       read_after;
  logic       last_writes;
  sno_trule_e rule;

  assign {element_reads, element_writes} = op_kinds(check_word.ops_m1, check_word.ops);
  assign later_march = element_march && check_index_q != '0;
  assign p0 = check_index_q == '0 ? element_value : left_q[0];

  assign all_writes_bad = all_writes_bad_q || (check_index_q == '0 && element_reads);
  assign read_first_bad = read_first_bad_q || (later_march && check_word.ops[0][1]);
  assign interact_bad = interact_bad_q || (element_march && check_word.port_interact);
  assign restore_bad = element_value != p0;
  assign read_after = read_after_q || (later_march && element_reads);
  assign last_writes = element_march ? element_writes : last_writes_q;

  always_comb begin
    if (all_writes_bad) rule = TRULE_FIRST;
    else if (read_first_bad) rule = TRULE_READ_FIRST;
    else if (interact_bad) rule = TRULE_INTERACT;
    else if (restore_bad) rule = TRULE_RESTORE;
    else if (!read_after) rule = TRULE_READ_AFTER;
    else if (last_writes) rule = TRULE_LAST_READS;
    else rule = TRULE_NONE;
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      all_writes_bad_q <= 1'b0;
      read_first_bad_q <= 1'b0;
      interact_bad_q   <= 1'b0;
      read_after_q     <= 1'b0;
      last_writes_q    <= 1'b0;
    end else if (check_state_q == CHECK_IDLE) begin
      all_writes_bad_q <= 1'b0;
      read_first_bad_q <= 1'b0;
      interact_bad_q   <= 1'b0;
      read_after_q     <= 1'b0;
      last_writes_q    <= 1'b0;
    end else begin
      all_writes_bad_q <= all_writes_bad;
      read_first_bad_q <= read_first_bad;
      interact_bad_q   <= interact_bad;
      read_after_q     <= read_after;
      last_writes_q    <= last_writes;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      check_state_q <= CHECK_IDLE;
      check_index_q <= '0;
      check_value_q <= 1'b0;
      read_bad_q    <= 1'b0;
      word_bad_q    <= 1'b0;
      left_q        <= '0;
      last_march_q  <= '0;
      state_q       <= PROG_EMPTY;
      reject_q      <= REJECT_NONE;
      transp_ok_q   <= 1'b0;
      transp_rule_q <= TRULE_NONE;
    end else if (program_changed) begin
      check_state_q <= CHECK_IDLE;
      state_q       <= PROG_EMPTY;
      reject_q      <= REJECT_NONE;
      transp_ok_q   <= 1'b0;
      transp_rule_q <= TRULE_NONE;
    end else if (check_state_q == CHECK_IDLE) begin
      if (commit_i) begin
        check_state_q <= CHECK_RUN;
        check_index_q <= '0;
        check_value_q <= 1'b0;
        read_bad_q    <= 1'b0;
        word_bad_q    <= 1'b0;
      end
    end else begin
      check_index_q <= check_index_q + ELEM_W'(1);
      check_value_q <= element_value;
      read_bad_q    <= read_bad_q || element_read_bad;
      word_bad_q    <= word_bad_q || !(element_march || element_pause);
      left_q[check_index_q] <= element_value;
      if (element_march) last_march_q <= check_index_q;

      if (check_index_q == '0 && (length_bad || first_bad)) begin
        check_state_q <= CHECK_IDLE;
        state_q       <= PROG_REJECTED;
        reject_q      <= length_bad ? REJECT_LENGTH : REJECT_FIRST;
        transp_ok_q   <= 1'b0;
        transp_rule_q <= TRULE_NONE;
      end else if (check_last) begin
        check_state_q <= CHECK_IDLE;
        transp_ok_q   <= 1'b0;
        transp_rule_q <= TRULE_NONE;
        if (read_bad_q || element_read_bad) begin
          state_q  <= PROG_REJECTED;
          reject_q <= REJECT_READ_VALUE;
        end else if (word_bad_q || !(element_march || element_pause)) begin
          state_q  <= PROG_REJECTED;
          reject_q <= REJECT_WORD;
        end else begin
          state_q       <= PROG_COMMITTED;
          reject_q      <= REJECT_NONE;
          transp_ok_q   <= rule == TRULE_NONE;
          transp_rule_q <= rule;
        end
      end
    end
  end

  // Session refusal, from the pairs in use
  logic refuse_algorithm;
  logic refuse_background;

  always_comb begin
    refuse_algorithm  = 1'b0;
    refuse_background = 1'b0;
    for (int unsigned p = 0; p < MAX_PAIRS; p++) begin
      // A signature pair is its own transparent form and has no background.
      if ((PAIR_W + 1)'(p) < pair_count_i && pairs_o[p].alg != ALG_SIGNATURE) begin
        if (pairs_o[p].alg >= ALG_BWE ||
            (pairs_o[p].alg == ALG_USER && !(state_q == PROG_COMMITTED && transp_ok_q))) begin
          refuse_algorithm = 1'b1;
        end
        if (!(pairs_o[p].bg == BG_SOLID || (pairs_o[p].bg == BG_INTRA && pairs_o[p].intra_k != '0 &&
                                             pairs_o[p].intra_k <= 4'(INTRA_MAX)))) begin
          refuse_background = 1'b1;
        end
      end
    end
  end

  assign transp_refusal_o = refuse_algorithm ? REFUSE_ALGORITHM :
      refuse_background ? REFUSE_BACKGROUND : REFUSE_NONE;

  assign commit_busy_o = commit_i || check_state_q == CHECK_RUN;
  assign prog_state_o = state_q;
  assign reject_o = reject_q;
  assign prog_left_o = left_q;
  assign prog_last_o = last_march_q;
  assign transp_ok_o = transp_ok_q;
  assign transp_rule_o = transp_rule_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_check_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      check_state_q == CHECK_RUN |-> check_index_q < ELEM_W'(MAX_ELEMENTS - 1) || check_last);
  a_commit_answer :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      commit_i && !program_changed |-> ##[1:MAX_ELEMENTS+1] !commit_busy_o);
  a_committed_program_legal :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      state_q == PROG_COMMITTED |-> !length_bad);
  a_transp_only_committed :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      state_q != PROG_COMMITTED |-> !transp_ok_q && transp_rule_q == TRULE_NONE);
  a_transp_one_answer :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      transp_ok_q |-> transp_rule_q == TRULE_NONE);
  a_signature_pair_plain :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      pair_we_i && pair_word_ok_o && wdata_pair.alg == ALG_SIGNATURE |->
      wdata_pair.bg == '0 && wdata_pair.intra_k == '0 && !wdata_pair.col_fast);
  a_stored_alg_known :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
      pairs_o[pair_index_i].alg <= ALG_SIGNATURE);
`endif

endmodule
