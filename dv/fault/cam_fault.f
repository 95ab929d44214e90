-f rtl/builds/sno_top_cam.f
+incdir+dv/tb
+incdir+dv/fault
dv/tb/tb_apb_if.sv
dv/tb/tb_jtag_if.sv
dv/tb/tb_cam_pkg.sv
dv/fault/cam_fault_pkg.sv
dv/fault/cam_fault_macro.sv
dv/tb/tb_otp.sv
dv/fault/tb_cam_fault.sv
