# ============================================================================
# sched.sby : scheduler budget, run end, order and progress
# ============================================================================

[tasks]
safety prove part1
order bmc part2
progress bmc part3
cover

[options]
prove: mode prove
order: mode bmc
order: depth 20
progress: mode bmc
progress: depth 28
cover: mode cover
cover: depth 30

[engines]
prove: abc pdr
order: abc bmc3
progress: smtbmc bitwuzla
cover: smtbmc yices

[script]
part1: read_slang -D SYNTHESIS -G PART=1 sno_rom_pkg.sv sno_pkg.sv sno_sched_admit.sv sno_sched_quiesce.sv sno_sched_run.sv sno_sched_serve.sv sno_sched_period.sv sno_sched.sv sno_fv_sched.sv --top sno_fv_sched
part2: read_slang -D SYNTHESIS -G PART=2 sno_rom_pkg.sv sno_pkg.sv sno_sched_admit.sv sno_sched_quiesce.sv sno_sched_run.sv sno_sched_serve.sv sno_sched_period.sv sno_sched.sv sno_fv_sched.sv --top sno_fv_sched
part3: read_slang -D SYNTHESIS -G PART=3 sno_rom_pkg.sv sno_pkg.sv sno_sched_admit.sv sno_sched_quiesce.sv sno_sched_run.sv sno_sched_serve.sv sno_sched_period.sv sno_sched.sv sno_fv_sched.sv --top sno_fv_sched
cover: read_slang -D SYNTHESIS -G PART=0 sno_rom_pkg.sv sno_pkg.sv sno_sched_admit.sv sno_sched_quiesce.sv sno_sched_run.sv sno_sched_serve.sv sno_sched_period.sv sno_sched.sv sno_fv_sched.sv --top sno_fv_sched
prep -top sno_fv_sched

[files]
rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_sched_admit.sv
rtl/sno_sched_quiesce.sv
rtl/sno_sched_run.sv
rtl/sno_sched_serve.sv
rtl/sno_sched_period.sv
rtl/sno_sched.sv
dv/formal/sno_fv_sched.sv
