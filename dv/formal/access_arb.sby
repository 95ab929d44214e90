# ============================================================================
# access_arb.sby : access arbiter order, locks and service
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS sno_rom_pkg.sv sno_pkg.sv sno_access_arb.sv sno_fv_access_arb.sv --top sno_fv_access_arb
prep -top sno_fv_access_arb

[files]
rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_access_arb.sv
dv/formal/sno_fv_access_arb.sv
