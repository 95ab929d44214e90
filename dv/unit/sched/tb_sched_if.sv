// ============================================================================
// tb_sched_if.sv : sideband and quiesce nets of the scheduler testbench
// ============================================================================

interface tb_sched_if #(
    parameter int unsigned NUM_CTRL = 4
) (
    input logic clk
);

  sno_pkg::sno_sb_down_t [NUM_CTRL-1:0] sb_down;
  logic                  [NUM_CTRL-1:0] sb_down_ready;
  sno_pkg::sno_sb_up_t   [NUM_CTRL-1:0] sb_up;
  logic                  [NUM_CTRL-1:0] sb_up_ready;

endinterface
