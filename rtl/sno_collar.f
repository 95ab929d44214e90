rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bg.sv
rtl/sno_collar_own.sv
rtl/sno_collar_rdata.sv
rtl/sno_collar_repair.sv
rtl/sno_collar_cam.sv
rtl/sno_collar.sv
