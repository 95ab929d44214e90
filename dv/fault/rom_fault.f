+define+SNO_TOP_CFG=SNO_CFG_ROM
-f rtl/sno_top.f
+incdir+dv/tb
+incdir+dv/fault
dv/tb/tb_apb_if.sv
dv/tb/tb_jtag_if.sv
dv/fault/rom_fault_pkg.sv
dv/fault/rom_fault_macro.sv
dv/tb/tb_otp.sv
dv/fault/tb_rom_fault.sv
