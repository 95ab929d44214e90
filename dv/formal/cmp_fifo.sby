# ============================================================================
# cmp_fifo.sby : fail FIFO order and record integrity
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS sno_rom_pkg.sv sno_pkg.sv sno_ram_1r1w.sv sno_cmp_fifo.sv sno_fv_cmp_fifo.sv --top sno_fv_cmp_fifo
prep -top sno_fv_cmp_fifo

[files]
rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_ram_1r1w.sv
rtl/sno_cmp_fifo.sv
dv/formal/sno_fv_cmp_fifo.sv
