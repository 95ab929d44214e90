// ============================================================================
// sno_misr.sv : multiple-input signature register
// ============================================================================

module sno_misr #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk_i,
    input  logic             rst_n_i,
    input  logic             clear_i,
    input  logic             shift_i,
    input  logic [WIDTH-1:0] data_i,
    output logic [WIDTH-1:0] sig_o
);

  import sno_pkg::*;

  // ==========================================================================
  // Feedback polynomial
  // ==========================================================================

  // Primitive polynomial of each width without its x^M term, bit i the
  // coefficient of x^i. Zero marks a width with no entry.
  function automatic logic [MISR_MAX_W-1:0] feedback(int unsigned width);
    case (width)
      32:      return 144'h40_0007;
      48:      return 144'h1000_000b;
      64:      return 144'h807;
      80:      return 144'h40_0000_0000_0007;
      96:      return 144'h8_0007;
      112:     return 144'h8000_0000_0000_0007;
      128:     return 144'h87;
      144:     return 144'h807;
      default: return '0;
    endcase
  endfunction

  localparam logic [WIDTH-1:0] POLY = WIDTH'(feedback(WIDTH));

  if (feedback(WIDTH) == '0) begin : g_bad_width
    $error("sno_misr: no feedback polynomial for WIDTH %0d", WIDTH);
  end

  // ==========================================================================
  // Signature state
  // ==========================================================================

  logic [WIDTH-1:0] state_q;
  logic [WIDTH-1:0] base;
  logic [WIDTH-1:0] next_state;

  // A clear with a shift loads the word, as a shift from the zero state
  // would, because the first read of a pass clears and shifts in one cycle.
  assign base       = clear_i ? '0 : state_q;
  assign next_state = {base[WIDTH-2:0], 1'b0} ^ (base[WIDTH-1] ? POLY : '0) ^ data_i;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      state_q <= '0;
    end else if (shift_i) begin
      state_q <= next_state;
    end else if (clear_i) begin
      state_q <= '0;
    end
  end

  assign sig_o = state_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH >= MISR_MIN_W && WIDTH <= MISR_MAX_W && WIDTH % MISR_STEP == 0)
    else
      $fatal(
          1,
          "sno_misr: WIDTH %0d outside %0d to %0d in steps of %0d",
          WIDTH,
          MISR_MIN_W,
          MISR_MAX_W,
          MISR_STEP
      );
    assert (POLY[0])
    else $fatal(1, "sno_misr: polynomial of WIDTH %0d has no constant term", WIDTH);
  end

  // The feedback map is invertible, so a zero word never erases a signature.
  nonzero_kept :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    shift_i && !clear_i && data_i == '0 && state_q != '0 |=> state_q != '0);

  clear_alone_zeroes :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) clear_i && !shift_i |=> state_q == '0);

  idle_holds :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !clear_i && !shift_i |=> $stable(
      state_q
  ));
`endif

endmodule
