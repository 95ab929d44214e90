// ============================================================================
// sva_cmp_fifo.sv : fail FIFO accounting and order checks
// ============================================================================

module sno_sva_cmp_fifo #(
    parameter  type         rec_t   = sno_pkg::sno_fail_rec_t,
    parameter  int unsigned DEPTH   = sno_pkg::FIFO_DEPTH,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = sno_pkg::COUNT_W
) (
    input logic               clk_i,
    input logic               rst_n_i,
    input logic               clear_i,
    input logic               push_i,
    input rec_t               push_rec_i,
    input logic               pop_i,
    input logic               pop_valid_o,
    input rec_t               pop_rec_o,
    input logic               pop_hit_o,
    input logic [    PTR_W:0] fifo_count_o,
    input logic [COUNT_W-1:0] fail_count_o,
    input logic [COUNT_W-1:0] overflow_count_o,
    input logic [COUNT_W-1:0] pop_count_o
);

  // ==========================================================================
  // Reference model
  // ==========================================================================

  rec_t               model_q          [$];
  rec_t               head_q;
  logic [COUNT_W-1:0] model_fail_q;
  logic [COUNT_W-1:0] model_overflow_q;
  logic [COUNT_W-1:0] model_pop_q;
  logic               model_pop;
  logic               model_store;

  assign model_pop   = pop_i && (model_q.size() != 0);
  assign model_store = push_i && ((model_q.size() != DEPTH) || model_pop);

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      model_q.delete();
      head_q           <= '0;
      model_fail_q     <= '0;
      model_overflow_q <= '0;
      model_pop_q      <= '0;
    end else if (clear_i) begin
      model_q.delete();
      model_fail_q     <= '0;
      model_overflow_q <= '0;
      model_pop_q      <= '0;
    end else begin
      if (model_pop) head_q <= model_q.pop_front();
      if (model_store) model_q.push_back(push_rec_i);
      model_fail_q     <= model_fail_q + COUNT_W'(push_i);
      model_overflow_q <= model_overflow_q + COUNT_W'(push_i && !model_store);
      model_pop_q      <= model_pop_q + COUNT_W'(model_pop);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  fifo_count_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    fifo_count_o == (PTR_W + 1)'(model_q.size()));

  fail_count_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) fail_count_o == model_fail_q);

  overflow_count_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) overflow_count_o == model_overflow_q);

  pop_count_exact_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) pop_count_o == model_pop_q);

  empty_pop_removes_nothing_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    pop_i && fifo_count_o == '0 |=> pop_valid_o && !pop_hit_o && pop_rec_o == '0);

  pops_in_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    model_pop && !clear_i |=> pop_hit_o && pop_rec_o == head_q);

endmodule

bind sno_cmp_fifo sno_sva_cmp_fifo #(
    .rec_t(rec_t),
    .DEPTH(DEPTH)
) u_sva_cmp_fifo (
    .clk_i           (clk_i),
    .rst_n_i         (rst_n_i),
    .clear_i         (clear_i),
    .push_i          (push_i),
    .push_rec_i      (push_rec_i),
    .pop_i           (pop_i),
    .pop_valid_o     (pop_valid_o),
    .pop_rec_o       (pop_rec_o),
    .pop_hit_o       (pop_hit_o),
    .fifo_count_o    (fifo_count_o),
    .fail_count_o    (fail_count_o),
    .overflow_count_o(overflow_count_o),
    .pop_count_o     (pop_count_o)
);
