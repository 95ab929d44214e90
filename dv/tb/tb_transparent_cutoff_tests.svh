// ============================================================================
// tb_transparent_cutoff_tests.svh : transparent cut-off passes and crossed aborts
// ============================================================================

`ifndef SNO_TB_PORTS_ONLY

`endif
