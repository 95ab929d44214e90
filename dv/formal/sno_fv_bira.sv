// ============================================================================
// sno_fv_bira.sv : redundancy analysis cover and spare proof
// ============================================================================

module sno_fv_bira (
    input logic                                        clk_i,
    input logic                                        rst_n_i,
    input logic                                        start_i,
    input sno_pkg::sno_repair_t                        entry_i,
    input logic                 [sno_pkg::WIDTH_W-1:0] width_i,
    input logic                                        fail_valid_i,
    input logic                 [  sno_pkg::ROW_W-1:0] fail_row_i,
    input logic                 [  sno_pkg::BIT_W-1:0] first_bit_i,
    input logic                 [  sno_pkg::BIT_W-1:0] last_bit_i,
    input logic                 [  sno_pkg::BIT_W-1:0] bit_count_i,
    input logic                                        finish_i,
    input logic                 [  sno_pkg::ROW_W-1:0] track_row_i,
    input logic                 [  sno_pkg::BIT_W-1:0] track_io_i
);

  import sno_pkg::*;

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // Two spare rows, one spare column and a fail list of four
  localparam int unsigned SPARE_ROWS = 2;
  localparam int unsigned SPARE_COLS = 1;
  localparam int unsigned ROWS = 4;
  localparam int unsigned WIDTH = 8;

  function automatic sno_cfg_t small_cfg();
    sno_cfg_t cfg;
    cfg                  = '0;
    cfg.num_ctrl         = 4'd1;
    cfg.collars_per_ctrl = 5'd1;
    cfg.spare_rows       = 3'(SPARE_ROWS);
    cfg.spare_cols       = 2'(SPARE_COLS);
    cfg.fail_list        = 5'd4;
    cfg.collar[0]        = collar_entry(PORT_SP, 64, 8, 1, 4, perm_identity(), 1'b0, 1);
    return cfg;
  endfunction

  localparam sno_cfg_t CFG = small_cfg();

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic        done;
  sno_bira_e   status;
  sno_repair_t repair;
  logic        new_alloc;

  sno_bira #(
      .CFG(CFG)
  ) u_bira (
      .clk_i       (clk_i),
      .rst_n_i     (rst_n_i),
      .start_i     (start_i),
      .entry_i     (entry_i),
      .width_i     (width_i),
      .fail_valid_i(fail_valid_i),
      .fail_row_i  (fail_row_i),
      .first_bit_i (first_bit_i),
      .last_bit_i  (last_bit_i),
      .bit_count_i (bit_count_i),
      .finish_i    (finish_i),
      .done_o      (done),
      .status_o    (status),
      .repair_o    (repair),
      .new_alloc_o (new_alloc)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  // Fails come between start and finish, with their bits inside the width
  // and a bit count that fits the first and last bit. The entry has legal
  // spare states and no spare outside the build. The collar is 8 bits wide
  // and fails and spares fall in rows 0 to ROWS - 1, which keeps the search
  // small while every row and IO can still collide.
  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  logic             open_q;
  logic             settings_q;
  logic [ROW_W-1:0] track_row_q;
  logic [BIT_W-1:0] track_io_q;
  logic             entry_legal;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      open_q      <= 1'b0;
      settings_q  <= 1'b0;
      track_row_q <= '0;
      track_io_q  <= '0;
    end else begin
      settings_q  <= 1'b1;
      track_row_q <= track_row_i;
      track_io_q  <= track_io_i;
      if (start_i) open_q <= 1'b1;
      else if (finish_i) open_q <= 1'b0;
    end
  end

  always_comb begin
    entry_legal = 1'b1;
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (entry_i.rows[k].state == 2'd3 || entry_i.rows[k].row >= ROW_W'(ROWS)) entry_legal = 1'b0;
      if (k >= SPARE_ROWS && entry_i.rows[k].state != SPARE_FREE) entry_legal = 1'b0;
    end
    for (int k = 0; k < MAX_SPARE_COLS; k++) begin
      if (entry_i.cols[k].state == 2'd3 || entry_i.cols[k].io >= BIT_W'(WIDTH)) entry_legal = 1'b0;
      if (k >= SPARE_COLS && entry_i.cols[k].state != SPARE_FREE) entry_legal = 1'b0;
    end
  end

  always_comb begin
    if (!started) assume (!rst_n_i);
    assume (width_i == WIDTH_W'(WIDTH));
    assume (track_row_i < ROW_W'(ROWS) && track_io_i < BIT_W'(WIDTH));
    if (settings_q) assume (track_row_i == track_row_q && track_io_i == track_io_q);
    if (start_i) assume (entry_legal);
    if (fail_valid_i) begin
      assume (open_q && !start_i);
      assume (fail_row_i < ROW_W'(ROWS));
      assume (first_bit_i <= last_bit_i && last_bit_i < BIT_W'(width_i));
      assume (bit_count_i != '0);
      assume ((bit_count_i == BIT_W'(1)) == (first_bit_i == last_bit_i));
      assume (bit_count_i <= last_bit_i - first_bit_i + BIT_W'(1));
    end
    if (finish_i) assume (open_q && !start_i);
  end

  // ==========================================================================
  // Observers
  // ==========================================================================

  // Whether the tracked cell has failed since start, and the entry taken at
  // start. A fail of three or more bits is taken to fail every bit between
  // its first and last, which is how its row must be repaired.
  logic        hit_q;
  logic        tracked_fails;
  sno_repair_t entry_q;

  assign tracked_fails = fail_valid_i && fail_row_i == track_row_i &&
      (first_bit_i == track_io_i || last_bit_i == track_io_i ||
       (bit_count_i >= BIT_W'(3) && first_bit_i < track_io_i && track_io_i < last_bit_i));

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      hit_q   <= 1'b0;
      entry_q <= '0;
    end else if (start_i) begin
      hit_q   <= 1'b0;
      entry_q <= entry_i;
    end else if (tracked_fails) begin
      hit_q <= 1'b1;
    end
  end

  // A spare covers the cell when it is USED on its row or IO, and, for an
  // applied entry, was allocated in this analysis.
  logic covered;
  logic spares_in_build;
  logic spares_kept;

  always_comb begin
    covered         = 1'b0;
    spares_in_build = 1'b1;
    spares_kept     = 1'b1;
    for (int k = 0; k < MAX_SPARE_ROWS; k++) begin
      if (k < SPARE_ROWS && repair.rows[k].state == SPARE_USED && repair.rows[k].row == track_row_q &&
          (!entry_q.applied || entry_q.rows[k].state == SPARE_FREE)) begin
        covered = 1'b1;
      end
      if (k >= SPARE_ROWS && repair.rows[k].state != SPARE_FREE) spares_in_build = 1'b0;
      if (entry_q.rows[k].state == SPARE_BAD && repair.rows[k] != entry_q.rows[k]) begin
        spares_kept = 1'b0;
      end
      if (entry_q.rows[k].state == SPARE_USED && (repair.rows[k].row != entry_q.rows[k].row ||
          repair.rows[k].state == SPARE_FREE || (repair.rows[k].state == SPARE_BAD && !entry_q.applied))) begin
        spares_kept = 1'b0;
      end
    end
    for (int k = 0; k < MAX_SPARE_COLS; k++) begin
      if (k < SPARE_COLS && repair.cols[k].state == SPARE_USED && repair.cols[k].io == track_io_q &&
          (!entry_q.applied || entry_q.cols[k].state == SPARE_FREE)) begin
        covered = 1'b1;
      end
      if (k >= SPARE_COLS && repair.cols[k].state != SPARE_FREE) spares_in_build = 1'b0;
      if (entry_q.cols[k].state == SPARE_BAD && repair.cols[k] != entry_q.cols[k]) begin
        spares_kept = 1'b0;
      end
      if (entry_q.cols[k].state == SPARE_USED && (repair.cols[k].io != entry_q.cols[k].io ||
          repair.cols[k].state == SPARE_FREE || (repair.cols[k].state == SPARE_BAD && !entry_q.applied))) begin
        spares_kept = 1'b0;
      end
    end
  end

  logic repairable;
  logic [CHAIN_W-1:0] entry_spares;
  logic [CHAIN_W-1:0] repair_spares;

  assign repairable    = done && status == BIRA_REPAIRABLE;
  assign entry_spares  = {entry_q.cols, entry_q.rows};
  assign repair_spares = {repair.cols, repair.rows};

  // ==========================================================================
  // Properties
  // ==========================================================================

  repair_covers_fail :
  assert property (@(posedge clk_i) !rst_n_i || !repairable || !hit_q || covered);

  spares_within_build :
  assert property (@(posedge clk_i) !rst_n_i || !repairable || spares_in_build);

  old_spares_kept :
  assert property (@(posedge clk_i) !rst_n_i || !repairable || spares_kept);

  failed_entry_unchanged :
  assert property (@(posedge clk_i) !rst_n_i || !done || status == BIRA_REPAIRABLE ||
    (repair_spares == entry_spares && repair.applied == entry_q.applied));

  status_in_entry :
  assert property (@(posedge clk_i) !rst_n_i || !done || repair.status == status);

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n_i) begin
      cover_repaired_row :
      cover (repairable && hit_q && new_alloc &&
                                  repair.rows[1].state == SPARE_USED && repair.cols[0].state == SPARE_USED);
      cover_repaired_applied : cover (repairable && hit_q && entry_q.applied && new_alloc);
      cover_unrepairable : cover (done && status == BIRA_UNREPAIRABLE && hit_q);
      cover_clean : cover (repairable && !new_alloc);
    end
  end

endmodule
