rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_misr.sv
dv/unit/cmp/tb_rom_sig_bench.sv
dv/unit/cmp/tb_rom_sig.sv
