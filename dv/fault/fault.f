+define+SNO_TOP_CFG=SNO_CFG_RING
-f rtl/sno_top.f
+incdir+dv/tb
+incdir+dv/fault
dv/tb/tb_apb_if.sv
dv/tb/tb_jtag_if.sv
dv/fault/fault_pkg.sv
dv/fault/fault_macro.sv
dv/tb/tb_otp.sv
dv/fault/tb_fault.sv
