// ============================================================================
// fakeregfile_64x64.sv : simulation model of the ASAP7 1R1W register file
// ============================================================================

// Pins and widths follow the platform's LEF and Liberty views. Synthesis,
// layout and the elaboration check take the macro from its Liberty view as a
// black box, so this model is read by the simulator and by lint alone.
module fakeregfile_64x64 #(
    localparam int unsigned WORDS  = 64,
    localparam int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = 6
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] array[WORDS];

  // ==========================================================================
  // Write port
  // ==========================================================================

  // An unknown enable or address may have written any word, so the whole
  // array is lost.
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < int'(WORDS); word++) begin
        array[word] <= 'x;
      end
    end else if (wen_in) begin
      array[waddr_in] <= (array[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  // The read samples the array before the write of the same edge lands, so a
  // read of the word being written returns the old word. The output holds
  // between reads.
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= array[raddr_in];
    end
  end

endmodule
