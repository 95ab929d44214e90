rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_ram_1r1w.sv
rtl/sno_ctrl_regs.sv
rtl/sno_ctrl_sig.sv
dv/unit/cmp/tb_ctrl_sig_bench.sv
dv/unit/cmp/tb_ctrl_sig.sv
