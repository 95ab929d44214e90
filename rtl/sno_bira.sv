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

  typedef enum logic [2:0] {
    PHASE_IDLE    = 3'd0,
    PHASE_COLLECT = 3'd1,
    PHASE_CASCADE = 3'd2,
    PHASE_SEARCH  = 3'd3,
    PHASE_ROWS    = 3'd4,
    PHASE_FINAL   = 3'd5
  } phase_e;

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

  // ==========================================================================
  // State
  // ==========================================================================

  phase_e                             phase_q;
  sno_repair_t                        entry_q;
  logic        [      2:0]            rows_free0_q;
  logic        [      1:0]            cols_free0_q;
  tally_t                             bound_q;
  logic                               unrepairable_q;
  logic                               overflowed_q;

  logic        [   NR-1:0]            row_new_q;
  logic        [   NR-1:0][ROW_W-1:0] row_new_addr_q;
  logic        [   NC-1:0]            col_new_q;
  logic        [   NC-1:0][BIT_W-1:0] col_new_io_q;

  slot_mask_t                         list_valid_q;
  logic        [SLOTS-1:0][ROW_W-1:0] list_row_q;
  logic        [SLOTS-1:0][BIT_W-1:0] list_io_q;

  logic                               first_en_q;
  slot_mask_t                         first_q;

  // ==========================================================================
  // Spares
  // ==========================================================================

  logic        [   NR-1:0]            row_present;
  logic        [   NC-1:0]            col_present;
  logic        [   NR-1:0]            row_free;
  logic        [   NC-1:0]            col_free;
  logic        [   NR-1:0]            row_cover;
  logic        [   NC-1:0]            col_cover;
  logic        [   NR-1:0][ROW_W-1:0] row_addr;
  logic        [   NC-1:0][BIT_W-1:0] col_io;
  logic        [      2:0]            rows_left;
  logic        [      1:0]            cols_left;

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
  // Match stage
  // ==========================================================================

  logic                              accept;
  logic       [ BITS-1:0]            in_bit_en;
  logic       [ BITS-1:0][BIT_W-1:0] in_bit;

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

  assign accept       = fail_valid_i && phase_q == PHASE_COLLECT;
  assign in_bit[0]    = first_bit_i;
  assign in_bit[1]    = last_bit_i;
  assign in_bit_en[0] = bit_count_i != '0;
  assign in_bit_en[1] = bit_count_i >= BIT_W'(2) && last_bit_i != first_bit_i;

  // The fail now in the update stage changes the list and the spares at the
  // end of this cycle, so it is compared here for forwarding.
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
    end else begin
      upd_valid_q <= accept && !start_i;
      if (accept) begin
        upd_row_q    <= fail_row_i;
        upd_bit_en_q <= in_bit_en;
        upd_bit_q    <= in_bit;
        upd_wide_q   <= bit_count_i > BIT_W'(BITS);
        for (int i = 0; i < int'(SLOTS); i++) begin
          upd_list_row_q[i] <= list_row_q[i] == fail_row_i;
          for (int b = 0; b < int'(BITS); b++) upd_list_io_q[b][i] <= list_io_q[i] == in_bit[b];
        end
        for (int k = 0; k < int'(NR); k++) upd_spare_row_q[k] <= row_addr[k] == fail_row_i;
        for (int b = 0; b < int'(BITS); b++) begin
          for (int k = 0; k < int'(NC); k++) upd_spare_col_q[b][k] <= col_io[k] == in_bit[b];
          for (int a = 0; a < int'(BITS); a++) upd_prev_io_q[b][a] <= upd_bit_q[a] == in_bit[b];
        end
        upd_prev_row_q <= upd_row_q == fail_row_i;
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

  slot_mask_t            row_hit;
  slot_mask_t [BITS-1:0] io_hit;
  logic                  row_covered;
  logic       [BITS-1:0] bit_covered;
  logic       [BITS-1:0] bit_live;
  logic       [BITS-1:0] bit_listed;
  logic       [BITS-1:0] bit_fresh;
  tally_t                row_count;
  tally_t     [BITS-1:0] col_count;
  logic                  upd_active;
  logic                  upd_row_must;
  logic       [BITS-1:0] upd_col_must;
  logic       [BITS-1:0] upd_append;

  assign upd_active = upd_valid_q && !unrepairable_q;

  always_comb begin
    for (int i = 0; i < int'(SLOTS); i++) begin
      row_hit[i] = list_valid_q[i] &&
                   ((fwd_slot_q[0][i] || fwd_slot_q[1][i]) ? upd_prev_row_q : upd_list_row_q[i]);
      for (int b = 0; b < int'(BITS); b++) begin
        io_hit[b][i] = list_valid_q[i] &&
                       (fwd_slot_q[0][i] ? upd_prev_io_q[b][0] :
                        fwd_slot_q[1][i] ? upd_prev_io_q[b][1] : upd_list_io_q[b][i]);
      end
    end

    row_covered = 1'b0;
    for (int k = 0; k < int'(NR); k++) begin
      if (row_cover[k] && (fwd_row_q[k] ? upd_prev_row_q : upd_spare_row_q[k])) row_covered = 1'b1;
    end

    for (int b = 0; b < int'(BITS); b++) begin
      bit_covered[b] = 1'b0;
      for (int k = 0; k < int'(NC); k++) begin
        if (col_cover[k] &&
            (fwd_col_q[k] ? upd_prev_io_q[b][fwd_col_bit_q[k]] : upd_spare_col_q[b][k])) begin
          bit_covered[b] = 1'b1;
        end
      end
      bit_live[b]   = upd_bit_en_q[b] && !bit_covered[b];
      bit_listed[b] = |(row_hit & io_hit[b]);
      bit_fresh[b]  = bit_live[b] && !bit_listed[b];
    end

    row_count = tally(row_hit) + tally_t'(bit_fresh[0]) + tally_t'(bit_fresh[1]);
    upd_row_must = upd_active && !row_covered && (upd_wide_q || row_count > tally_t'(cols_free0_q));

    for (int b = 0; b < int'(BITS); b++) begin
      col_count[b] = tally(io_hit[b]) + tally_t'(bit_fresh[b]);
      upd_col_must[b] = upd_active && !row_covered && !upd_row_must && bit_live[b] &&
                        col_count[b] > tally_t'(rows_free0_q);
      upd_append[b]   = upd_active && !row_covered && !upd_row_must && bit_fresh[b] &&
                        !upd_col_must[b];
    end
  end

  // ==========================================================================
  // Final search
  // ==========================================================================

  slot_mask_t must_row;
  slot_mask_t must_row_group;
  slot_mask_t must_col;
  slot_mask_t must_col_group;
  logic       found;
  logic       second_en;
  slot_mask_t second;
  logic       second_same;
  slot_mask_t covered;
  slot_mask_t lead;
  slot_mask_t lead_group;

  sno_bira_search #(
      .CFG(CFG)
  ) u_search (
      .valid_i         (list_valid_q),
      .row_i           (list_row_q),
      .io_i            (list_io_q),
      .rows_left_i     (rows_left),
      .cols_left_i     (cols_left),
      .first_en_i      (first_en_q),
      .first_i         (first_q),
      .must_row_o      (must_row),
      .must_row_group_o(must_row_group),
      .must_col_o      (must_col),
      .must_col_group_o(must_col_group),
      .found_o         (found),
      .second_en_o     (second_en),
      .second_o        (second),
      .second_same_o   (second_same),
      .covered_o       (covered),
      .lead_o          (lead),
      .lead_group_o    (lead_group)
  );

  logic       [ROW_W-1:0] must_row_addr;
  logic       [BIT_W-1:0] must_col_io;
  logic       [BIT_W-1:0] first_io;
  logic       [BIT_W-1:0] second_io;
  logic       [ROW_W-1:0] lead_row;
  slot_mask_t             next_first;

  always_comb begin
    must_row_addr = '0;
    must_col_io   = '0;
    first_io      = '0;
    second_io     = '0;
    lead_row      = '0;
    for (int i = 0; i < int'(SLOTS); i++) begin
      if (must_row[i]) must_row_addr = list_row_q[i];
      if (must_col[i]) must_col_io = list_io_q[i];
      if (first_q[i]) first_io = list_io_q[i];
      if (second[i]) second_io = list_io_q[i];
      if (lead[i]) lead_row = list_row_q[i];
    end
  end

  // Next first column: the lowest valid entry above the current one
  always_comb begin
    slot_mask_t above;
    above = '0;
    if (!first_en_q) begin
      above = '1;
    end else begin
      for (int i = 0; i < int'(SLOTS); i++) begin
        for (int j = 0; j < i; j++) begin
          if (first_q[j]) above[i] = 1'b1;
        end
      end
    end
    next_first = lowest(list_valid_q & above);
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  logic                              row_req;
  logic       [ROW_W-1:0]            row_req_addr;
  logic       [ BITS-1:0]            col_req;
  logic       [ BITS-1:0][BIT_W-1:0] col_req_io;
  slot_mask_t                        invalidate;
  logic       [ BITS-1:0]            append;
  logic                              fail_search;
  logic                              search_step;
  phase_e                            phase_next;

  always_comb begin
    row_req      = 1'b0;
    row_req_addr = '0;
    col_req      = '0;
    col_req_io   = '0;
    invalidate   = '0;
    append       = '0;
    fail_search  = 1'b0;
    search_step  = 1'b0;
    phase_next   = phase_q;

    if (upd_valid_q) begin
      row_req      = upd_row_must;
      row_req_addr = upd_row_q;
      col_req      = upd_col_must;
      col_req_io   = upd_bit_q;
      append       = upd_append;
      if (upd_row_must) invalidate = row_hit;
      for (int b = 0; b < int'(BITS); b++) begin
        if (upd_col_must[b]) invalidate = invalidate | io_hit[b];
      end
    end else if (unrepairable_q && phase_q inside {PHASE_CASCADE, PHASE_SEARCH, PHASE_ROWS}) begin
      phase_next = PHASE_FINAL;
    end else begin
      unique case (phase_q)
        PHASE_CASCADE: begin
          row_req       = |must_row;
          row_req_addr  = must_row_addr;
          col_req[0]    = |must_col;
          col_req_io[0] = must_col_io;
          invalidate    = must_row_group | must_col_group;
          if (!(|must_row) && !(|must_col)) phase_next = PHASE_SEARCH;
        end
        PHASE_SEARCH: begin
          if (found) begin
            col_req[0]    = first_en_q;
            col_req_io[0] = first_io;
            col_req[1]    = second_en && !second_same;
            col_req_io[1] = second_io;
            invalidate    = covered;
            phase_next    = PHASE_ROWS;
          end else if (cols_left >= 2'd2 && |next_first) begin
            search_step = 1'b1;
          end else begin
            fail_search = 1'b1;
            phase_next  = PHASE_FINAL;
          end
        end
        PHASE_ROWS: begin
          row_req      = |lead;
          row_req_addr = lead_row;
          invalidate   = lead_group;
          if ((list_valid_q & ~lead_group) == '0) phase_next = PHASE_FINAL;
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Spare allocation
  // ==========================================================================

  logic [NR-1:0] row_pick;
  logic [NC-1:0] col_pick_first;
  logic [NC-1:0] col_pick_second;
  logic [NC-1:0] col_grant;
  logic [NC-1:0] col_grant_bit;
  logic          short;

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

    short = (row_req && row_free == '0) ||
            (|col_req && col_free == '0) ||
            (&col_req && col_pick_second == '0);
  end

  // ==========================================================================
  // Fail list write
  // ==========================================================================

  slot_mask_t            open_slots;
  slot_mask_t            slot_first;
  slot_mask_t            slot_second;
  slot_mask_t [BITS-1:0] write_slot;
  tally_t                list_after;
  logic                  over_bound;
  logic                  over_list;

  always_comb begin
    open_slots  = (LIST_SIZE > 0) ? (~list_valid_q | invalidate) : '0;
    slot_first  = lowest(open_slots);
    slot_second = lowest(open_slots & ~slot_first);
    list_after  = tally(list_valid_q & ~invalidate) + tally_t'(append[0]) + tally_t'(append[1]);
    over_bound  = |append && list_after > bound_q;
    over_list   = |append && !over_bound && list_after > tally_t'(LIST_SIZE);
    write_slot  = '0;
    if (!over_bound && !over_list) begin
      if (append[0]) begin
        write_slot[0] = slot_first;
        if (append[1]) write_slot[1] = slot_second;
      end else if (append[1]) begin
        write_slot[1] = slot_first;
      end
    end
  end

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
      phase_q        <= PHASE_IDLE;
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
      list_valid_q   <= '0;
      list_row_q     <= '0;
      list_io_q      <= '0;
      first_en_q     <= 1'b0;
      first_q        <= '0;
      fwd_slot_q     <= '0;
      fwd_row_q      <= '0;
      fwd_col_q      <= '0;
      fwd_col_bit_q  <= '0;
    end else if (start_i) begin
      phase_q        <= PHASE_COLLECT;
      entry_q        <= entry_i;
      rows_free0_q   <= start_rows_free;
      cols_free0_q   <= start_cols_free;
      bound_q        <= tally_t'(2 * start_rows_free * start_cols_free);
      unrepairable_q <= 1'b0;
      overflowed_q   <= 1'b0;
      row_new_q      <= '0;
      col_new_q      <= '0;
      list_valid_q   <= '0;
      first_en_q     <= 1'b0;
      first_q        <= '0;
      fwd_slot_q     <= '0;
      fwd_row_q      <= '0;
      fwd_col_q      <= '0;
      fwd_col_bit_q  <= '0;
    end else begin
      phase_q <= phase_next;
      if (phase_q == PHASE_COLLECT && finish_i) phase_q <= PHASE_CASCADE;
      if (phase_q == PHASE_FINAL) phase_q <= PHASE_IDLE;

      // Spares
      fwd_row_q     <= '0;
      fwd_col_q     <= '0;
      fwd_col_bit_q <= '0;
      if (short || fail_search) begin
        unrepairable_q <= 1'b1;
      end else begin
        if (row_req) begin
          for (int k = 0; k < int'(NR); k++) begin
            if (row_pick[k]) begin
              row_new_q[k]      <= 1'b1;
              row_new_addr_q[k] <= row_req_addr;
            end
          end
          fwd_row_q <= row_pick;
        end
        for (int k = 0; k < int'(NC); k++) begin
          if (col_grant[k]) begin
            col_new_q[k]    <= 1'b1;
            col_new_io_q[k] <= col_req_io[col_grant_bit[k]];
          end
        end
        fwd_col_q     <= col_grant;
        fwd_col_bit_q <= col_grant_bit;
      end

      // Fail list
      if (over_bound) unrepairable_q <= 1'b1;
      if (over_list) overflowed_q <= 1'b1;
      list_valid_q <= (list_valid_q & ~invalidate) | write_slot[0] | write_slot[1];
      for (int i = 0; i < int'(SLOTS); i++) begin
        for (int b = 0; b < int'(BITS); b++) begin
          if (write_slot[b][i]) begin
            list_row_q[i] <= upd_row_q;
            list_io_q[i]  <= upd_bit_q[b];
          end
        end
      end
      fwd_slot_q <= write_slot;

      // Search position
      if (search_step) begin
        first_en_q <= 1'b1;
        first_q    <= next_first;
      end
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
      end else if (phase_q == PHASE_FINAL) begin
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
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    fail_valid_i |-> phase_q == PHASE_COLLECT || start_i);

  new_spares_were_free :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    phase_q != PHASE_IDLE |-> (row_new_q & ~row_present) == '0 && (col_new_q & ~col_present) == '0);

  rows_left_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    phase_q != PHASE_IDLE |-> 32'(rows_left) + 32'($countones(
      row_new_q
  )) == 32'(rows_free0_q));

  cols_left_consistent :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    phase_q != PHASE_IDLE |-> 32'(cols_left) + 32'($countones(
      col_new_q
  )) == 32'(cols_free0_q));

  list_within_size :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) 32'($countones(
      list_valid_q
  )) <= LIST_SIZE);

  repairable_leaves_no_fail :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    phase_q == PHASE_FINAL && result_status == BIRA_REPAIRABLE |-> list_valid_q == '0);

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
