// ============================================================================
// sno_bira.sv : redundancy analysis for the collar under test
// ============================================================================

module sno_bira #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT
) (
    input  logic                                        clk_i,
    input  logic                                        rst_n_i,
    input  logic                                        start_i,
    input  sno_pkg::sno_repair_t                        entry_i,
    input  logic                 [sno_pkg::WIDTH_W-1:0] width_i,
    input  logic                                        fail_valid_i,
    input  logic                 [  sno_pkg::ROW_W-1:0] fail_row_i,
    input  logic                 [  sno_pkg::BIT_W-1:0] first_bit_i,
    input  logic                 [  sno_pkg::BIT_W-1:0] last_bit_i,
    input  logic                 [  sno_pkg::BIT_W-1:0] bit_count_i,
    input  logic                                        finish_i,
    output logic                                        done_o,
    output sno_pkg::sno_bira_e                          status_o,
    output sno_pkg::sno_repair_t                        repair_o,
    output logic                                        new_alloc_o
);

  import sno_pkg::*;

  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);
  localparam int unsigned LIST_SIZE = int'(CFG.fail_list);
  localparam int unsigned SLOTS = (LIST_SIZE > 0) ? LIST_SIZE : 1;
  localparam int unsigned TALLY_W = 6;
  localparam int unsigned NR = MAX_SPARE_ROWS;
  localparam int unsigned NC = MAX_SPARE_COLS;
  localparam int unsigned BITS = 2;

  typedef logic [SLOTS-1:0] slot_mask_t;
  typedef logic [TALLY_W-1:0] tally_t;

  // ==========================================================================
  // State
  // ==========================================================================

  sno_repair_t                     entry_q;
  logic        [   2:0]            rows_free0_q;
  logic        [   1:0]            cols_free0_q;
  tally_t                          bound_q;
  logic                            unrepairable_q;
  logic                            overflowed_q;

  logic        [NR-1:0]            row_new_q;
  logic        [NR-1:0][ROW_W-1:0] row_new_addr_q;
  logic        [NC-1:0]            col_new_q;
  logic        [NC-1:0][BIT_W-1:0] col_new_io_q;
  logic        [   2:0]            rows_left_q;
  logic        [   1:0]            cols_left_q;

  // ==========================================================================
  // Spares
  // ==========================================================================

  logic        [NR-1:0]            row_present;
  logic        [NC-1:0]            col_present;
  logic        [NR-1:0]            row_free;
  logic        [NC-1:0]            col_free;
  logic        [NR-1:0]            row_cover;
  logic        [NC-1:0]            col_cover;
  logic        [NR-1:0][ROW_W-1:0] row_addr;
  logic        [NC-1:0][BIT_W-1:0] col_io;
  logic        [   2:0]            rows_left;
  logic        [   1:0]            cols_left;

  // The search takes the counts of spares left from rows_left_q and
  // cols_left_q, which follow the writes, to keep the adders off its paths.
  // A USED spare covers its line only while it is not in the collar. Fails
  // read through an applied spare are entered like any other fail.
  always_comb begin
    rows_left = '0;
    cols_left = '0;
    for (int k = 0; k < int'(NR); k++) begin
      row_present[k] = k < int'(SPARE_ROWS);
      row_free[k] = row_present[k] && entry_q.rows[k].state == SPARE_FREE && !row_new_q[k];
      row_cover[k]   = row_present[k] && (row_new_q[k] ||
                       (entry_q.rows[k].state == SPARE_USED && !entry_q.applied));
      row_addr[k] = row_new_q[k] ? row_new_addr_q[k] : entry_q.rows[k].row;
      rows_left = rows_left + 3'(row_free[k]);
    end
    for (int k = 0; k < int'(NC); k++) begin
      col_present[k] = k < int'(SPARE_COLS);
      col_free[k] = col_present[k] && entry_q.cols[k].state == SPARE_FREE && !col_new_q[k];
      col_cover[k]   = col_present[k] && (col_new_q[k] ||
                       (entry_q.cols[k].state == SPARE_USED && !entry_q.applied));
      col_io[k] = col_new_q[k] ? col_new_io_q[k] : entry_q.cols[k].io;
      cols_left = cols_left + 2'(col_free[k]);
    end
  end

  // ==========================================================================
  // Fail intake
  // ==========================================================================

  logic                              idle;
  logic                              collecting;
  logic                              final_step;
  logic                              accept;

  logic                              upd_valid;
  logic       [ROW_W-1:0]            upd_row;
  logic       [ BITS-1:0][BIT_W-1:0] upd_bit;
  logic                              upd_row_must;
  logic       [ BITS-1:0]            upd_col_must;
  slot_mask_t                        upd_drop;
  slot_mask_t                        list_valid;
  logic       [SLOTS-1:0][ROW_W-1:0] list_row;
  logic       [SLOTS-1:0][BIT_W-1:0] list_io;
  slot_mask_t [SLOTS-1:0]            same_row;
  slot_mask_t [SLOTS-1:0]            same_io;
  logic                              pairs_ready;
  logic                              over_bound;
  logic                              over_list;

  logic                              row_req;
  logic       [ROW_W-1:0]            row_req_addr;
  logic       [ BITS-1:0]            col_req;
  logic       [ BITS-1:0][BIT_W-1:0] col_req_io;
  slot_mask_t                        invalidate;
  logic                              fail_search;

  logic       [   NR-1:0]            row_write;
  logic       [   NC-1:0]            col_write;
  logic       [   NC-1:0]            col_write_bit;

  assign accept = fail_valid_i && collecting;

  sno_bira_collect #(
      .CFG(CFG)
  ) u_collect (
      .clk_i          (clk_i),
      .rst_n_i        (rst_n_i),
      .start_i        (start_i),
      .accept_i       (accept),
      .fail_row_i     (fail_row_i),
      .first_bit_i    (first_bit_i),
      .last_bit_i     (last_bit_i),
      .bit_count_i    (bit_count_i),
      .row_cover_i    (row_cover),
      .col_cover_i    (col_cover),
      .row_addr_i     (row_addr),
      .col_io_i       (col_io),
      .row_write_i    (row_write),
      .col_write_i    (col_write),
      .col_write_bit_i(col_write_bit),
      .rows_free0_i   (rows_free0_q),
      .cols_free0_i   (cols_free0_q),
      .bound_i        (bound_q),
      .unrepairable_i (unrepairable_q),
      .invalidate_i   (invalidate),
      .upd_valid_o    (upd_valid),
      .upd_row_o      (upd_row),
      .upd_bit_o      (upd_bit),
      .upd_row_must_o (upd_row_must),
      .upd_col_must_o (upd_col_must),
      .upd_drop_o     (upd_drop),
      .list_valid_o   (list_valid),
      .list_row_o     (list_row),
      .list_io_o      (list_io),
      .same_row_o     (same_row),
      .same_io_o      (same_io),
      .pairs_ready_o  (pairs_ready),
      .over_bound_o   (over_bound),
      .over_list_o    (over_list)
  );

  // ==========================================================================
  // Phases and final search
  // ==========================================================================

  sno_bira_control #(
      .CFG(CFG)
  ) u_control (
      .clk_i         (clk_i),
      .rst_n_i       (rst_n_i),
      .start_i       (start_i),
      .finish_i      (finish_i),
      .unrepairable_i(unrepairable_q),
      .rows_left_i   (rows_left_q),
      .cols_left_i   (cols_left_q),
      .list_valid_i  (list_valid),
      .list_row_i    (list_row),
      .list_io_i     (list_io),
      .same_row_i    (same_row),
      .same_io_i     (same_io),
      .pairs_ready_i (pairs_ready),
      .upd_valid_i   (upd_valid),
      .upd_row_i     (upd_row),
      .upd_bit_i     (upd_bit),
      .upd_row_must_i(upd_row_must),
      .upd_col_must_i(upd_col_must),
      .upd_drop_i    (upd_drop),
      .idle_o        (idle),
      .collecting_o  (collecting),
      .final_o       (final_step),
      .row_req_o     (row_req),
      .row_req_addr_o(row_req_addr),
      .col_req_o     (col_req),
      .col_req_io_o  (col_req_io),
      .invalidate_o  (invalidate),
      .fail_search_o (fail_search)
  );

  // ==========================================================================
  // Spare allocation
  // ==========================================================================

  logic [NR-1:0] row_pick;
  logic [NC-1:0] col_pick_first;
  logic [NC-1:0] col_pick_second;
  logic [NC-1:0] col_grant;
  logic [NC-1:0] col_grant_bit;
  logic          row_short;
  logic          col_short;

  always_comb begin
    row_pick        = '0;
    col_pick_first  = '0;
    col_pick_second = '0;
    for (int k = int'(NR) - 1; k >= 0; k--) begin
      if (row_free[k]) row_pick = NR'(1) << k;
    end
    for (int k = int'(NC) - 1; k >= 0; k--) begin
      if (col_free[k]) col_pick_first = NC'(1) << k;
    end
    for (int k = int'(NC) - 1; k >= 0; k--) begin
      if (col_free[k] && !col_pick_first[k]) col_pick_second = NC'(1) << k;
    end

    col_grant     = '0;
    col_grant_bit = '0;
    if (col_req[0]) begin
      col_grant = col_pick_first;
      if (col_req[1]) begin
        col_grant     = col_pick_first | col_pick_second;
        col_grant_bit = col_pick_second;
      end
    end else if (col_req[1]) begin
      col_grant     = col_pick_first;
      col_grant_bit = col_pick_first;
    end

    row_short = row_req && row_free == '0;
    col_short = (|col_req && col_free == '0) || (&col_req && col_pick_second == '0);
  end

  // Spares taken this cycle. A failed search requests no spare, and
  // fail_search is left out here to keep the column search off these paths.
  // A short of spare rows or columns makes the analysis unrepairable, which
  // reports no spare taken, so a row request is not held back by a short of
  // columns in the same cycle, nor the other way round. This keeps the column
  // search off the row writes.
  assign row_write     = (row_req && !row_short) ? row_pick : '0;
  assign col_write     = !col_short ? col_grant : '0;
  assign col_write_bit = !col_short ? col_grant_bit : '0;

  // ==========================================================================
  // Registers
  // ==========================================================================

  logic [2:0] start_rows_free;
  logic [1:0] start_cols_free;

  always_comb begin
    start_rows_free = '0;
    start_cols_free = '0;
    for (int k = 0; k < int'(SPARE_ROWS); k++) begin
      start_rows_free = start_rows_free + 3'(entry_i.rows[k].state == SPARE_FREE);
    end
    for (int k = 0; k < int'(SPARE_COLS); k++) begin
      start_cols_free = start_cols_free + 2'(entry_i.cols[k].state == SPARE_FREE);
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      entry_q        <= '0;
      rows_free0_q   <= '0;
      cols_free0_q   <= '0;
      bound_q        <= '0;
      unrepairable_q <= 1'b0;
      overflowed_q   <= 1'b0;
      row_new_q      <= '0;
      row_new_addr_q <= '0;
      col_new_q      <= '0;
      col_new_io_q   <= '0;
      rows_left_q    <= '0;
      cols_left_q    <= '0;
    end else if (start_i) begin
      entry_q        <= entry_i;
      rows_free0_q   <= start_rows_free;
      cols_free0_q   <= start_cols_free;
      bound_q        <= tally_t'(2 * start_rows_free * start_cols_free);
      unrepairable_q <= 1'b0;
      overflowed_q   <= 1'b0;
      row_new_q      <= '0;
      col_new_q      <= '0;
      rows_left_q    <= start_rows_free;
      cols_left_q    <= start_cols_free;
    end else begin
      if (row_short || col_short || fail_search) unrepairable_q <= 1'b1;
      rows_left_q <= rows_left_q - 3'($countones(row_write));
      cols_left_q <= cols_left_q - 2'($countones(col_write));
      for (int k = 0; k < int'(NR); k++) begin
        if (row_write[k]) begin
          row_new_q[k]      <= 1'b1;
          row_new_addr_q[k] <= row_req_addr;
        end
      end
      for (int k = 0; k < int'(NC); k++) begin
        if (col_write[k]) begin
          col_new_q[k]    <= 1'b1;
          col_new_io_q[k] <= col_req_io[col_write_bit[k]];
        end
      end

      if (over_bound) unrepairable_q <= 1'b1;
      if (over_list) overflowed_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Result
  // ==========================================================================

  logic        done_q;
  sno_bira_e   status_q;
  sno_repair_t repair_q;
  logic        new_alloc_q;
  sno_repair_t result;
  sno_bira_e   result_status;
  logic        any_new;

  assign any_new = |row_new_q || |col_new_q;
  assign result_status = unrepairable_q ? BIRA_UNREPAIRABLE :
                         overflowed_q ? BIRA_OVERFLOWED : BIRA_REPAIRABLE;

  // An applied spare is marked BAD only when a new spare takes its line.
  always_comb begin
    result        = entry_q;
    result.status = result_status;
    if (result_status == BIRA_REPAIRABLE) begin
      result.applied = entry_q.applied && !any_new;
      for (int k = 0; k < int'(NR); k++) begin
        if (row_new_q[k]) begin
          result.rows[k].state = SPARE_USED;
          result.rows[k].row   = row_new_addr_q[k];
        end else if (row_present[k] && entry_q.applied && entry_q.rows[k].state == SPARE_USED) begin
          for (int m = 0; m < int'(NR); m++) begin
            if (row_new_q[m] && row_new_addr_q[m] == entry_q.rows[k].row) begin
              result.rows[k].state = SPARE_BAD;
            end
          end
        end
      end
      for (int k = 0; k < int'(NC); k++) begin
        if (col_new_q[k]) begin
          result.cols[k].state = SPARE_USED;
          result.cols[k].io    = col_new_io_q[k];
        end else if (col_present[k] && entry_q.applied && entry_q.cols[k].state == SPARE_USED) begin
          for (int m = 0; m < int'(NC); m++) begin
            if (col_new_q[m] && col_new_io_q[m] == entry_q.cols[k].io) begin
              result.cols[k].state = SPARE_BAD;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      done_q      <= 1'b0;
      status_q    <= BIRA_NONE;
      repair_q    <= '0;
      new_alloc_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        status_q    <= BIRA_NONE;
        new_alloc_q <= 1'b0;
      end else if (final_step) begin
        done_q      <= 1'b1;
        status_q    <= result_status;
        repair_q    <= result;
        new_alloc_q <= result_status == BIRA_REPAIRABLE && any_new;
      end
    end
  end

  assign done_o      = done_q;
  assign status_o    = status_q;
  assign repair_o    = repair_q;
  assign new_alloc_o = new_alloc_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  fail_bits_in_width :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    accept && bit_count_i != '0 |-> first_bit_i < width_i && last_bit_i < width_i &&
                                    first_bit_i <= last_bit_i);

  fail_only_while_collecting :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) fail_valid_i |-> collecting || start_i);

  new_spares_were_free :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !idle |-> (row_new_q & ~row_present) == '0 && (col_new_q & ~col_present) == '0);

  spares_left_registered :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !idle |-> rows_left_q == rows_left && cols_left_q == cols_left);

  rows_left_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !idle |-> 32'(rows_left) + 32'($countones(
      row_new_q
  )) == 32'(rows_free0_q));

  cols_left_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    !idle |-> 32'(cols_left) + 32'($countones(
      col_new_q
  )) == 32'(cols_free0_q));

  repairable_leaves_no_fail :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    final_step && result_status == BIRA_REPAIRABLE |-> list_valid == '0);

  done_is_a_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) done_q |=> !done_q);

  // Every new spare takes a line of its own.
  always @(posedge clk_i) begin
    if (rst_n_i) begin
      for (int k = 0; k < int'(NR); k++) begin
        for (int m = k + 1; m < int'(NR); m++) begin
          assert (!(row_new_q[k] && row_new_q[m] && row_new_addr_q[k] == row_new_addr_q[m]))
          else
            $error("sno_bira: spare rows %0d and %0d both take row %0d", k, m, row_new_addr_q[k]);
        end
      end
      for (int k = 0; k < int'(NC); k++) begin
        for (int m = k + 1; m < int'(NC); m++) begin
          assert (!(col_new_q[k] && col_new_q[m] && col_new_io_q[k] == col_new_io_q[m]))
          else
            $error("sno_bira: spare columns %0d and %0d both take IO %0d", k, m, col_new_io_q[k]);
        end
      end
    end
  end
`endif

endmodule
