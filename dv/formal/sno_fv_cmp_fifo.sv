// ============================================================================
// sno_fv_cmp_fifo.sv : fail FIFO order and integrity proof
// ============================================================================

module sno_fv_cmp_fifo (
    input logic       clk_i,
    input logic       rst_n_i,
    input logic       clear_i,
    input logic       push_i,
    input logic [7:0] push_rec_i,
    input logic       pop_i,
    input logic       pick_i
);

  import sno_pkg::*;

  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_BITS = 3;

  typedef logic [7:0] rec_t;

  // ==========================================================================
  // Unit under proof
  // ==========================================================================

  logic                  pop_valid;
  rec_t                  pop_rec;
  logic                  pop_hit;
  logic [COUNT_BITS-1:0] fifo_count;
  logic [   COUNT_W-1:0] fail_count;
  logic [   COUNT_W-1:0] overflow_count;
  logic [   COUNT_W-1:0] pop_count;

  sno_cmp_fifo #(
      .rec_t(rec_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i           (clk_i),
      .rst_n_i         (rst_n_i),
      .clear_i         (clear_i),
      .push_i          (push_i),
      .push_rec_i      (push_rec_i),
      .pop_i           (pop_i),
      .pop_valid_o     (pop_valid),
      .pop_rec_o       (pop_rec),
      .pop_hit_o       (pop_hit),
      .fifo_count_o    (fifo_count),
      .fail_count_o    (fail_count),
      .overflow_count_o(overflow_count),
      .pop_count_o     (pop_count)
  );

  // ==========================================================================
  // Environment
  // ==========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk_i) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n_i);
  end

  // ==========================================================================
  // Tracked record
  // ==========================================================================

  // One stored record, chosen by pick_i, is followed through the FIFO. The
  // records ahead of it are counted down on every pop, and the pop that takes
  // it must return its data in the next cycle.
  logic [COUNT_BITS-1:0] model_count_q;
  logic                  model_pop;
  logic                  model_store;
  logic                  tracking_q;
  logic                  check_q;
  logic [COUNT_BITS-1:0] ahead_q;
  rec_t                  tracked_q;

  assign model_pop   = pop_i && (model_count_q != '0);
  assign model_store = push_i && ((model_count_q != COUNT_BITS'(DEPTH)) || model_pop);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      model_count_q <= '0;
      tracking_q    <= 1'b0;
      check_q       <= 1'b0;
      ahead_q       <= '0;
      tracked_q     <= '0;
    end else begin
      check_q <= 1'b0;
      if (clear_i) begin
        model_count_q <= '0;
        tracking_q    <= 1'b0;
      end else begin
        model_count_q <= model_count_q + COUNT_BITS'(model_store) - COUNT_BITS'(model_pop);
        if (tracking_q && model_pop) begin
          if (ahead_q == '0) begin
            tracking_q <= 1'b0;
            check_q    <= 1'b1;
          end else begin
            ahead_q <= ahead_q - 1'b1;
          end
        end else if (!tracking_q && model_store && pick_i) begin
          tracking_q <= 1'b1;
          ahead_q    <= model_count_q - COUNT_BITS'(model_pop);
          tracked_q  <= push_rec_i;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  count_follows_model :
  assert property (@(posedge clk_i) !rst_n_i || fifo_count == model_count_q);

  tracked_inside :
  assert property (@(posedge clk_i) !rst_n_i || !tracking_q || ahead_q < model_count_q);

  pops_in_order :
  assert property (@(posedge clk_i)
    !rst_n_i || !check_q || (pop_valid && pop_hit && pop_rec == tracked_q));

  // ==========================================================================
  // Reachability
  // ==========================================================================

  always @(posedge clk_i) begin
    if (rst_n_i) begin
      cover_check_behind : cover (check_q && fail_count > 32'd3);
      cover_check_full : cover (tracking_q && ahead_q == 2'd3 && pop_i && push_i);
    end
  end

endmodule
