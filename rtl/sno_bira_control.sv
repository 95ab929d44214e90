// ============================================================================
// sno_bira_control.sv : analysis phases and spare requests
// ============================================================================

module sno_bira_control #(
    parameter  sno_pkg::sno_cfg_t CFG   = sno_pkg::SNO_CFG_DEFAULT,
    localparam int unsigned       SLOTS = (CFG.fail_list > 0) ? int'(CFG.fail_list) : 1,
    localparam int unsigned       BITS  = 2
) (
    input  logic                                          clk_i,
    input  logic                                          rst_n_i,
    input  logic                                          start_i,
    input  logic                                          finish_i,
    input  logic                                          unrepairable_i,
    input  logic [               2:0]                     rows_left_i,
    input  logic [               1:0]                     cols_left_i,
    input  logic [         SLOTS-1:0]                     list_valid_i,
    input  logic [         SLOTS-1:0][sno_pkg::ROW_W-1:0] list_row_i,
    input  logic [         SLOTS-1:0][sno_pkg::BIT_W-1:0] list_io_i,
    input  logic [         SLOTS-1:0][         SLOTS-1:0] same_row_i,
    input  logic [         SLOTS-1:0][         SLOTS-1:0] same_io_i,
    input  logic                                          pairs_ready_i,
    input  logic                                          upd_valid_i,
    input  logic [sno_pkg::ROW_W-1:0]                     upd_row_i,
    input  logic [          BITS-1:0][sno_pkg::BIT_W-1:0] upd_bit_i,
    input  logic                                          upd_row_must_i,
    input  logic [          BITS-1:0]                     upd_col_must_i,
    input  logic [         SLOTS-1:0]                     upd_drop_i,
    output logic                                          idle_o,
    output logic                                          collecting_o,
    output logic                                          final_o,
    output logic                                          row_req_o,
    output logic [sno_pkg::ROW_W-1:0]                     row_req_addr_o,
    output logic [          BITS-1:0]                     col_req_o,
    output logic [          BITS-1:0][sno_pkg::BIT_W-1:0] col_req_io_o,
    output logic [         SLOTS-1:0]                     invalidate_o,
    output logic                                          fail_search_o
);

  import sno_pkg::*;

  typedef logic [SLOTS-1:0] slot_mask_t;

  typedef enum logic [2:0] {
    PHASE_IDLE    = 3'd0,
    PHASE_COLLECT = 3'd1,
    PHASE_CASCADE = 3'd2,
    PHASE_SEARCH  = 3'd3,
    PHASE_ROWS    = 3'd4,
    PHASE_FINAL   = 3'd5
  } phase_e;

  function automatic slot_mask_t lowest(slot_mask_t mask);
    slot_mask_t pick;
    pick = '0;
    for (int i = int'(SLOTS) - 1; i >= 0; i--) begin
      if (mask[i]) pick = slot_mask_t'(1) << i;
    end
    return pick;
  endfunction

  phase_e                 phase_q;
  logic                   first_en_q;
  slot_mask_t             first_q;
  logic       [BIT_W-1:0] first_io_q;
  slot_mask_t             first_cover_q;

  // ==========================================================================
  // Final search
  // ==========================================================================

  slot_mask_t             must_row;
  slot_mask_t             must_row_group;
  slot_mask_t             must_col;
  slot_mask_t             must_col_group;
  logic                   found;
  logic                   second_en;
  slot_mask_t             second;
  logic                   second_same;
  slot_mask_t             covered;
  slot_mask_t             lead;
  slot_mask_t             lead_group;

  sno_bira_search #(
      .CFG(CFG)
  ) u_search (
      .valid_i         (list_valid_i),
      .same_row_i      (same_row_i),
      .same_io_i       (same_io_i),
      .rows_left_i     (rows_left_i),
      .cols_left_i     (cols_left_i),
      .first_en_i      (first_en_q),
      .first_cover_i   (first_cover_q),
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
  logic       [BIT_W-1:0] next_first_io;
  slot_mask_t             next_first_cover;
  logic       [BIT_W-1:0] second_io;
  logic       [ROW_W-1:0] lead_row;
  slot_mask_t             next_first;

  always_comb begin
    must_row_addr    = '0;
    must_col_io      = '0;
    next_first_io    = '0;
    next_first_cover = '0;
    second_io        = '0;
    lead_row         = '0;
    for (int i = 0; i < int'(SLOTS); i++) begin
      if (must_row[i]) must_row_addr = list_row_i[i];
      if (must_col[i]) must_col_io = list_io_i[i];
      if (next_first[i]) next_first_io = list_io_i[i];
      if (next_first[i]) next_first_cover = same_io_i[i];
      if (second[i]) second_io = list_io_i[i];
      if (lead[i]) lead_row = list_row_i[i];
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
    next_first = lowest(list_valid_i & above);
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  logic                              row_req;
  logic       [ROW_W-1:0]            row_req_addr;
  logic       [ BITS-1:0]            col_req;
  logic       [ BITS-1:0][BIT_W-1:0] col_req_io;
  slot_mask_t                        invalidate;
  logic                              fail_search;
  phase_e                            phase_next;

  always_comb begin
    row_req      = 1'b0;
    row_req_addr = '0;
    col_req      = '0;
    col_req_io   = '0;
    invalidate   = '0;
    fail_search  = 1'b0;
    phase_next   = phase_q;

    if (upd_valid_i) begin
      row_req      = upd_row_must_i;
      row_req_addr = upd_row_i;
      col_req      = upd_col_must_i;
      col_req_io   = upd_bit_i;
      invalidate   = upd_drop_i;
    end else if (unrepairable_i && phase_q inside {PHASE_CASCADE, PHASE_SEARCH, PHASE_ROWS}) begin
      phase_next = PHASE_FINAL;
    end else begin
      unique case (phase_q)
        // Late slot pairs lag a list write by one cycle, and the cascade
        // waits for them.
        PHASE_CASCADE: begin
          if (pairs_ready_i) begin
            row_req       = |must_row;
            row_req_addr  = must_row_addr;
            col_req[0]    = |must_col;
            col_req_io[0] = must_col_io;
            invalidate    = must_row_group | must_col_group;
            if (!(|must_row) && !(|must_col)) phase_next = PHASE_SEARCH;
          end
        end
        PHASE_SEARCH: begin
          if (found) begin
            col_req[0]    = first_en_q;
            col_req_io[0] = first_io_q;
            col_req[1]    = second_en && !second_same;
            col_req_io[1] = second_io;
            invalidate    = covered;
            phase_next    = PHASE_ROWS;
          end else if (cols_left_i < 2'd2 || next_first == '0) begin
            fail_search = 1'b1;
            phase_next  = PHASE_FINAL;
          end
        end
        PHASE_ROWS: begin
          row_req      = |lead;
          row_req_addr = lead_row;
          invalidate   = lead_group;
          if ((list_valid_i & ~lead_group) == '0) phase_next = PHASE_FINAL;
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      phase_q    <= PHASE_IDLE;
      first_en_q <= 1'b0;
      first_q    <= '0;
      first_io_q <= '0;
      first_cover_q <= '0;
    end else if (start_i) begin
      phase_q    <= PHASE_COLLECT;
      first_en_q <= 1'b0;
      first_q    <= '0;
      first_io_q <= '0;
      first_cover_q <= '0;
    end else begin
      phase_q <= phase_next;
      if (phase_q == PHASE_COLLECT && finish_i) phase_q <= PHASE_CASCADE;
      if (phase_q == PHASE_FINAL) phase_q <= PHASE_IDLE;

      // The list holds still during the search, so the first column's IO and
      // the entries it covers are kept here, not found every cycle. They are
      // loaded in every search cycle, because the search reads them no more
      // after the cycle that finds its columns or fails, and this keeps the
      // load off the column search.
      if (phase_q == PHASE_SEARCH) begin
        first_en_q <= 1'b1;
        first_q    <= next_first;
        first_io_q <= next_first_io;
        first_cover_q <= next_first_cover;
      end
    end
  end

  assign idle_o         = phase_q == PHASE_IDLE;
  assign collecting_o   = phase_q == PHASE_COLLECT;
  assign final_o        = phase_q == PHASE_FINAL;
  assign row_req_o      = row_req;
  assign row_req_addr_o = row_req_addr;
  assign col_req_o      = col_req;
  assign col_req_io_o   = col_req_io;
  assign invalidate_o   = invalidate;
  assign fail_search_o  = fail_search;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  first_cover_only_with_first :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !first_en_q |-> first_cover_q == '0);

  search_reads_current_pairs :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    phase_q inside {PHASE_SEARCH, PHASE_ROWS} |-> pairs_ready_i && !upd_valid_i);
`endif

endmodule
