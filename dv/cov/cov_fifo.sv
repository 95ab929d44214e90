// ============================================================================
// cov_fifo.sv : fail FIFO level against push and pop
// ============================================================================

module cov_fifo #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned PTR_W = 5
) (
    input logic         clk_i,
    input logic         rst_n_i,
    input logic         clear_i,
    input logic         push_i,
    input logic         pop_i,
    input logic [PTR_W:0] fifo_count_o
);

  typedef enum logic [1:0] {
    LEVEL_EMPTY,
    LEVEL_PARTIAL,
    LEVEL_FULL
  } level_e;

  typedef enum logic [1:0] {
    EVENT_PUSH,
    EVENT_POP,
    EVENT_BOTH
  } event_e;

  level_e level;
  event_e fifo_event;

  always_comb begin
    if (fifo_count_o == 0) level = LEVEL_EMPTY;
    else if (fifo_count_o == (PTR_W + 1)'(DEPTH)) level = LEVEL_FULL;
    else level = LEVEL_PARTIAL;

    if (push_i && pop_i) fifo_event = EVENT_BOTH;
    else if (push_i) fifo_event = EVENT_PUSH;
    else fifo_event = EVENT_POP;
  end

  // Values are passed to sample(), because a covergroup that reads module
  // signals itself sees one instance only under Verilator
  covergroup cg_fifo with function sample (level_e fill, event_e kind);
    cp_level: coverpoint fill {
      bins empty = {LEVEL_EMPTY};
      bins partial = {LEVEL_PARTIAL};
      bins full = {LEVEL_FULL};
    }
    cp_event: coverpoint kind {
      bins push = {EVENT_PUSH};
      bins pop = {EVENT_POP};
      bins push_and_pop = {EVENT_BOTH};
    }
    x_level_event: cross cp_level, cp_event;
  endgroup

  covergroup cg_fifo_clear with function sample (level_e fill);
    cp_level: coverpoint fill {
      bins empty = {LEVEL_EMPTY};
      bins holding = {LEVEL_PARTIAL, LEVEL_FULL};
    }
  endgroup

  cg_fifo       fifo = new();
  cg_fifo_clear fifo_clear = new();

  always_ff @(posedge clk_i) begin
    if (rst_n_i && !clear_i && (push_i || pop_i)) fifo.sample(level, fifo_event);
    if (rst_n_i && clear_i) fifo_clear.sample(level);
  end

  // A covergroup whose sample() calls were optimized away is freed by Verilator,
  // which then writes its bins from freed memory. Reading the handles keeps them.
  final begin
    if (fifo == null || fifo_clear == null) $error("cov_fifo: covergroup lost");
  end

endmodule
