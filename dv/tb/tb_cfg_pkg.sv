// ============================================================================
// tb_cfg_pkg.sv : build configuration of the top-level testbench
// ============================================================================

`ifndef SNO_TOP_CFG
`define SNO_TOP_CFG SNO_CFG_DEFAULT
`endif

package tb_cfg_pkg;
  import sno_pkg::*;

  localparam sno_cfg_t    CFG      = `SNO_TOP_CFG;
  localparam int unsigned NUM_CTRL = int'(CFG.num_ctrl);
  localparam int unsigned PER_CTRL = int'(CFG.collars_per_ctrl);
  localparam int unsigned N        = NUM_CTRL * PER_CTRL;

endpackage
