// ============================================================================
// tb_jtag_if.sv : JTAG pins of the testbench
// ============================================================================

interface tb_jtag_if (
    input logic tck
);

  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_en;

endinterface
