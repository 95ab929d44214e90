rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_ram_1r1w.sv
-f rtl/models/macros.f
rtl/sno_sched_admit.sv
rtl/sno_sched_quiesce.sv
rtl/sno_sched_run.sv
rtl/sno_sched_serve.sv
rtl/sno_sched_period.sv
rtl/sno_sched.sv
rtl/sno_hub_regs.sv
rtl/sno_repair_table.sv
dv/unit/sched/tb_sched_if.sv
dv/unit/sched/tb_sched_pkg.sv
dv/unit/sched/tb_sched.sv
dv/formal/sva_sched.sv
