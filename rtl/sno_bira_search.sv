// ============================================================================
// sno_bira_search.sv : fail list cascade and spare column search
// ============================================================================

module sno_bira_search #(
    parameter  sno_pkg::sno_cfg_t CFG     = sno_pkg::SNO_CFG_DEFAULT,
    localparam int unsigned       SLOTS   = (CFG.fail_list > 0) ? int'(CFG.fail_list) : 1,
    localparam int unsigned       TALLY_W = 6
) (
    input  logic [SLOTS-1:0]            valid_i,
    input  logic [SLOTS-1:0][SLOTS-1:0] same_row_i,
    input  logic [SLOTS-1:0][SLOTS-1:0] same_io_i,
    input  logic [      2:0]            rows_left_i,
    input  logic [      1:0]            cols_left_i,
    input  logic                        first_en_i,
    input  logic [SLOTS-1:0]            first_cover_i,
    output logic [SLOTS-1:0]            must_row_o,
    output logic [SLOTS-1:0]            must_row_group_o,
    output logic [SLOTS-1:0]            must_col_o,
    output logic [SLOTS-1:0]            must_col_group_o,
    output logic                        found_o,
    output logic                        second_en_o,
    output logic [SLOTS-1:0]            second_o,
    output logic                        second_same_o,
    output logic [SLOTS-1:0]            covered_o,
    output logic [SLOTS-1:0]            lead_o,
    output logic [SLOTS-1:0]            lead_group_o
);

  typedef logic [SLOTS-1:0] slot_mask_t;

  function automatic logic [TALLY_W-1:0] tally(slot_mask_t mask);
    logic [TALLY_W-1:0] total;
    total = '0;
    for (int i = 0; i < int'(SLOTS); i++) total = total + TALLY_W'(mask[i]);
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
  // Must-repair lines with the spares left
  // ==========================================================================

  slot_mask_t row_over;
  slot_mask_t col_over;

  always_comb begin
    for (int i = 0; i < int'(SLOTS); i++) begin
      row_over[i] = valid_i[i] && tally(valid_i & same_row_i[i]) > TALLY_W'(cols_left_i);
      col_over[i] = valid_i[i] && tally(valid_i & same_io_i[i]) > TALLY_W'(rows_left_i);
    end
  end

  assign must_row_o = lowest(row_over);
  assign must_col_o = lowest(col_over);

  always_comb begin
    must_row_group_o = '0;
    must_col_group_o = '0;
    for (int i = 0; i < int'(SLOTS); i++) begin
      if (must_row_o[i]) must_row_group_o = valid_i & same_row_i[i];
      if (must_col_o[i]) must_col_group_o = valid_i & same_io_i[i];
    end
  end

  // ==========================================================================
  // Column candidates
  // ==========================================================================

  // Candidate SLOTS takes no second column. Every candidate shares the first
  // column, so one cycle tries all second columns for one first column. The
  // entries of the first column are zero while there is none.
  slot_mask_t [SLOTS:0] column_cover;
  slot_mask_t [SLOTS:0] leaders;
  logic       [SLOTS:0] fits;
  logic                 second_allowed;

  assign second_allowed = first_en_i ? (cols_left_i >= 2'd2) : (cols_left_i >= 2'd1);

  always_comb begin
    for (int candidate = 0; candidate <= int'(SLOTS); candidate++) begin
      slot_mask_t open;
      column_cover[candidate] = first_cover_i;
      if (candidate < int'(SLOTS))
        column_cover[candidate] = column_cover[candidate] | same_io_i[candidate];
      open = valid_i & ~column_cover[candidate];
      for (int i = 0; i < int'(SLOTS); i++) begin
        leaders[candidate][i] = open[i] && ((open & same_row_i[i] & ((slot_mask_t'(1) << i) - 1)) == '0);
      end
      fits[candidate] = tally(leaders[candidate]) <= TALLY_W'(rows_left_i);
      if (candidate < int'(SLOTS)) begin
        fits[candidate] = fits[candidate] && second_allowed && valid_i[candidate];
      end
    end
  end

  // The no-column candidate is preferred, then the lowest entry.
  always_comb begin
    found_o       = fits[SLOTS];
    second_en_o   = 1'b0;
    second_o      = '0;
    covered_o     = valid_i & column_cover[SLOTS];
    second_same_o = 1'b0;
    if (!fits[SLOTS]) begin
      second_o = lowest(fits[SLOTS-1:0]);
      found_o  = |second_o;
      for (int i = 0; i < int'(SLOTS); i++) begin
        if (second_o[i]) begin
          second_en_o   = 1'b1;
          covered_o     = valid_i & column_cover[i];
          second_same_o = |(first_cover_i & second_o);
        end
      end
    end
  end

  // ==========================================================================
  // Lowest open entry
  // ==========================================================================

  assign lead_o = lowest(valid_i);

  always_comb begin
    lead_group_o = '0;
    for (int i = 0; i < int'(SLOTS); i++) begin
      if (lead_o[i]) lead_group_o = valid_i & same_row_i[i];
    end
  end

endmodule
