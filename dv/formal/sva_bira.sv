// ============================================================================
// sva_bira.sv : redundancy analysis cover and spare checks
// ============================================================================

module sno_sva_bira #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT
) (
    input logic                                      clk_i,
    input logic                                      rst_n_i,
    input logic                                      start_i,
    input sno_pkg::sno_repair_t                      entry_i,
    input logic                                      fail_valid_i,
    input logic                 [sno_pkg::ROW_W-1:0] fail_row_i,
    input logic                 [sno_pkg::BIT_W-1:0] first_bit_i,
    input logic                 [sno_pkg::BIT_W-1:0] last_bit_i,
    input logic                 [sno_pkg::BIT_W-1:0] bit_count_i,
    input logic                                      accept_i,
    input logic                                      done_o,
    input sno_pkg::sno_bira_e                        status_o,
    input sno_pkg::sno_repair_t                      repair_o
);

  import sno_pkg::*;

  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);

  typedef struct packed {
    logic [ROW_W-1:0] row;
    logic [BIT_W-1:0] io;
  } fail_bit_t;

  // ==========================================================================
  // Observers
  // ==========================================================================

  // Failing bits since start. A fail of three or more bits counts every bit
  // between its first and last.
  fail_bit_t   fail_bits_q[$];
  sno_repair_t entry_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fail_bits_q.delete();
      entry_q <= '0;
    end else if (start_i) begin
      fail_bits_q.delete();
      entry_q <= entry_i;
    end else if (fail_valid_i && accept_i) begin
      for (int b = int'(first_bit_i); b <= int'(last_bit_i); b++) begin
        if (b == int'(first_bit_i) || b == int'(last_bit_i) || bit_count_i >= BIT_W'(3)) begin
          fail_bits_q.push_back(fail_bit_t'({fail_row_i, BIT_W'(b)}));
        end
      end
    end
  end

  function automatic logic bit_covered(fail_bit_t fail_bit);
    for (int k = 0; k < SPARE_ROWS; k++) begin
      if (repair_o.rows[k].state == SPARE_USED && repair_o.rows[k].row == fail_bit.row &&
          (!entry_q.applied || entry_q.rows[k].state == SPARE_FREE)) begin
        return 1'b1;
      end
    end
    for (int k = 0; k < SPARE_COLS; k++) begin
      if (repair_o.cols[k].state == SPARE_USED && repair_o.cols[k].io == fail_bit.io &&
          (!entry_q.applied || entry_q.cols[k].state == SPARE_FREE)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  logic all_covered;
  logic spares_in_build;
  logic spares_kept;

  always_comb begin
    all_covered = 1'b1;
    foreach (fail_bits_q[i]) begin
      if (!bit_covered(fail_bits_q[i])) all_covered = 1'b0;
    end
    spares_in_build = 1'b1;
    spares_kept     = 1'b1;
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (k >= SPARE_ROWS && repair_o.rows[k].state != SPARE_FREE) spares_in_build = 1'b0;
      if (entry_q.rows[k].state == SPARE_BAD && repair_o.rows[k] != entry_q.rows[k]) begin
        spares_kept = 1'b0;
      end
      if (entry_q.rows[k].state == SPARE_USED && (repair_o.rows[k].row != entry_q.rows[k].row ||
          repair_o.rows[k].state == SPARE_FREE ||
          (repair_o.rows[k].state == SPARE_BAD && !entry_q.applied))) begin
        spares_kept = 1'b0;
      end
    end
    for (int k = 0; k < MAX_SPARE_COLS; k++) begin
      if (k >= SPARE_COLS && repair_o.cols[k].state != SPARE_FREE) spares_in_build = 1'b0;
      if (entry_q.cols[k].state == SPARE_BAD && repair_o.cols[k] != entry_q.cols[k]) begin
        spares_kept = 1'b0;
      end
      if (entry_q.cols[k].state == SPARE_USED && (repair_o.cols[k].io != entry_q.cols[k].io ||
          repair_o.cols[k].state == SPARE_FREE ||
          (repair_o.cols[k].state == SPARE_BAD && !entry_q.applied))) begin
        spares_kept = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  repair_covers_fail_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    done_o && status_o == BIRA_REPAIRABLE |-> all_covered);

  spares_within_build_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    done_o && status_o == BIRA_REPAIRABLE |-> spares_in_build);

  old_spares_kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    done_o && status_o == BIRA_REPAIRABLE |-> spares_kept);

  failed_entry_unchanged_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    done_o && status_o != BIRA_REPAIRABLE |->
      {repair_o.cols, repair_o.rows, repair_o.applied} ==
      {entry_q.cols, entry_q.rows, entry_q.applied});

  status_in_entry_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) done_o |-> repair_o.status == status_o);

endmodule

bind sno_bira sno_sva_bira #(
    .CFG(CFG)
) u_sva_bira (
    .clk_i       (clk_i),
    .rst_n_i     (rst_n_i),
    .start_i     (start_i),
    .entry_i     (entry_i),
    .fail_valid_i(fail_valid_i),
    .fail_row_i  (fail_row_i),
    .first_bit_i (first_bit_i),
    .last_bit_i  (last_bit_i),
    .bit_count_i (bit_count_i),
    .accept_i    (accept),
    .done_o      (done_o),
    .status_o    (status_o),
    .repair_o    (repair_o)
);
