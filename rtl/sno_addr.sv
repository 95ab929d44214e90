// ============================================================================
// sno_addr.sv : sweep counters and per-collar scramble table
// ============================================================================

module sno_addr #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT,
    parameter int unsigned       IDX = 0
) (
    input  logic                                            clk_i,
    input  logic                                            rst_n_i,
    // Collar selection
    input  logic                                            load_i,
    input  logic                    [sno_pkg::COLLAR_W-1:0] collar_i,
    input  logic                                            scramble_en_i,
    output sno_pkg::sno_port_type_e                         collar_port_type_o,
    output logic                    [ sno_pkg::WIDTH_W-1:0] collar_width_o,
    output logic                    [   sno_pkg::LAT_W-1:0] collar_latency_o,
    // Sweep control
    input  logic                                            start_i,
    input  logic                                            start_down_i,
    input  logic                                            step_i,
    input  logic                                            down_i,
    input  logic                                            col_fast_i,
    output logic                                            last_o,
    // Current address
    output logic                    [  sno_pkg::ADDR_W-1:0] addr_o,
    output logic                    [   sno_pkg::ROW_W-1:0] row_o,
    output logic                    [   sno_pkg::COL_W-1:0] col_o,
    output logic                    [  sno_pkg::ADDR_W-1:0] sweep_o,
    // Previous address in sweep order
    output logic                                            prev_valid_o,
    output logic                    [  sno_pkg::ADDR_W-1:0] prev_addr_o,
    output logic                                            prev_row_parity_o,
    output logic                                            prev_col_parity_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Scramble table
  // ==========================================================================

  localparam int unsigned COLLARS = MAX_COLLARS_PER_CTRL;
  localparam int unsigned SHIFT_W = 3;

  typedef struct packed {
    logic [ROW_W-1:0]   rows_m1;
    logic [COL_W-1:0]   mux_m1;
    logic [SHIFT_W-1:0] mux_log2;
    logic [ADDR_W-1:0]  depth_m1;
    sno_row_perm_t      row_perm;
  } geometry_t;

  // Local indices past collars_per_ctrl repeat collar 0 of the controller.
  function automatic geometry_t geometry_of(int unsigned local_index);
    sno_collar_cfg_t entry;
    geometry_t       geometry;
    int unsigned     global_index;
    global_index = IDX * int'(CFG.collars_per_ctrl);
    if (local_index < int'(CFG.collars_per_ctrl)) global_index += local_index;
    if (global_index >= MAX_COLLARS) global_index = 0;
    entry             = CFG.collar[global_index];
    geometry.rows_m1  = ROW_W'(collar_rows(entry) - 1);
    geometry.mux_m1   = COL_W'(int'(entry.mux) - 1);
    geometry.mux_log2 = SHIFT_W'(clog2(int'(entry.mux)));
    geometry.depth_m1 = ADDR_W'(int'(entry.depth) - 1);
    geometry.row_perm = entry.row_perm;
    return geometry;
  endfunction

  function automatic geometry_t [COLLARS-1:0] geometry_table();
    geometry_t [COLLARS-1:0] table_value;
    for (int unsigned k = 0; k < COLLARS; k++) table_value[k] = geometry_of(k);
    return table_value;
  endfunction

  function automatic sno_collar_cfg_t [COLLARS-1:0] entry_table();
    sno_collar_cfg_t [COLLARS-1:0] table_value;
    int unsigned                   global_index;
    for (int unsigned k = 0; k < COLLARS; k++) begin
      global_index = IDX * int'(CFG.collars_per_ctrl);
      if (k < int'(CFG.collars_per_ctrl)) global_index += k;
      if (global_index >= MAX_COLLARS) global_index = 0;
      table_value[k] = CFG.collar[global_index];
    end
    return table_value;
  endfunction

  localparam geometry_t [COLLARS-1:0] GEOMETRY = geometry_table();
  localparam sno_collar_cfg_t [COLLARS-1:0] ENTRY = entry_table();

  geometry_t geometry_q;
  logic      scramble_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      geometry_q <= GEOMETRY[0];
      scramble_q <= 1'b0;
    end else if (load_i) begin
      geometry_q <= GEOMETRY[collar_i];
      scramble_q <= scramble_en_i;
    end
  end

  // Read straight from the table, because the sequencer needs them in the
  // cycle of the start pulse.
  assign collar_port_type_o = ENTRY[collar_i].port_type;
  assign collar_width_o     = ENTRY[collar_i].width;
  assign collar_latency_o   = ENTRY[collar_i].latency;

  // ==========================================================================
  // Sweep counters
  // ==========================================================================

  logic [ ROW_W-1:0] row_q;
  logic [ COL_W-1:0] col_q;
  logic [ADDR_W-1:0] sweep_q;
  logic              row_first;
  logic              row_last;
  logic              col_first;
  logic              col_last;

  assign row_first = row_q == '0;
  assign row_last  = row_q == geometry_q.rows_m1;
  assign col_first = col_q == '0;
  assign col_last  = col_q == geometry_q.mux_m1;
  assign last_o    = down_i ? (row_first && col_first) : (row_last && col_last);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      row_q   <= '0;
      col_q   <= '0;
      sweep_q <= '0;
    end else if (load_i) begin
      row_q   <= '0;
      col_q   <= '0;
      sweep_q <= '0;
    end else if (start_i) begin
      row_q   <= start_down_i ? geometry_q.rows_m1 : '0;
      col_q   <= start_down_i ? geometry_q.mux_m1 : '0;
      sweep_q <= start_down_i ? geometry_q.depth_m1 : '0;
    end else if (step_i) begin
      sweep_q <= down_i ? sweep_q - ADDR_W'(1) : sweep_q + ADDR_W'(1);
      if (!col_fast_i) begin
        if (!down_i) begin
          row_q <= row_last ? '0 : row_q + ROW_W'(1);
          if (row_last) col_q <= col_q + COL_W'(1);
        end else begin
          row_q <= row_first ? geometry_q.rows_m1 : row_q - ROW_W'(1);
          if (row_first) col_q <= col_q - COL_W'(1);
        end
      end else begin
        if (!down_i) begin
          col_q <= col_last ? '0 : col_q + COL_W'(1);
          if (col_last) row_q <= row_q + ROW_W'(1);
        end else begin
          col_q <= col_first ? geometry_q.mux_m1 : col_q - COL_W'(1);
          if (col_first) row_q <= row_q - ROW_W'(1);
        end
      end
    end
  end

  // ==========================================================================
  // Previous address and neighbor test
  // ==========================================================================

  // The previous address is a neighbor unless the step into the current one
  // wrapped the fast counter.
  logic [ROW_W-1:0] prev_row;
  logic [COL_W-1:0] prev_col;

  always_comb begin
    prev_row     = row_q;
    prev_col     = col_q;
    prev_valid_o = 1'b0;
    if (!col_fast_i) begin
      prev_row     = down_i ? row_q + ROW_W'(1) : row_q - ROW_W'(1);
      prev_valid_o = down_i ? !row_last : !row_first;
    end else begin
      prev_col     = down_i ? col_q + COL_W'(1) : col_q - COL_W'(1);
      prev_valid_o = down_i ? !col_last : !col_first;
    end
  end

  assign prev_row_parity_o = prev_row[0];
  assign prev_col_parity_o = prev_col[0];

  // ==========================================================================
  // Logical address
  // ==========================================================================

  function automatic logic [ADDR_W-1:0] macro_address(logic [ROW_W-1:0] row, logic [COL_W-1:0] col,
                                                      sno_row_perm_t row_perm,
                                                      logic [SHIFT_W-1:0] mux_log2, logic scramble);
    logic [2**PERM_W-1:0] source;
    logic [    ROW_W-1:0] logical;
    source = (2 ** PERM_W)'(row);
    for (int unsigned j = 0; j < ROW_W; j++) logical[j] = source[row_perm[j]];
    if (!scramble) logical = row;
    return (ADDR_W'(logical) << mux_log2) | ADDR_W'(col);
  endfunction

  assign addr_o = macro_address(row_q, col_q, geometry_q.row_perm, geometry_q.mux_log2, scramble_q);
  assign prev_addr_o = macro_address(
      prev_row, prev_col, geometry_q.row_perm, geometry_q.mux_log2, scramble_q
  );
  assign row_o = row_q;
  assign col_o = col_q;
  assign sweep_o = sweep_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_row_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) row_q <= geometry_q.rows_m1);
  a_col_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) col_q <= geometry_q.mux_m1);
  a_sweep_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) sweep_q <= geometry_q.depth_m1);
  a_no_step_past_end :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) step_i && !start_i |-> !last_o);
`endif

endmodule
