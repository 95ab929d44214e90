// ============================================================================
// lint_waivers.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Assertions disable on the asynchronous reset, which Verilator reads as a
// synchronous use of the same net.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
