// ============================================================================
// fault_pkg.sv : fault placement, credit table and detection bookkeeping
// ============================================================================

package fault_pkg;
  import sno_pkg::*;

  `include "tb_macro_model.svh"
  `include "tb_reg_access.svh"
  `include "fault_campaign.svh"

  // One macro model per collar, indexed by the global collar index
  macro_model memories [MAX_COLLARS];

endpackage
