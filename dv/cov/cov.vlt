// ============================================================================
// cov.vlt : Verilator settings of the coverage builds
// ============================================================================

`verilator_config

// Line and branch counters in the RTL only
coverage_off -file "dv/*"

// One model for every macro and client instance, which are told apart by a
// port, so that the testbench is compiled once rather than once per collar
no_inline -module "tb_macro"
no_inline -module "tb_client"
