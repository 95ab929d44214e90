rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bg.sv
rtl/sno_seq_builtin.sv
rtl/sno_seq_prog.sv
rtl/sno_addr.sv
rtl/sno_seq_transp.sv
rtl/sno_seq_cam.sv
rtl/sno_seq.sv
dv/unit/seq/tb_seq_pkg.sv
dv/unit/seq/tb_seq_cam.sv
dv/formal/sva_seq.sv
