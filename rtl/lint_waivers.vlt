// ============================================================================
// lint_waivers.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// Assertions disable on the asynchronous reset, which Verilator reads as a
// synchronous use of the same net.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"

// The package holds the whole register map and the limits of every unit, and
// no single build reads all of them.
lint_off -rule UNUSEDPARAM -file "*/sno_pkg.sv"

// Elaboration-time helpers in the package take whole configuration structs
// and 32-bit integers but read only some fields and bits.
lint_off -rule UNUSEDSIGNAL -file "*/sno_pkg.sv" -match "*function variable*"
