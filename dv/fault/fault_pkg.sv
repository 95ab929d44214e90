// ============================================================================
// fault_pkg.sv : fault placement, credit table and detection bookkeeping
// ============================================================================

package fault_pkg;
  import sno_pkg::*;

  `include "tb_ports.svh"
  `include "tb_macro_model.svh"
  `include "tb_reg_access.svh"
  `include "fault_campaign.svh"

  // One macro model per collar, indexed by the global collar index
  macro_model memories [MAX_COLLARS];

  // Read data of each macro in issue order while a transparent session runs
  bit         read_logging [MAX_COLLARS];
  word_t      read_log     [MAX_COLLARS][$];

endpackage
