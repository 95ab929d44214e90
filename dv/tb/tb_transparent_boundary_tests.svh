// ============================================================================
// tb_transparent_boundary_tests.svh : transparent March exact cycles at abort and pause
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

`endif
