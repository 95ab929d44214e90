rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bg.sv
rtl/sno_ram_1r1w.sv
rtl/sno_cmp_fifo.sv
rtl/sno_misr.sv
rtl/sno_cmp_sig.sv
rtl/sno_cmp.sv
dv/unit/collar/tb_sno_ref_pkg.sv
dv/unit/cmp/tb_cmp_pkg.sv
dv/unit/cmp/tb_cmp_bench.sv
dv/unit/cmp/tb_cmp.sv
dv/unit/cmp/tb_cmp_transp_bench.sv
dv/unit/cmp/tb_cmp_transp.sv
dv/unit/cmp/tb_cmp_sig_bench.sv
dv/unit/cmp/tb_cmp_sig.sv
dv/unit/cmp/tb_cmp_cam_bench.sv
dv/unit/cmp/tb_cmp_cam.sv
dv/formal/sva_cmp_fifo.sv
