// ============================================================================
// rom_fault_pkg.sv : ROM fault model, memories and register access
// ============================================================================

package rom_fault_pkg;
  import sno_pkg::*;

  `include "tb_ports.svh"
  `include "tb_reg_access.svh"
  `include "rom_fault_model.svh"

  // One memory per collar, indexed by the global collar index
  rom_memory memories[MAX_COLLARS];

endpackage
