// ============================================================================
// cov.vlt : Verilator settings of the coverage builds
// ============================================================================

`verilator_config

// Line and branch counters in the RTL only
coverage_off -file "dv/*"
