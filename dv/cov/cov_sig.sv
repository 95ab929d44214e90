// ============================================================================
// cov_sig.sv : signature passes, compares, refusals and stops
// ============================================================================

// ============================================================================
// Sequencer: passes, breaks, skipped pairs and pair words
// ============================================================================

module cov_sig_seq
  import sno_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_n_i,
    input logic                            collar_start_i,
    input sno_port_type_e                  port_type_i,
    input logic           [     LAT_W-1:0] latency_i,
    input logic                            transparent_i,
    input logic                            sig_valid_i,
    input logic                            sig_named_o,
    input logic                            pair_we_i,
    input logic           [REG_DATA_W-1:0] pair_wdata_i,
    input logic                            pair_word_ok_o,
    input logic                            hold_i,
    input logic                            abort_i,
    input sno_seq_op_t                     op_o
);

  typedef enum logic {
    BREAK_PAUSED,
    BREAK_ABORTED
  } break_e;

  typedef enum logic [1:0] {
    FIELD_BACKGROUND,
    FIELD_INTRA_WORD,
    FIELD_ORDER,
    FIELD_OTHER
  } field_e;

  logic           pass_first;
  logic           pass_last;
  logic           open_q;
  logic           open;
  logic           hold_q;
  logic           rom;
  logic           skipped;
  sno_pair_word_t word;
  field_e         field;

  assign rom        = port_type_i == PORT_ROM;
  assign pass_first = op_o.valid && op_o.signature && op_o.pass_first;
  assign pass_last  = op_o.valid && op_o.signature && op_o.pass_last;

  // A pass is open from its first read to its last. The read on op_o left
  // issue a cycle before a hold or abort arrived, so it counts as issued.
  assign open       = (open_q || pass_first) && !pass_last;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      open_q <= 1'b0;
      hold_q <= 1'b0;
    end else begin
      open_q <= open && !abort_i && !collar_start_i;
      hold_q <= hold_i;
    end
  end

  // A SIGNATURE pair below PAIR_COUNT on a collar that is not a ROM, in a
  // transparent session with the entry not valid. A pair that is also on
  // port B of a single-port collar is skipped for both reasons.
  assign skipped = collar_start_i && !abort_i && transparent_i && !rom && sig_named_o && !sig_valid_i;

  // First field of a refused SIGNATURE word that breaks the rule
  assign word = sno_pair_word_t'(pair_wdata_i);

  always_comb begin
    if (word.bg != '0) field = FIELD_BACKGROUND;
    else if (word.intra_k != '0) field = FIELD_INTRA_WORD;
    else if (word.col_fast) field = FIELD_ORDER;
    else field = FIELD_OTHER;
  end

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  covergroup cg_sig_pass with function sample (
      logic rom_pass, sno_port_type_e port, logic [LAT_W-1:0] latency
  );
    cp_kind: coverpoint rom_pass {bins signature_pair = {1'b0}; bins rom = {1'b1};}
    cp_port_type: coverpoint port {
      bins single_port = {PORT_SP};
      bins two_port = {PORT_2P};
      bins dual_port = {PORT_DP};
      bins rom = {PORT_ROM};
    }
    cp_latency: coverpoint latency {bins rl1 = {2'd1}; bins rl2 = {2'd2}; bins rl3 = {2'd3};}
  endgroup

  covergroup cg_sig_break with function sample (logic rom_pass, break_e kind);
    cp_kind: coverpoint rom_pass {bins signature_pair = {1'b0}; bins rom = {1'b1};}
    cp_break: coverpoint kind {bins paused = {BREAK_PAUSED}; bins aborted = {BREAK_ABORTED};}
    x_kind_break: cross cp_kind, cp_break;
  endgroup

  covergroup cg_sig_skip with function sample (logic entry_invalid);
    cp_not_valid: coverpoint entry_invalid {bins skipped = {1'b1};}
  endgroup

  covergroup cg_sig_word with function sample (field_e refused_field);
    cp_field: coverpoint refused_field {
      bins background = {FIELD_BACKGROUND};
      bins intra_word = {FIELD_INTRA_WORD};
      bins order = {FIELD_ORDER};
    }
  endgroup

  cg_sig_pass  sig_pass = new();
  cg_sig_break sig_break = new();
  cg_sig_skip  sig_skip = new();
  cg_sig_word  sig_word = new();

  // A hold counts once, on its first cycle inside the pass
  always_ff @(posedge clk_i) begin
    if (rst_n_i && pass_first) sig_pass.sample(rom, port_type_i, latency_i);
    if (rst_n_i && open && hold_i && !hold_q) sig_break.sample(rom, BREAK_PAUSED);
    if (rst_n_i && open && abort_i) sig_break.sample(rom, BREAK_ABORTED);
    if (rst_n_i && skipped) sig_skip.sample(1'b1);
    if (rst_n_i && pair_we_i && !pair_word_ok_o && word.alg == 3'(ALG_SIGNATURE)) begin
      sig_word.sample(field);
    end
  end

  // A covergroup left with no sample() call after optimization is freed, and
  // its bins are then written from freed memory. Reading each handle keeps it.
  final begin
    if (sig_pass == null || sig_break == null || sig_skip == null || sig_word == null) begin
      $error("cov_sig_seq: covergroup lost");
    end
  end

endmodule

// ============================================================================
// Comparator: signature compares
// ============================================================================

module cov_sig_cmp (
    input logic clk_i,
    input logic rst_n_i,
    input logic pass_end_o,
    input logic mismatch_o
);

  covergroup cg_sig_compare with function sample (logic mismatch);
    cp_result: coverpoint mismatch {bins completed = {1'b0}; bins failed = {1'b1};}
  endgroup

  cg_sig_compare sig_compare = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && pass_end_o) sig_compare.sample(mismatch_o);
  end

  final begin
    if (sig_compare == null) $error("cov_sig_cmp: covergroup lost");
  end

endmodule

// ============================================================================
// Run control: refused sessions and stops
// ============================================================================

module cov_sig_run
  import sno_pkg::*;
(
    input logic         clk_i,
    input logic         rst_n_i,
    input sno_refusal_e refusal_o,
    input sno_sb_up_t   sb_up_o,
    input logic         sb_up_ready_i,
    input logic         rom_i,
    input logic         stop_hit_i
);

  logic done_up;

  assign done_up = sb_up_o.valid && sb_up_ready_i && sb_up_o.kind == SB_DONE;

  // ==========================================================================
  // Covergroups
  // ==========================================================================

  // An in-field START is refused as not transparent before SIGNATURE is
  // looked at, but STATUS still names SIGNATURE.
  covergroup cg_sig_session with function sample (logic infield);
    cp_refused: coverpoint infield {bins normal = {1'b0}; bins infield = {1'b1};}
  endgroup

  // The signature record is the only fail a ROM collar makes, so a stop
  // reached on a ROM collar was reached by it.
  covergroup cg_sig_stop with function sample (logic stopped);
    cp_record: coverpoint stopped {bins signature_record = {1'b1};}
  endgroup

  cg_sig_session sig_session = new();
  cg_sig_stop    sig_stop = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && done_up && refusal_o == REFUSE_SIGNATURE) begin
      sig_session.sample(sb_up_o.result.error == ERR_NOT_TRANSPARENT);
    end
    if (rst_n_i && stop_hit_i && rom_i) sig_stop.sample(1'b1);
  end

  final begin
    if (sig_session == null || sig_stop == null) $error("cov_sig_run: covergroup lost");
  end

endmodule

// ============================================================================
// Registers: SIG_EXPECT writes
// ============================================================================

module cov_sig_regs
  import sno_pkg::*;
(
    input logic         clk_i,
    input logic         rst_n_i,
    input logic         reg_req_valid_i,
    input sno_reg_req_t reg_req_i,
    input logic         reg_rsp_valid_o,
    input sno_acc_rsp_t reg_rsp_o
);

  localparam logic [11:0] EXPECT_END = 12'(32'(CTRL_SIG_EXPECT_BASE) +
                                           SIG_EXPECT_STRIDE * MAX_COLLARS_PER_CTRL);

  // The node sends the next request only after the answer to the last one.
  // An entry or word outside the table answers DECODE, which has no bin.
  logic expect_write_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      expect_write_q <= 1'b0;
    end else if (reg_req_valid_i) begin
      expect_write_q <= reg_req_i.write && reg_req_i.offset >= CTRL_SIG_EXPECT_BASE &&
                        reg_req_i.offset < EXPECT_END;
    end
  end

  covergroup cg_sig_expect with function sample (sno_status_e status);
    cp_status: coverpoint status {
      bins written = {ST_OK}; bins busy = {ST_BUSY}; bins illegal = {ST_ILLEGAL};
    }
  endgroup

  cg_sig_expect sig_expect = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && reg_rsp_valid_o && expect_write_q) sig_expect.sample(reg_rsp_o.status);
  end

  final begin
    if (sig_expect == null) $error("cov_sig_regs: covergroup lost");
  end

endmodule
