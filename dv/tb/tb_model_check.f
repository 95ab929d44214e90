rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
+incdir+dv/tb
dv/tb/tb_apb_if.sv
dv/tb/tb_jtag_if.sv
dv/tb/tb_cam_pkg.sv
dv/tb/sno_tb_pkg.sv
dv/tb/tb_model_check.sv
