-f rtl/builds/sno_top_rom.f
-f rtl/models/macros.f
dv/unit/collar/tb_sno_ref_pkg.sv
dv/unit/cmp/tb_cmp_pkg.sv
dv/tb/tb_otp.sv
dv/unit/cmp/tb_ctrl_rom.sv
