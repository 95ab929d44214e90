// ============================================================================
// sno_bira_collect.sv : fail intake, must-repair checks and fail list
// ============================================================================

module sno_bira_collect #(
    parameter  sno_pkg::sno_cfg_t CFG     = sno_pkg::SNO_CFG_DEFAULT,
    localparam int unsigned       SLOTS   = (CFG.fail_list > 0) ? int'(CFG.fail_list) : 1,
    localparam int unsigned       TALLY_W = 6,
    localparam int unsigned       NR      = sno_pkg::MAX_SPARE_ROWS,
    localparam int unsigned       NC      = sno_pkg::MAX_SPARE_COLS,
    localparam int unsigned       BITS    = 2
) (
    input  logic                                          clk_i,
    input  logic                                          rst_n_i,
    input  logic                                          start_i,
    input  logic                                          accept_i,
    input  logic [sno_pkg::ROW_W-1:0]                     fail_row_i,
    input  logic [sno_pkg::BIT_W-1:0]                     first_bit_i,
    input  logic [sno_pkg::BIT_W-1:0]                     last_bit_i,
    input  logic [sno_pkg::BIT_W-1:0]                     bit_count_i,
    input  logic [            NR-1:0]                     row_cover_i,
    input  logic [            NC-1:0]                     col_cover_i,
    input  logic [            NR-1:0][sno_pkg::ROW_W-1:0] row_addr_i,
    input  logic [            NC-1:0][sno_pkg::BIT_W-1:0] col_io_i,
    input  logic [            NR-1:0]                     row_write_i,
    input  logic [            NC-1:0]                     col_write_i,
    input  logic [            NC-1:0]                     col_write_bit_i,
    input  logic [               2:0]                     rows_free0_i,
    input  logic [               1:0]                     cols_free0_i,
    input  logic [       TALLY_W-1:0]                     bound_i,
    input  logic                                          unrepairable_i,
    input  logic [         SLOTS-1:0]                     invalidate_i,
    output logic                                          upd_valid_o,
    output logic [sno_pkg::ROW_W-1:0]                     upd_row_o,
    output logic [          BITS-1:0][sno_pkg::BIT_W-1:0] upd_bit_o,
    output logic                                          upd_row_must_o,
    output logic [          BITS-1:0]                     upd_col_must_o,
    output logic [         SLOTS-1:0]                     upd_drop_o,
    output logic [         SLOTS-1:0]                     list_valid_o,
    output logic [         SLOTS-1:0][sno_pkg::ROW_W-1:0] list_row_o,
    output logic [         SLOTS-1:0][sno_pkg::BIT_W-1:0] list_io_o,
    output logic [         SLOTS-1:0][         SLOTS-1:0] same_row_o,
    output logic [         SLOTS-1:0][         SLOTS-1:0] same_io_o,
    output logic                                          pairs_ready_o,
    output logic                                          over_bound_o,
    output logic                                          over_list_o
);

  import sno_pkg::*;

  localparam int unsigned LIST_SIZE = int'(CFG.fail_list);

  // Lists longer than 8 slots take their slot pairs from a compare of the
  // list one cycle late, to meet the clock, and the cascade then waits a
  // cycle after a list write.
  localparam bit PAIRS_LATE = LIST_SIZE > 8;

  typedef logic [SLOTS-1:0] slot_mask_t;
  typedef logic [TALLY_W-1:0] tally_t;

  function automatic tally_t tally(slot_mask_t mask);
    tally_t total;
    total = '0;
    for (int i = 0; i < int'(SLOTS); i++) total = total + tally_t'(mask[i]);
    return total;
  endfunction

  function automatic slot_mask_t lowest(slot_mask_t mask);
    slot_mask_t pick;
    pick = '0;
    for (int i = int'(SLOTS) - 1; i >= 0; i--) begin
      if (mask[i]) pick = slot_mask_t'(1) << i;
    end
    return pick;
  endfunction

  slot_mask_t                        list_valid_q;
  logic       [SLOTS-1:0][ROW_W-1:0] list_row_q;
  logic       [SLOTS-1:0][BIT_W-1:0] list_io_q;

  // ==========================================================================
  // Match stage
  // ==========================================================================

  logic       [ BITS-1:0]            in_bit_en;
  logic       [ BITS-1:0][BIT_W-1:0] in_bit;
  slot_mask_t                        in_row_hit;
  slot_mask_t [ BITS-1:0]            in_io_hit;
  slot_mask_t                        row_same;
  slot_mask_t [ BITS-1:0]            io_same;

  logic                              upd_valid_q;
  logic       [ROW_W-1:0]            upd_row_q;
  logic       [ BITS-1:0]            upd_bit_en_q;
  logic       [ BITS-1:0][BIT_W-1:0] upd_bit_q;
  logic                              upd_wide_q;
  slot_mask_t                        upd_list_row_q;
  slot_mask_t [ BITS-1:0]            upd_list_io_q;
  logic       [   NR-1:0]            upd_spare_row_q;
  logic       [ BITS-1:0][   NC-1:0] upd_spare_col_q;
  logic                              upd_prev_row_q;
  logic       [ BITS-1:0][ BITS-1:0] upd_prev_io_q;
  tally_t                            upd_row_tally_q;
  tally_t     [ BITS-1:0]            upd_io_tally_q;
  logic       [ BITS-1:0]            upd_listed_q;
  logic       [ BITS-1:0]            upd_col_pair_q;
  logic       [ BITS-1:0]            upd_row_pair_q;

  assign in_bit[0]    = first_bit_i;
  assign in_bit[1]    = last_bit_i;
  assign in_bit_en[0] = bit_count_i != '0;
  assign in_bit_en[1] = bit_count_i >= BIT_W'(2) && last_bit_i != first_bit_i;

  always_comb begin
    for (int i = 0; i < int'(SLOTS); i++) begin
      in_row_hit[i] = list_valid_q[i] && list_row_q[i] == fail_row_i;
      for (int b = 0; b < int'(BITS); b++) begin
        in_io_hit[b][i] = list_valid_q[i] && list_io_q[i] == in_bit[b];
      end
    end
  end

  // The entries on the fail's row and IOs are counted here, in the list as it
  // stands, so that the must-repair checks of the update stage start from
  // registers. The fail now in the update stage changes the list and the
  // spares at the end of this cycle, so it is compared here for forwarding,
  // and the entries that its removals may take from the counts are marked:
  // an entry on this fail's row and an IO of that fail, and an entry on an
  // IO of this fail and that fail's row. The list holds each bit once, so
  // each of these is one entry at most.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      upd_valid_q     <= 1'b0;
      upd_row_q       <= '0;
      upd_bit_en_q    <= '0;
      upd_bit_q       <= '0;
      upd_wide_q      <= 1'b0;
      upd_list_row_q  <= '0;
      upd_list_io_q   <= '0;
      upd_spare_row_q <= '0;
      upd_spare_col_q <= '0;
      upd_prev_row_q  <= 1'b0;
      upd_prev_io_q   <= '0;
      upd_row_tally_q <= '0;
      upd_io_tally_q  <= '0;
      upd_listed_q    <= '0;
      upd_col_pair_q  <= '0;
      upd_row_pair_q  <= '0;
    end else begin
      upd_valid_q <= accept_i && !start_i;
      if (accept_i) begin
        upd_row_q    <= fail_row_i;
        upd_bit_en_q <= in_bit_en;
        upd_bit_q    <= in_bit;
        upd_wide_q   <= bit_count_i > BIT_W'(BITS);
        for (int i = 0; i < int'(SLOTS); i++) begin
          upd_list_row_q[i] <= list_row_q[i] == fail_row_i;
          for (int b = 0; b < int'(BITS); b++) upd_list_io_q[b][i] <= list_io_q[i] == in_bit[b];
        end
        for (int k = 0; k < int'(NR); k++) upd_spare_row_q[k] <= row_addr_i[k] == fail_row_i;
        for (int b = 0; b < int'(BITS); b++) begin
          for (int k = 0; k < int'(NC); k++) upd_spare_col_q[b][k] <= col_io_i[k] == in_bit[b];
          for (int a = 0; a < int'(BITS); a++) upd_prev_io_q[b][a] <= upd_bit_q[a] == in_bit[b];
        end
        upd_prev_row_q  <= upd_row_q == fail_row_i;
        upd_row_tally_q <= tally(in_row_hit);
        for (int b = 0; b < int'(BITS); b++) begin
          upd_io_tally_q[b] <= tally(in_io_hit[b]);
          upd_listed_q[b]   <= |(in_row_hit & in_io_hit[b]);
          upd_col_pair_q[b] <= |(in_row_hit & io_same[b]);
          upd_row_pair_q[b] <= |(in_io_hit[b] & row_same);
        end
      end
    end
  end

  // ==========================================================================
  // Update stage
  // ==========================================================================

  // Writes of the previous update, for the forwarding
  slot_mask_t [BITS-1:0] fwd_slot_q;
  logic       [  NR-1:0] fwd_row_q;
  logic       [  NC-1:0] fwd_col_q;
  logic       [  NC-1:0] fwd_col_bit_q;

  // Decisions of the previous update
  logic                  last_row_must_q;
  logic       [BITS-1:0] last_col_must_q;
  logic       [BITS-1:0] last_entered_q;

  slot_mask_t            row_hit;
  slot_mask_t [BITS-1:0] io_hit;
  logic                  row_covered;
  logic       [BITS-1:0] bit_covered;
  logic       [BITS-1:0] bit_live;
  logic       [BITS-1:0] bit_listed;
  logic       [BITS-1:0] bit_fresh;
  logic       [BITS-1:0] entered_io;
  tally_t                row_listed;
  tally_t     [BITS-1:0] io_listed;
  tally_t                row_count;
  tally_t     [BITS-1:0] col_count;
  logic                  upd_active;
  logic                  upd_row_must;
  logic       [BITS-1:0] upd_col_must;
  logic       [BITS-1:0] upd_append;
  slot_mask_t            upd_drop;

  assign upd_active = upd_valid_q && !unrepairable_i;

  always_comb begin
    for (int i = 0; i < int'(SLOTS); i++) begin
      row_same[i] = (fwd_slot_q[0][i] || fwd_slot_q[1][i]) ? upd_prev_row_q : upd_list_row_q[i];
      row_hit[i]  = list_valid_q[i] && row_same[i];
      for (int b = 0; b < int'(BITS); b++) begin
        io_same[b][i] = fwd_slot_q[0][i] ? upd_prev_io_q[b][0] :
                        fwd_slot_q[1][i] ? upd_prev_io_q[b][1] : upd_list_io_q[b][i];
        io_hit[b][i] = list_valid_q[i] && io_same[b][i];
      end
    end

    row_covered = 1'b0;
    for (int k = 0; k < int'(NR); k++) begin
      if (row_cover_i[k] && (fwd_row_q[k] ? upd_prev_row_q : upd_spare_row_q[k]))
        row_covered = 1'b1;
    end

    // The counts of the match stage, with the drops and entries of the
    // previous update. A row it dropped is covered now, and so is a column
    // it dropped, so those drops matter only to the other kind of count.
    // Where the fail's row or an IO is covered its counts are not used.
    row_listed = upd_row_tally_q;
    for (int b = 0; b < int'(BITS); b++) begin
      entered_io[b] = (last_entered_q[0] && upd_prev_io_q[b][0]) ||
                      (last_entered_q[1] && upd_prev_io_q[b][1]);
      io_listed[b]  = upd_io_tally_q[b] - tally_t'(last_row_must_q && upd_row_pair_q[b]) +
                      tally_t'(entered_io[b]);
      row_listed = row_listed - tally_t'(last_col_must_q[b] && upd_col_pair_q[b]);
      if (upd_prev_row_q) row_listed = row_listed + tally_t'(last_entered_q[b]);
    end

    for (int b = 0; b < int'(BITS); b++) begin
      bit_covered[b] = 1'b0;
      for (int k = 0; k < int'(NC); k++) begin
        if (col_cover_i[k] &&
            (fwd_col_q[k] ? upd_prev_io_q[b][fwd_col_bit_q[k]] : upd_spare_col_q[b][k])) begin
          bit_covered[b] = 1'b1;
        end
      end
      bit_live[b]   = upd_bit_en_q[b] && !bit_covered[b];
      bit_listed[b] = upd_listed_q[b] || (upd_prev_row_q && entered_io[b]);
      bit_fresh[b]  = bit_live[b] && !bit_listed[b];
    end

    row_count = row_listed + tally_t'(bit_fresh[0]) + tally_t'(bit_fresh[1]);
    upd_row_must = upd_active && !row_covered && (upd_wide_q || row_count > tally_t'(cols_free0_i));

    for (int b = 0; b < int'(BITS); b++) begin
      col_count[b] = io_listed[b] + tally_t'(bit_fresh[b]);
      upd_col_must[b] = upd_active && !row_covered && !upd_row_must && bit_live[b] &&
                        col_count[b] > tally_t'(rows_free0_i);
      upd_append[b]   = upd_active && !row_covered && !upd_row_must && bit_fresh[b] &&
                        !upd_col_must[b];
    end

    upd_drop = upd_row_must ? row_hit : '0;
    for (int b = 0; b < int'(BITS); b++) begin
      if (upd_col_must[b]) upd_drop = upd_drop | io_hit[b];
    end
  end

  // ==========================================================================
  // Fail list write
  // ==========================================================================

  slot_mask_t            free_slots;
  slot_mask_t            free_first;
  slot_mask_t            free_second;
  slot_mask_t [BITS-1:0] drop_first;
  tally_t                valid_count;
  logic                  one_over_bound;
  logic                  two_over_bound;
  logic                  one_over_list;
  logic                  two_over_list;
  logic       [BITS-1:0] drop_over_bound;
  logic       [BITS-1:0] drop_over_list;
  slot_mask_t [BITS-1:0] write_slot;
  slot_mask_t [BITS-1:0] enter_slot;
  logic                  over_bound;
  logic                  over_list;

  // An append of both bits meets no drop, and an append of one bit meets at
  // most the drop of the other bit's column. The list size and the first
  // free slot are found for each of these cases from the list and the slot
  // hits, and the must-repair results only select among them. The drop is
  // taken from this stage rather than from invalidate_i, which equals it in
  // an update cycle, to keep the final search off the list write.
  always_comb begin
    free_slots     = (LIST_SIZE > 0) ? ~list_valid_q : '0;
    free_first     = lowest(free_slots);
    free_second    = lowest(free_slots & ~free_first);
    valid_count    = tally(list_valid_q);
    one_over_bound = valid_count + tally_t'(1) > bound_i;
    two_over_bound = valid_count + tally_t'(2) > bound_i;
    one_over_list  = valid_count + tally_t'(1) > tally_t'(LIST_SIZE);
    two_over_list  = valid_count + tally_t'(2) > tally_t'(LIST_SIZE);
    for (int b = 0; b < int'(BITS); b++) begin
      drop_first[b]      = lowest((LIST_SIZE > 0) ? (~list_valid_q | io_hit[b]) : '0);
      drop_over_bound[b] = valid_count + tally_t'(1) > bound_i + io_listed[b];
      drop_over_list[b]  = valid_count + tally_t'(1) > tally_t'(LIST_SIZE) + io_listed[b];
    end

    over_bound = 1'b0;
    over_list  = 1'b0;
    write_slot = '0;
    if (upd_append[0] && upd_append[1]) begin
      over_bound    = two_over_bound;
      over_list     = two_over_list;
      write_slot[0] = free_first;
      write_slot[1] = free_second;
    end else if (upd_append[0]) begin
      over_bound    = upd_col_must[1] ? drop_over_bound[1] : one_over_bound;
      over_list     = upd_col_must[1] ? drop_over_list[1] : one_over_list;
      write_slot[0] = upd_col_must[1] ? drop_first[1] : free_first;
    end else if (upd_append[1]) begin
      over_bound    = upd_col_must[0] ? drop_over_bound[0] : one_over_bound;
      over_list     = upd_col_must[0] ? drop_over_list[0] : one_over_list;
      write_slot[1] = upd_col_must[0] ? drop_first[0] : free_first;
    end
    over_list  = over_list && !over_bound;

    // A full list still takes the row and IO into the chosen slot, which is
    // free or dropped in this cycle, and only leaves it invalid. This keeps
    // the list size checks off the enables of the row and IO registers.
    enter_slot = (over_bound || over_list) ? '0 : write_slot;
  end

  // ==========================================================================
  // Slot pairs
  // ==========================================================================

  // The final search reads which slots share a row or an IO from registers.
  // In short lists the compares of an update are kept for one cycle, and the
  // slots written by it take their pairs from them until the registers have
  // caught up, so the pairs are current in every cycle. The written slots are
  // kept apart from fwd_slot_q, with another reset value so that synthesis
  // does not merge them, to keep the load of the pair select off the
  // forwarding.
  slot_mask_t [SLOTS-1:0] same_row_q;
  slot_mask_t [SLOTS-1:0] same_io_q;
  slot_mask_t             pair_new_q;
  slot_mask_t             pair_bit_q;
  slot_mask_t             pair_row_q;
  slot_mask_t [ BITS-1:0] pair_io_q;
  logic                   pair_bits_same_q;
  slot_mask_t [SLOTS-1:0] same_row;
  slot_mask_t [SLOTS-1:0] same_io;

  always_comb begin
    for (int i = 0; i < int'(SLOTS); i++) begin
      for (int j = 0; j < int'(SLOTS); j++) begin
        if (PAIRS_LATE) begin
          same_row[i][j] = same_row_q[i][j];
          same_io[i][j]  = same_io_q[i][j];
        end else if (pair_new_q[i] && pair_new_q[j]) begin
          same_row[i][j] = 1'b1;
          same_io[i][j]  = (pair_bit_q[i] == pair_bit_q[j]) || pair_bits_same_q;
        end else if (pair_new_q[i]) begin
          same_row[i][j] = pair_row_q[j];
          same_io[i][j]  = pair_bit_q[i] ? pair_io_q[1][j] : pair_io_q[0][j];
        end else if (pair_new_q[j]) begin
          same_row[i][j] = pair_row_q[i];
          same_io[i][j]  = pair_bit_q[j] ? pair_io_q[1][i] : pair_io_q[0][i];
        end else begin
          same_row[i][j] = same_row_q[i][j];
          same_io[i][j]  = same_io_q[i][j];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      same_row_q       <= '1;
      same_io_q        <= '1;
      pair_new_q       <= '0;
      pair_bit_q       <= '1;
      pair_row_q       <= '0;
      pair_io_q        <= '0;
      pair_bits_same_q <= 1'b0;
    end else begin
      for (int i = 0; i < int'(SLOTS); i++) begin
        for (int j = 0; j < int'(SLOTS); j++) begin
          same_row_q[i][j] <= PAIRS_LATE ? list_row_q[i] == list_row_q[j] : same_row[i][j];
          same_io_q[i][j]  <= PAIRS_LATE ? list_io_q[i] == list_io_q[j] : same_io[i][j];
        end
      end
      pair_new_q       <= start_i ? '0 : write_slot[0] | write_slot[1];
      pair_bit_q       <= write_slot[1];
      pair_row_q       <= row_same;
      pair_io_q        <= io_same;
      pair_bits_same_q <= upd_bit_q[0] == upd_bit_q[1];
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      list_valid_q    <= '0;
      list_row_q      <= '0;
      list_io_q       <= '0;
      fwd_slot_q      <= '0;
      fwd_row_q       <= '0;
      fwd_col_q       <= '0;
      fwd_col_bit_q   <= '0;
      last_row_must_q <= 1'b0;
      last_col_must_q <= '0;
      last_entered_q  <= '0;
    end else if (start_i) begin
      list_valid_q    <= '0;
      fwd_slot_q      <= '0;
      fwd_row_q       <= '0;
      fwd_col_q       <= '0;
      fwd_col_bit_q   <= '0;
      last_row_must_q <= 1'b0;
      last_col_must_q <= '0;
      last_entered_q  <= '0;
    end else begin
      fwd_row_q       <= row_write_i;
      fwd_col_q       <= col_write_i;
      fwd_col_bit_q   <= col_write_bit_i;
      last_row_must_q <= upd_row_must;
      last_col_must_q <= upd_col_must;
      for (int b = 0; b < int'(BITS); b++) begin
        last_entered_q[b] <= upd_append[b] && !over_bound && !over_list;
      end

      list_valid_q <= (list_valid_q & ~invalidate_i) | enter_slot[0] | enter_slot[1];
      for (int i = 0; i < int'(SLOTS); i++) begin
        for (int b = 0; b < int'(BITS); b++) begin
          if (write_slot[b][i]) begin
            list_row_q[i] <= upd_row_q;
            list_io_q[i]  <= upd_bit_q[b];
          end
        end
      end
      fwd_slot_q <= write_slot;
    end
  end

  assign upd_valid_o    = upd_valid_q;
  assign upd_row_o      = upd_row_q;
  assign upd_bit_o      = upd_bit_q;
  assign upd_row_must_o = upd_row_must;
  assign upd_col_must_o = upd_col_must;
  assign upd_drop_o     = upd_drop;
  assign list_valid_o   = list_valid_q;
  assign list_row_o     = list_row_q;
  assign list_io_o      = list_io_q;
  assign same_row_o     = same_row;
  assign same_io_o      = same_io;
  assign pairs_ready_o  = !PAIRS_LATE || fwd_slot_q == '0;
  assign over_bound_o   = over_bound;
  assign over_list_o    = over_list;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  slot_mask_t list_kept;
  tally_t     list_after;
  slot_mask_t open_slots;
  slot_mask_t open_first;
  slot_mask_t open_second;

  // Fail list write as one formula, to check the write by cases
  assign list_kept   = list_valid_q & ~invalidate_i;
  assign list_after  = tally(list_kept) + tally_t'(upd_append[0]) + tally_t'(upd_append[1]);
  assign open_slots  = (LIST_SIZE > 0) ? ~list_kept : '0;
  assign open_first  = lowest(open_slots);
  assign open_second = lowest(open_slots & ~open_first);

  append_meets_own_drop :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) |upd_append |-> invalidate_i == upd_drop);

  list_checks_by_case :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    |upd_append |-> over_bound == (list_after > bound_i) &&
                    over_list == (!over_bound && list_after > tally_t'(LIST_SIZE)));

  writes_by_case :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    |upd_append && !over_bound && !over_list |->
    write_slot[0] == (upd_append[0] ? open_first : '0) &&
    write_slot[1] == (&upd_append ? open_second : upd_append[1] ? open_first : '0));

  writes_only_open_slots :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    ((write_slot[0] | write_slot[1]) & list_kept) == '0);

  // Counts of the match stage against a count of the list as it stands,
  // where the checks use them
  always @(posedge clk_i) begin
    if (rst_n_i && upd_active) begin
      if (!row_covered) begin
        assert (row_listed == tally(row_hit))
        else $error("sno_bira: row count %0d is stale", row_listed);
      end
      for (int b = 0; b < int'(BITS); b++) begin
        if (bit_live[b]) begin
          assert (io_listed[b] == tally(io_hit[b]))
          else $error("sno_bira: IO count %0d of bit %0d is stale", io_listed[b], b);
        end
        if (bit_live[b] && !row_covered) begin
          assert (bit_listed[b] == |(row_hit & io_hit[b]))
          else $error("sno_bira: listed flag of bit %0d is stale", b);
        end
      end
    end
  end

  entered_by_append :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    (upd_append[0] && !over_bound && !over_list) == (enter_slot[0] != '0) &&
    (upd_append[1] && !over_bound && !over_list) == (enter_slot[1] != '0));

  // Slot pairs against a full compare of the list
  always @(posedge clk_i) begin
    if (rst_n_i) begin
      for (int i = 0; i < int'(SLOTS); i++) begin
        if (upd_valid_q) begin
          assert (row_same[i] == (list_row_q[i] == upd_row_q))
          else $error("sno_bira: row compare of slot %0d is stale", i);
          for (int b = 0; b < int'(BITS); b++) begin
            assert (io_same[b][i] == (list_io_q[i] == upd_bit_q[b]))
            else $error("sno_bira: IO compare of slot %0d is stale", i);
          end
        end
        for (int j = 0; j < int'(SLOTS); j++) begin
          assert (!pairs_ready_o || (same_row[i][j] == (list_row_q[i] == list_row_q[j]) &&
                                     same_io[i][j] == (list_io_q[i] == list_io_q[j])))
          else $error("sno_bira: slot pair (%0d, %0d) is stale", i, j);
        end
      end
    end
  end

  list_within_size :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) 32'($countones(
      list_valid_q
  )) <= LIST_SIZE);

  always @(posedge clk_i) begin
    if (rst_n_i) begin
      for (int i = 0; i < int'(SLOTS); i++) begin
        for (int j = i + 1; j < int'(SLOTS); j++) begin
          assert (!(list_valid_q[i] && list_valid_q[j] && list_row_q[i] == list_row_q[j] &&
                    list_io_q[i] == list_io_q[j]))
          else $error("sno_bira: fail list holds (%0d, IO %0d) twice", list_row_q[i], list_io_q[i]);
        end
      end
    end
  end
`endif

endmodule
