rtl/sno_ram_1r1w.sv
-f rtl/models/macros.f
dv/unit/ram/tb_ram_bench.sv
dv/unit/ram/tb_ram.sv
