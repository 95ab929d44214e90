rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bg.sv
rtl/sno_ram_1r1w.sv
rtl/sno_cmp_fifo.sv
rtl/sno_misr.sv
rtl/sno_cmp_sig.sv
rtl/sno_cmp.sv
