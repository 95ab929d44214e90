// ============================================================================
// tb_rom_sig_bench.sv : ROM image signature passes through one sno_misr
// ============================================================================

// check_rom loads an image and sends its words through sno_misr in the order
// of a signature pass, 0 to n-1 and then n-1 to 0, one word a cycle. As in
// sno_cmp, the first read of a pass clears and shifts in one cycle, and from
// the second pass on the MISR holds the signature of the pass before. The
// state after the 2n-th read must equal the generated constant. The image is
// then read again with one random bit changed, which must change the
// signature (a word read twice cannot alias, interface spec 17.5).

module tb_rom_sig_bench #(
    parameter int unsigned M = 32
) (
    input logic clk,
    input logic rst_n
);

  import sno_pkg::*;

  logic [M-1:0] data;
  logic [M-1:0] sig;
  logic         clear;
  logic         shift;
  int           errors;
  int           passes;

  // Bit MAX_WIDTH marks a word that the image did not load
  logic [MAX_WIDTH:0] image[MAX_DEPTH];

  sno_misr #(
      .WIDTH(M)
  ) u_misr (
      .clk_i  (clk),
      .rst_n_i(rst_n),
      .clear_i(clear),
      .shift_i(shift),
      .data_i (data),
      .sig_o  (sig)
  );

  initial begin
    errors = 0;
    passes = 0;
    clear  = 1'b0;
    shift  = 1'b0;
    data   = '0;
  end

  task automatic pass(input int unsigned depth, output logic [M-1:0] result);
    for (int unsigned i = 0; i < 2 * depth; i++) begin
      @(negedge clk);
      clear = (i == 0);
      shift = 1'b1;
      data  = M'(image[i < depth ? i : 2*depth-1-i]);
    end
    @(negedge clk);
    clear  = 1'b0;
    shift  = 1'b0;
    result = sig;
    passes++;
  endtask

  task automatic check_rom(input string name, input string path, input int unsigned depth,
                           input int unsigned width, input logic [M-1:0] expected);
    logic        [M-1:0] seen;
    int unsigned         word;
    int unsigned         bit_index;
    foreach (image[k]) image[k] = {1'b1, MAX_WIDTH'(0)};
    $readmemh(path, image);
    for (int unsigned k = 0; k < depth; k++) begin
      if (image[k] >> width != 0) begin
        $display("FAIL tb_rom_sig: %s word %0d missing or wider than %0d bits", name, k, width);
        errors++;
      end
    end
    if (depth < MAX_DEPTH && !image[depth][MAX_WIDTH]) begin
      $display("FAIL tb_rom_sig: %s holds more than %0d words", name, depth);
      errors++;
    end
    pass(depth, seen);
    if (seen !== expected) begin
      $display("FAIL tb_rom_sig: %s signature %0d'h%h, generated constant %0d'h%h", name, M, seen,
               M, expected);
      errors++;
    end
    word      = $urandom_range(depth - 1);
    bit_index = $urandom_range(width - 1);
    image[word][bit_index] = !image[word][bit_index];
    pass(depth, seen);
    if (seen === expected) begin
      $display("FAIL tb_rom_sig: %s with bit %0d of word %0d changed keeps the signature", name,
               bit_index, word);
      errors++;
    end
    $display("INFO tb_rom_sig: %s, %0d words of %0d bits, M = %0d, signature %0d'h%h", name,
             depth, width, M, M, expected);
  endtask

endmodule
