// ============================================================================
// sno_cmp_sig.sv : comparator MISR, signature compare and registers
// ============================================================================

module sno_cmp_sig
  import sno_pkg::*;
#(
    parameter int unsigned MISR_W = 32
) (
    input  logic                       clk_i,
    input  logic                       rst_n_i,
    input  logic                       clear_i,
    // Read in the compare stage (S5+RL)
    input  logic                       read_i,
    input  sno_pass_e                  pass_i,
    input  logic                       signature_i,
    input  logic                       pass_first_i,
    input  logic                       pass_last_i,
    input  logic      [    MISR_W-1:0] word_i,
    // Compare (S6+RL)
    input  logic      [    MISR_W-1:0] expected_i,
    input  logic      [  COLLAR_W-1:0] collar_i,
    input  logic      [    PAIR_W-1:0] pair_i,
    input  sno_bg_e                    bg_i,
    output logic                       compare_o,
    output logic                       mismatch_o,
    output logic                       pass_end_o,
    // First mismatch since the clear
    output logic                       sig_valid_o,
    output logic      [  COLLAR_W-1:0] sig_collar_o,
    output logic      [    PAIR_W-1:0] sig_pair_o,
    output sno_bg_e                    sig_bg_o,
    output logic      [MISR_MAX_W-1:0] sig_pred_o,
    output logic      [MISR_MAX_W-1:0] sig_seen_o,
    // Last compared signature pass
    output logic                       last_valid_o,
    output logic                       last_mismatch_o,
    output logic      [  COLLAR_W-1:0] last_collar_o,
    output logic      [    PAIR_W-1:0] last_pair_o,
    output logic      [MISR_MAX_W-1:0] last_sig_o
);

  // ==========================================================================
  // Compaction
  // ==========================================================================

  logic              shift;
  logic [MISR_W-1:0] signature;
  logic              predict_end_q;
  logic              test_end_q;
  logic              pass_end_q;

  // The word is shifted in from the syndrome stage without a register of its
  // own, because the XOR level it adds matches the group OR beside it.
  assign shift = read_i && (pass_i == PASS_PREDICT || pass_i == PASS_TEST || signature_i);

  sno_misr #(
      .WIDTH(MISR_W)
  ) u_misr (
      .clk_i  (clk_i),
      .rst_n_i(rst_n_i),
      .clear_i(shift && pass_first_i),
      .shift_i(shift),
      .data_i (word_i),
      .sig_o  (signature)
  );

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      predict_end_q <= 1'b0;
      test_end_q    <= 1'b0;
      pass_end_q    <= 1'b0;
    end else begin
      predict_end_q <= shift && pass_last_i && pass_i == PASS_PREDICT;
      test_end_q    <= shift && pass_last_i && pass_i == PASS_TEST;
      pass_end_q    <= shift && pass_last_i && signature_i;
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================

  // A transparent test pass is compared with its prediction pass and a
  // signature pass with the expected value.
  logic [MISR_W-1:0] predicted_q;
  logic [MISR_W-1:0] reference;
  logic              mismatch;

  assign reference = pass_end_q ? expected_i : predicted_q;
  assign compare_o = test_end_q || pass_end_q;
  assign mismatch  = compare_o && (signature != reference);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      predicted_q <= '0;
    end else if (predict_end_q) begin
      predicted_q <= signature;
    end
  end

  assign mismatch_o = mismatch;
  assign pass_end_o = pass_end_q;

  // ==========================================================================
  // First mismatch
  // ==========================================================================

  logic                   first_valid_q;
  logic    [  MISR_W-1:0] first_pred_q;
  logic    [  MISR_W-1:0] first_seen_q;
  logic    [COLLAR_W-1:0] first_collar_q;
  logic    [  PAIR_W-1:0] first_pair_q;
  sno_bg_e                first_bg_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      first_valid_q  <= 1'b0;
      first_pred_q   <= '0;
      first_seen_q   <= '0;
      first_collar_q <= '0;
      first_pair_q   <= '0;
      first_bg_q     <= BG_SOLID;
    end else if (clear_i) begin
      first_valid_q  <= 1'b0;
      first_pred_q   <= '0;
      first_seen_q   <= '0;
      first_collar_q <= '0;
      first_pair_q   <= '0;
      first_bg_q     <= BG_SOLID;
    end else if (mismatch && !first_valid_q) begin
      first_valid_q  <= 1'b1;
      first_pred_q   <= reference;
      first_seen_q   <= signature;
      first_collar_q <= collar_i;
      first_pair_q   <= pair_i;
      first_bg_q     <= pass_end_q ? BG_SOLID : bg_i;
    end
  end

  assign sig_valid_o  = first_valid_q;
  assign sig_collar_o = first_collar_q;
  assign sig_pair_o   = first_pair_q;
  assign sig_bg_o     = first_bg_q;
  assign sig_pred_o   = MISR_MAX_W'(first_pred_q);
  assign sig_seen_o   = MISR_MAX_W'(first_seen_q);

  // ==========================================================================
  // Last signature pass
  // ==========================================================================

  logic                last_valid_q;
  logic                last_mismatch_q;
  logic [COLLAR_W-1:0] last_collar_q;
  logic [  PAIR_W-1:0] last_pair_q;
  logic [  MISR_W-1:0] last_sig_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      last_valid_q    <= 1'b0;
      last_mismatch_q <= 1'b0;
      last_collar_q   <= '0;
      last_pair_q     <= '0;
      last_sig_q      <= '0;
    end else if (clear_i) begin
      last_valid_q    <= 1'b0;
      last_mismatch_q <= 1'b0;
      last_collar_q   <= '0;
      last_pair_q     <= '0;
      last_sig_q      <= '0;
    end else if (pass_end_q) begin
      last_valid_q    <= 1'b1;
      last_mismatch_q <= mismatch;
      last_collar_q   <= collar_i;
      last_pair_q     <= pair_i;
      last_sig_q      <= signature;
    end
  end

  assign last_valid_o    = last_valid_q;
  assign last_mismatch_o = last_mismatch_q;
  assign last_collar_o   = last_collar_q;
  assign last_pair_o     = last_pair_q;
  assign last_sig_o      = MISR_MAX_W'(last_sig_q);

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // A pass is open from its first read to its compare, so a compare closes
  // exactly one pass and a pass cut off before its last read compares
  // nothing.
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      open_q <= 1'b0;
    end else if (shift && signature_i) begin
      open_q <= !pass_last_i;
    end
  end

  signature_pass_opened :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    shift && signature_i && !pass_first_i |-> open_q);

  signature_compare_once :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    shift && signature_i && pass_last_i |-> pass_first_i || open_q);

  signature_pass_alone :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !(test_end_q && pass_end_q));

  last_kept :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !clear_i && !pass_end_q |=> $stable(
      {last_valid_q, last_mismatch_q, last_collar_q, last_pair_q, last_sig_q}
  ));

  first_kept :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    first_valid_q && !clear_i |=> first_valid_q && $stable(
      {first_pred_q, first_seen_q, first_collar_q, first_pair_q, first_bg_q}
  ));
`endif

endmodule
