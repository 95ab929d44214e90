+incdir+rtl/builds
rtl/sno_pkg.sv
rtl/sno_misr.sv
dv/unit/cmp/tb_rom_sig_bench.sv
dv/unit/cmp/tb_rom_sig.sv
