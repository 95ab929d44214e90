// ============================================================================
// sno_cmp_fifo.sv : fail record FIFO and fail counters
// ============================================================================

module sno_cmp_fifo #(
    parameter  type         rec_t   = sno_pkg::sno_fail_rec_t,
    parameter  int unsigned DEPTH   = sno_pkg::FIFO_DEPTH,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = sno_pkg::COUNT_W
) (
    input  logic               clk_i,
    input  logic               rst_n_i,
    input  logic               clear_i,
    input  logic               push_i,
    input  rec_t               push_rec_i,
    input  logic               pop_i,
    output logic               pop_valid_o,
    output rec_t               pop_rec_o,
    output logic               pop_hit_o,
    output logic [    PTR_W:0] fifo_count_o,
    output logic [COUNT_W-1:0] fail_count_o,
    output logic [COUNT_W-1:0] overflow_count_o,
    output logic [COUNT_W-1:0] pop_count_o
);

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [  PTR_W:0] count_q;
  logic             empty;
  logic             full;
  logic             pop_hit;
  logic             store;
  logic             overflow;

  // ==========================================================================
  // Push and pop
  // ==========================================================================

  // The pop is served first, so a full FIFO that is popped in the same cycle
  // still stores the fail.
  assign empty    = count_q == '0;
  assign full     = count_q == (PTR_W + 1)'(DEPTH);
  assign pop_hit  = pop_i && !empty;
  assign store    = push_i && (!full || pop_hit);
  assign overflow = push_i && !store;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (clear_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_q + PTR_W'(store);
      read_ptr_q  <= read_ptr_q + PTR_W'(pop_hit);
      count_q     <= count_q + (PTR_W + 1)'(store) - (PTR_W + 1)'(pop_hit);
    end
  end

  // ==========================================================================
  // Record storage
  // ==========================================================================

  // A pop of the slot written in the same cycle reads the old record, which
  // the RAM wrapper guarantees.
  logic [$bits(rec_t)-1:0] read_word;

  sno_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(rec_t))
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (store),
      .waddr_i(write_ptr_q),
      .wdata_i(push_rec_i),
      .re_i   (pop_hit),
      .raddr_i(read_ptr_q),
      .rdata_o(read_word)
  );

  // ==========================================================================
  // Pop response
  // ==========================================================================

  logic pop_valid_q;
  logic pop_hit_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      pop_valid_q <= 1'b0;
      pop_hit_q   <= 1'b0;
    end else begin
      pop_valid_q <= pop_i;
      pop_hit_q   <= pop_hit;
    end
  end

  assign pop_valid_o = pop_valid_q;
  assign pop_hit_o   = pop_hit_q;
  assign pop_rec_o   = pop_hit_q ? rec_t'(read_word) : rec_t'('0);

  // ==========================================================================
  // Counters
  // ==========================================================================

  logic [COUNT_W-1:0] fail_count_q;
  logic [COUNT_W-1:0] overflow_count_q;
  logic [COUNT_W-1:0] pop_count_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      fail_count_q     <= '0;
      overflow_count_q <= '0;
      pop_count_q      <= '0;
    end else if (clear_i) begin
      fail_count_q     <= '0;
      overflow_count_q <= '0;
      pop_count_q      <= '0;
    end else begin
      fail_count_q     <= fail_count_q + COUNT_W'(push_i);
      overflow_count_q <= overflow_count_q + COUNT_W'(overflow);
      pop_count_q      <= pop_count_q + COUNT_W'(pop_hit);
    end
  end

  assign fifo_count_o     = count_q;
  assign fail_count_o     = fail_count_q;
  assign overflow_count_o = overflow_count_q;
  assign pop_count_o      = pop_count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 2 && (DEPTH & (DEPTH - 1)) == 0)
    else $fatal(1, "sno_cmp_fifo: DEPTH %0d is not a power of two", DEPTH);
  end

  counts_balance :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    COUNT_W'(count_q) + pop_count_q + overflow_count_q == fail_count_q);

  count_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) count_q <= (PTR_W + 1)'(DEPTH));

  pointers_agree :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    write_ptr_q - read_ptr_q == PTR_W'(count_q));
`endif

endmodule
