# ============================================================================
# collar.sby : collar ownership and read timing
# ============================================================================

[tasks]
sp_rl1 prove gidx0
sp_rl3 prove gidx1
tp_rl2 prove gidx2
dp_rl3 prove gidx3
rom_rl2 prove gidx4
sp_rl1_cover cover gidx0
sp_rl3_cover cover gidx1
tp_rl2_cover cover gidx2
dp_rl3_cover cover gidx3

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
gidx0: read_slang -D SYNTHESIS -G GIDX=0 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_collar_own.sv sno_collar_rdata.sv sno_collar_repair.sv sno_collar.sv sno_fv_collar.sv --top sno_fv_collar
gidx1: read_slang -D SYNTHESIS -G GIDX=1 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_collar_own.sv sno_collar_rdata.sv sno_collar_repair.sv sno_collar.sv sno_fv_collar.sv --top sno_fv_collar
gidx2: read_slang -D SYNTHESIS -G GIDX=2 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_collar_own.sv sno_collar_rdata.sv sno_collar_repair.sv sno_collar.sv sno_fv_collar.sv --top sno_fv_collar
gidx3: read_slang -D SYNTHESIS -G GIDX=3 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_collar_own.sv sno_collar_rdata.sv sno_collar_repair.sv sno_collar.sv sno_fv_collar.sv --top sno_fv_collar
gidx4: read_slang -D SYNTHESIS -G GIDX=4 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_collar_own.sv sno_collar_rdata.sv sno_collar_repair.sv sno_collar.sv sno_fv_collar.sv --top sno_fv_collar
prep -top sno_fv_collar

[files]
rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bg.sv
rtl/sno_collar_own.sv
rtl/sno_collar_rdata.sv
rtl/sno_collar_repair.sv
rtl/sno_collar.sv
dv/formal/sno_fv_collar.sv
