// ============================================================================
// sno_collar_repair.sv : collar repair chain and update stage
// ============================================================================

module sno_collar_repair #(
    parameter sno_pkg::sno_cfg_t CFG = sno_pkg::SNO_CFG_DEFAULT
) (
    input  logic                                     clk_i,
    input  logic                                     rst_n_i,
    input  logic                                     chain_i,
    output logic                                     chain_o,
    input  logic                                     chain_shift_i,
    input  logic                                     chain_update_i,
    input  logic                                     chain_capture_i,
    input  logic                                     load_i,
    input  logic              [sno_pkg::CHAIN_W-1:0] repair_i,
    output logic              [sno_pkg::CHAIN_W-1:0] update_o,
    output sno_pkg::sno_red_t                        red_o
);

  import sno_pkg::*;

  localparam int unsigned SPARE_ROWS = int'(CFG.spare_rows);
  localparam int unsigned SPARE_COLS = int'(CFG.spare_cols);

  logic           [       CHAIN_W-1:0] shift_q;
  logic           [       CHAIN_W-1:0] update_q;
  sno_spare_row_t [MAX_SPARE_ROWS-1:0] rows;
  sno_spare_col_t [MAX_SPARE_COLS-1:0] cols;
  // The applied flag travels with the entry but drives no pin.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                applied;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Shift stage
  // ==========================================================================

  // Bit 0 leaves first, so the word arrives least significant bit first.
  // A capture loads the update stage, so a readback shifts out what drives
  // the pins.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      shift_q <= '0;
    end else if (chain_capture_i) begin
      shift_q <= update_q;
    end else if (chain_shift_i) begin
      shift_q <= {chain_i, shift_q[CHAIN_W-1:1]};
    end
  end

  assign chain_o = shift_q[0];

  // ==========================================================================
  // Update stage
  // ==========================================================================

  // A write from the test bus wins over a chain update. Both never meet in
  // practice, because the hub moves the chain only while no controller runs.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      update_q <= '0;
    end else if (load_i) begin
      update_q <= repair_i;
    end else if (chain_update_i) begin
      update_q <= shift_q;
    end
  end

  assign update_o = update_q;

  // ==========================================================================
  // Redundancy pins
  // ==========================================================================

  assign {applied, cols, rows} = update_q;

  always_comb begin
    red_o = '0;
    for (int spare = 0; spare < int'(MAX_SPARE_ROWS); spare++) begin
      if (spare < int'(SPARE_ROWS) && rows[spare].state == SPARE_USED) begin
        red_o.row_en[spare]   = 1'b1;
        red_o.row_addr[spare] = rows[spare].row;
      end
    end
    for (int spare = 0; spare < int'(MAX_SPARE_COLS); spare++) begin
      if (spare < int'(SPARE_COLS) && cols[spare].state == SPARE_USED) begin
        red_o.col_en[spare] = 1'b1;
        red_o.col_io[spare] = cols[spare].io;
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  a_one_chain_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) $onehot0(
      {chain_shift_i, chain_update_i, chain_capture_i}
  ))
  else $error("more than one chain strobe in a cycle");

  a_capture_copies_update :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) chain_capture_i |=> (shift_q == $past(
      update_q
  )))
  else $error("capture did not copy the update stage");
`endif

endmodule
