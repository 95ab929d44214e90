// ============================================================================
// tb_ram_bench.sv : one RAM wrapper against a reference array
// ============================================================================

module tb_ram_bench #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 79,
    parameter  int unsigned CYCLES = 4000,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic clk,
    output logic done_o,
    output int   errors_o
);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  sno_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  // ==========================================================================
  // Stimulus and reference
  // ==========================================================================

  // Reads pick the word being written one time in four, and the read data is
  // checked on every cycle, so it must also hold between reads.
  logic [WIDTH-1:0] reference      [DEPTH];
  bit               written        [DEPTH];
  logic [WIDTH-1:0] expected;
  bit               expected_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < int'(WIDTH); bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    done_o         = 1'b0;
    errors_o       = 0;
    expected_known = 1'b0;
    we             = 1'b0;
    re             = 1'b0;
    waddr          = '0;
    raddr          = '0;
    wdata          = '0;
    foreach (written[word]) written[word] = 1'b0;

    for (int cycle = 0; cycle < int'(CYCLES); cycle++) begin
      we    = ($urandom_range(2) != 0);
      waddr = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      re    = ($urandom_range(2) != 0);
      raddr = ($urandom_range(3) == 0) ? waddr : ADDR_W'($urandom_range(DEPTH - 1));
      @(posedge clk);
      if (re) begin
        expected       = reference[raddr];
        expected_known = written[raddr];
      end
      if (we) begin
        reference[waddr] = wdata;
        written[waddr]   = 1'b1;
      end
      #1;
      if (expected_known && rdata !== expected) begin
        errors_o++;
        if (errors_o <= 5) begin
          $display("FAIL tb_ram DEPTH %0d WIDTH %0d cycle %0d: read %h, expected %h", DEPTH, WIDTH,
                   cycle, rdata, expected);
        end
      end
    end
    done_o = 1'b1;
  end

endmodule
