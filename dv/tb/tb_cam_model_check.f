rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
dv/tb/tb_cam_pkg.sv
dv/tb/tb_cam_model_check.sv
