+incdir+dv/tb
dv/tb/tb_apb_if.sv
dv/tb/tb_jtag_if.sv
dv/tb/tb_otp.sv
dv/tb/tb_cam_pkg.sv
dv/tb/sno_tb_pkg.sv
dv/tb/tb_cfg_pkg.sv
dv/tb/tb_top_if.sv
dv/tb/tb_top_pkg.sv
dv/tb/tb_macro.sv
dv/tb/tb_client.sv
dv/tb/tb_top.sv
