rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_ram_1r1w.sv
rtl/sno_fuse_load.sv
rtl/sno_fuse_prog.sv
rtl/sno_fuse_chain.sv
rtl/sno_fuse.sv
