// ============================================================================
// tb_apb_if.sv : APB4 signals of the testbench
// ============================================================================

interface tb_apb_if (
    input logic clk
);
  import sno_pkg::*;

  sno_apb_req_t req;
  sno_apb_rsp_t rsp;

endinterface
