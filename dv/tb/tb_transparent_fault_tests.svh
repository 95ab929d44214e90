// ============================================================================
// tb_transparent_fault_tests.svh : transparent fault classes per built-in
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

`endif
