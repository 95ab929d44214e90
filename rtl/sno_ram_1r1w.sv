// ============================================================================
// sno_ram_1r1w.sv : simple dual-port RAM wrapper
// ============================================================================

// Arrays above 4,096 bits are tiled from the ASAP7 1R1W register file macro,
// and smaller ones are kept in flops. A read of the word written in the same
// cycle returns the old word, and read data holds until the next read.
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

  // ==========================================================================
  // Mapping
  // ==========================================================================

  localparam int unsigned FLOP_LIMIT = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT;

  localparam int unsigned MACRO_WORDS = 64;
  localparam int unsigned MACRO_BITS = 64;
  localparam int unsigned MACRO_AW = 6;
  localparam int unsigned COLUMNS = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam int unsigned BANKS = (DEPTH + MACRO_WORDS - 1) / MACRO_WORDS;
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned PADDED_W = COLUMNS * MACRO_BITS;
  localparam int unsigned FULL_AW = (ADDR_W > MACRO_AW) ? ADDR_W : MACRO_AW;

  logic write_ok;
  logic read_ok;

  // Address range, checked only for a depth that is not a power of two
  if (DEPTH == (1 << ADDR_W)) begin : g_full
    assign write_ok = 1'b1;
    assign read_ok  = 1'b1;
  end else begin : g_partial
    assign write_ok = (waddr_i < ADDR_W'(DEPTH));
    assign read_ok  = (raddr_i < ADDR_W'(DEPTH));
  end

  if (!USE_MACRO) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================

    // Sized to a power of two so that no read can pass the end
    logic [WIDTH-1:0] memory[1 << ADDR_W];

    always_ff @(posedge clk_i) begin
      if (we_i && write_ok) begin
        memory[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_o <= read_ok ? memory[raddr_i] : '0;
      end
    end

  end else begin : g_macro

    // ========================================================================
    // Macro array
    // ========================================================================

    logic [ FULL_AW-1:0]               waddr;
    logic [ FULL_AW-1:0]               raddr;
    logic [PADDED_W-1:0]               wdata;
    logic [  BANK_W-1:0]               write_bank;
    logic [  BANK_W-1:0]               read_bank;
    logic [   BANKS-1:0]               bank_we;
    logic [   BANKS-1:0]               bank_re;
    logic [   BANKS-1:0][PADDED_W-1:0] bank_rdata;
    logic [PADDED_W-1:0]               read_word;
    logic                              unused_read;

    assign waddr = FULL_AW'(waddr_i);
    assign raddr = FULL_AW'(raddr_i);
    assign wdata = PADDED_W'(wdata_i);

    if (BANKS > 1) begin : g_banks
      logic [BANK_W-1:0] read_bank_q;

      assign write_bank = waddr[FULL_AW-1:MACRO_AW];
      assign read_bank  = raddr[FULL_AW-1:MACRO_AW];

      // The macro keeps its read data between reads, so only the bank of the
      // last read is registered here.
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_bank_q <= read_bank;
        end
      end

      assign read_word = bank_rdata[read_bank_q];
    end else begin : g_one_bank
      assign write_bank = '0;
      assign read_bank  = '0;
      assign read_word  = bank_rdata[0];
    end

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      assign bank_we[bank] = we_i && write_ok && (write_bank == BANK_W'(bank));
      assign bank_re[bank] = re_i && (read_bank == BANK_W'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (bank_re[bank]),
            .raddr_in (raddr[MACRO_AW-1:0]),
            .rdata_out(bank_rdata[bank][column*MACRO_BITS+:MACRO_BITS]),
            .wen_in   (bank_we[bank]),
            .waddr_in (waddr[MACRO_AW-1:0]),
            .wdata_in (wdata[column*MACRO_BITS+:MACRO_BITS]),
            .wmask_in ({MACRO_BITS{1'b1}})
        );
      end
    end

    // Pad bits of the last column, and the range of a full-depth array
    assign unused_read = ^{read_ok, read_word};

    if (DEPTH == (1 << ADDR_W)) begin : g_full_read
      assign rdata_o = read_word[WIDTH-1:0];
    end else begin : g_partial_read
      logic read_ok_q;

      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_ok_q <= read_ok;
        end
      end

      assign rdata_o = read_ok_q ? read_word[WIDTH-1:0] : '0;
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
