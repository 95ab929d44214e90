// ============================================================================
// M07_seq.sv : sequencer driven as its controller drives it
// ============================================================================

module M07_seq
  import sno_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_n_i,
    // Program words
    input  logic                      prog_we_i,
    input  logic     [           3:0] prog_index_i,
    input  logic     [          31:0] prog_wdata_i,
    output logic                      prog_word_ok_o,
    output logic     [          31:0] prog_rdata_o,
    // Pair entries
    input  logic                      pair_we_i,
    input  logic     [           3:0] pair_index_i,
    input  logic     [          31:0] pair_wdata_i,
    output logic                      pair_word_ok_o,
    output logic     [          31:0] pair_rdata_o,
    // Length, count and commit
    input  logic     [           4:0] prog_len_i,
    input  logic                      prog_len_we_i,
    input  logic     [           4:0] pair_count_i,
    input  logic                      commit_i,
    output logic                      commit_busy_o,
    output sno_prog_state_e           prog_state_o,
    output sno_reject_e               reject_o,
    output logic                      needs_program_o,
    output logic                      transp_ok_o,
    output sno_trule_e                transp_rule_o,
    output sno_refusal_e              transp_refusal_o,
    output logic                      sig_named_o,
    // Run control
    input  logic                      collar_start_i,
    input  logic     [  COLLAR_W-1:0] collar_i,
    input  logic                      scramble_en_i,
    input  logic                      hold_i,
    input  logic                      abort_i,
    input  logic                      transparent_i,
    input  logic                      sig_valid_i,
    output logic                      restore_o,
    // Diagnosis
    input  logic     [           1:0] read_copies_m1_i,
    input  logic                      restart_i,
    input  logic     [    ELEM_W-1:0] restart_element_i,
    input  logic     [    ADDR_W-1:0] restart_sweep_i,
    // Issued operation
    output sno_seq_op_t               op_o,
    output logic     [    ADDR_W-1:0] op_sweep_o,
    output logic                      op_check_o,
    output logic                      op_bira_o,
    output logic                      op_first_o,
    output logic                      op_last_o,
    output logic                      done_o,
    output logic                      busy_o,
    output logic                      pair_na_o,
    output logic                      interact_na_o,
    // Resume point
    output logic     [    PAIR_W-1:0] resume_pair_o,
    output logic     [    ELEM_W-1:0] resume_element_o,
    output logic     [  REPEAT_W-1:0] resume_repeat_o,
    output logic     [   OPIDX_W-1:0] resume_op_o,
    output logic     [    ADDR_W-1:0] resume_sweep_o
);

  // The controller registers the collar start out of RUN_OWN or RUN_APPLY
  // and the sequencer abort out of RUN_TEST only, so the two are never high
  // together.
  sno_seq u_seq (
      .abort_i(abort_i && !collar_start_i),
      .*
  );

endmodule
