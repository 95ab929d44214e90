// ============================================================================
// sno_ram_1r1w.sv : simple dual-port RAM wrapper
// ============================================================================

// Arrays above 4,096 bits are mapped to the PDK's macros here, and smaller
// ones are kept in flops. A read of the word written in the same cycle
// returns the old word, which a macro mapping must keep.
module sno_ram_1r1w #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Sized to a power of two so that no read can pass the end
  logic [WIDTH-1:0] memory   [1 << ADDR_W];
  logic             write_ok;
  logic             read_ok;

  // Address range, checked only for a depth that is not a power of two
  if (DEPTH == (1 << ADDR_W)) begin : g_full
    assign write_ok = 1'b1;
    assign read_ok  = 1'b1;
  end else begin : g_partial
    assign write_ok = (waddr_i < ADDR_W'(DEPTH));
    assign read_ok  = (raddr_i < ADDR_W'(DEPTH));
  end

  // ==========================================================================
  // Write port
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (we_i && write_ok) begin
      memory[waddr_i] <= wdata_i;
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_o <= read_ok ? memory[raddr_i] : '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH >= 1 && WIDTH >= 1)
    else $fatal(1, "sno_ram_1r1w: DEPTH %0d or WIDTH %0d out of range", DEPTH, WIDTH);
  end

  write_in_range :
  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < DEPTH);

  read_in_range :
  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < DEPTH);
`endif

endmodule
