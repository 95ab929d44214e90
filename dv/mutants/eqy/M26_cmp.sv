// ============================================================================
// M26_cmp.sv : every comparator of one build, side by side
// ============================================================================

`ifndef M26_CFG
`define M26_CFG SNO_CFG_DEFAULT
`endif

module M26_cmp
  import sno_pkg::*;
#(
    parameter sno_cfg_t    CFG      = `M26_CFG,
    parameter int unsigned NUM_CTRL = int'(CFG.num_ctrl)
) (
    input  logic                         clk_i,
    input  logic                         rst_n_i,
    input  logic          [NUM_CTRL-1:0] clear_i,
    input  logic          [NUM_CTRL-1:0] collar_start_i,
    input  logic          [NUM_CTRL-1:0] [COLLAR_W-1:0] collar_i,
    input  sno_seq_op_t   [NUM_CTRL-1:0] issue_i,
    input  sno_tbus_rsp_t [NUM_CTRL-1:0] tbus_rsp_i,
    input  logic          [NUM_CTRL-1:0] issue_check_i,
    input  logic          [NUM_CTRL-1:0] issue_first_i,
    input  logic          [NUM_CTRL-1:0] issue_last_i,
    input  logic          [NUM_CTRL-1:0] pop_i,
    output logic          [NUM_CTRL-1:0] pop_valid_o,
    output sno_fail_rec_t [NUM_CTRL-1:0] pop_rec_o,
    output logic          [NUM_CTRL-1:0] pop_hit_o,
    output logic          [NUM_CTRL-1:0] [5:0] fifo_count_o,
    output logic          [NUM_CTRL-1:0] [COUNT_W-1:0] fail_count_o,
    output logic          [NUM_CTRL-1:0] [COUNT_W-1:0] overflow_count_o,
    output logic          [NUM_CTRL-1:0] [COUNT_W-1:0] pop_count_o,
    output logic          [NUM_CTRL-1:0] fail_valid_o,
    output sno_fail_rec_t [NUM_CTRL-1:0] fail_rec_o,
    output logic          [NUM_CTRL-1:0] [DATA_W-1:0] fail_syndrome_o,
    output logic          [NUM_CTRL-1:0] busy_o,
    output logic          [NUM_CTRL-1:0] fail_seen_o
);

  for (genvar c = 0; c < NUM_CTRL; c++) begin : g_ctrl
    sno_cmp #(
        .CFG(CFG),
        .IDX(c)
    ) u_cmp (
        .clk_i           (clk_i),
        .rst_n_i         (rst_n_i),
        .clear_i         (clear_i[c]),
        .collar_start_i  (collar_start_i[c]),
        .collar_i        (collar_i[c]),
        .issue_i         (issue_i[c]),
        .tbus_rsp_i      (tbus_rsp_i[c]),
        .issue_check_i   (issue_check_i[c]),
        .issue_first_i   (issue_first_i[c]),
        .issue_last_i    (issue_last_i[c]),
        .pop_i           (pop_i[c]),
        .pop_valid_o     (pop_valid_o[c]),
        .pop_rec_o       (pop_rec_o[c]),
        .pop_hit_o       (pop_hit_o[c]),
        .fifo_count_o    (fifo_count_o[c]),
        .fail_count_o    (fail_count_o[c]),
        .overflow_count_o(overflow_count_o[c]),
        .pop_count_o     (pop_count_o[c]),
        .fail_valid_o    (fail_valid_o[c]),
        .fail_rec_o      (fail_rec_o[c]),
        .fail_syndrome_o (fail_syndrome_o[c]),
        .busy_o          (busy_o[c]),
        .fail_seen_o     (fail_seen_o[c])
    );
  end

endmodule
