+incdir+dv/tb
dv/tb/tb_apb_if.sv
dv/tb/tb_jtag_if.sv
dv/tb/sno_tb_pkg.sv
dv/tb/tb_otp.sv
dv/gate/tb_gate.sv
