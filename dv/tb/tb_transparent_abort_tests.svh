// ============================================================================
// tb_transparent_abort_tests.svh : transparent March aborts, refusals and functional clients
// ============================================================================
