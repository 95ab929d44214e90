// ============================================================================
// sno_ctrl_sig.sv : SIG_EXPECT table of expected signatures
// ============================================================================

module sno_ctrl_sig
  import sno_pkg::*;
#(
    parameter sno_cfg_t CFG = SNO_CFG_DEFAULT,
    localparam int unsigned COLLARS = int'(CFG.collars_per_ctrl),
    localparam int unsigned ENTRY_W = (COLLARS > 1) ? $clog2(COLLARS) : 1
) (
    input  logic                            clk_i,
    input  logic                            rst_n_i,
    // Register port
    input  logic                            we_i,
    input  logic                            re_i,
    input  logic [            COLLAR_W-1:0] entry_i,
    input  logic [                     2:0] word_i,
    input  logic [          REG_DATA_W-1:0] wdata_i,
    // Table view
    output logic [          MISR_MAX_W-1:0] entry_o,
    output logic [MAX_COLLARS_PER_CTRL-1:0] valid_o,
    // Session
    input  logic                            running_i,
    input  logic [            COLLAR_W-1:0] collar_i
);

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int unsigned MISR_W = misr_width(CFG);
  localparam int unsigned WORDS = (MISR_W + REG_DATA_W - 1) / REG_DATA_W;

  function automatic int unsigned word_width(int unsigned word);
    return (MISR_W - word * REG_DATA_W) < REG_DATA_W ? MISR_W - word * REG_DATA_W : REG_DATA_W;
  endfunction

  // ==========================================================================
  // Signature words
  // ==========================================================================

  // The read port follows the collar under test and is lent to a register
  // read for one cycle, so its data is the running entry again one cycle
  // after the loan. The controller lends it only while no signature compare
  // is pending.
  logic [ENTRY_W-1:0] read_entry;
  logic [ENTRY_W-1:0] read_index;
  logic [ENTRY_W-1:0] write_entry;
  logic               write_in_table;
  logic [ MISR_W-1:0] read_word;

  // Out-of-table indexes, as a collar register holds before the first reset,
  // read entry 0 and write nothing, so the table is never addressed past its
  // depth.
  assign read_entry     = re_i ? ENTRY_W'(entry_i) : ENTRY_W'(collar_i);
  assign read_index     = 32'(read_entry) < COLLARS ? read_entry : '0;
  assign write_entry    = ENTRY_W'(entry_i);
  assign write_in_table = 32'(entry_i) < COLLARS;

  for (genvar word = 0; word < WORDS; word++) begin : g_word
    localparam int unsigned WIDTH = word_width(word);

    logic [WIDTH-1:0] rdata;

    sno_ram_1r1w #(
        .DEPTH(COLLARS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (we_i && write_in_table && word_i == 3'(word)),
        .waddr_i(write_entry),
        .wdata_i(wdata_i[WIDTH-1:0]),
        .re_i   (1'b1),
        .raddr_i(read_index),
        .rdata_o(rdata)
    );

    assign read_word[word*REG_DATA_W+:WIDTH] = rdata;
  end

  assign entry_o = MISR_MAX_W'(read_word);

  // ==========================================================================
  // Valid bits
  // ==========================================================================

  logic [MAX_COLLARS_PER_CTRL-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      valid_q <= '0;
    end else if (we_i && word_i == 3'(SIG_EXPECT_VALID_WORD)) begin
      valid_q[entry_i] <= wdata_i[0];
    end
  end

  assign valid_o = valid_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  initial begin
    assert (WORDS <= SIG_EXPECT_VALID_WORD && COLLARS <= MAX_COLLARS_PER_CTRL)
    else $fatal(1, "sno_ctrl_sig: %0d signature words or %0d entries do not fit", WORDS, COLLARS);
  end

  // The table is configuration and holds for the whole session. A write
  // decoded in the cycle in which START is taken lands in the first running
  // cycle, before any pass can read the entry.
  table_kept_while_running :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) we_i && running_i |-> !$past(running_i));

  entry_in_table :
  assert property (@(posedge clk_i) disable iff (!rst_n_i)
    (we_i || re_i) |-> 32'(entry_i) < COLLARS);

  collar_in_table :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) 32'(collar_i) < COLLARS);

  one_port_use :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !(we_i && re_i));
`endif

endmodule
