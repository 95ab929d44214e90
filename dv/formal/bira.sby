# ============================================================================
# bira.sby : redundancy analysis cover and spares
# ============================================================================

[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 18
cover: mode cover
cover: depth 20

[engines]
bounded: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS sno_rom_pkg.sv sno_pkg.sv sno_bira_search.sv sno_bira_collect.sv sno_bira_control.sv sno_bira.sv sno_fv_bira.sv --top sno_fv_bira
prep -top sno_fv_bira

[files]
rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bira_search.sv
rtl/sno_bira_collect.sv
rtl/sno_bira_control.sv
rtl/sno_bira.sv
dv/formal/sno_fv_bira.sv
