rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_ram_1r1w.sv
-f rtl/models/macros.f
rtl/sno_fuse_load.sv
rtl/sno_fuse_prog.sv
rtl/sno_fuse_chain.sv
rtl/sno_fuse.sv
rtl/sno_hub_regs.sv
rtl/sno_repair_table.sv
rtl/sno_collar_repair.sv
+incdir+dv/unit/fuse
dv/unit/fuse/tb_fuse_pkg.sv
dv/unit/fuse/tb_fuse_otp.sv
dv/unit/fuse/tb_fuse.sv
