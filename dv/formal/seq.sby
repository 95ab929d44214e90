# ============================================================================
# seq.sby : transparent spacing, origin order and signature reads
# ============================================================================

[tasks]
rl1 bmc rl_1
rl2 bmc rl_2
rl3 bmc rl_3
cover rl_any

[options]
bmc: mode bmc
bmc: depth 34
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
rl_1: read_slang -D SYNTHESIS -G RL=1 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_seq_builtin.sv sno_seq_prog.sv sno_addr.sv sno_seq_transp.sv sno_seq_cam.sv sno_seq.sv sno_fv_seq.sv --top sno_fv_seq
rl_2: read_slang -D SYNTHESIS -G RL=2 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_seq_builtin.sv sno_seq_prog.sv sno_addr.sv sno_seq_transp.sv sno_seq_cam.sv sno_seq.sv sno_fv_seq.sv --top sno_fv_seq
rl_3: read_slang -D SYNTHESIS -G RL=3 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_seq_builtin.sv sno_seq_prog.sv sno_addr.sv sno_seq_transp.sv sno_seq_cam.sv sno_seq.sv sno_fv_seq.sv --top sno_fv_seq
rl_any: read_slang -D SYNTHESIS -G RL=0 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_seq_builtin.sv sno_seq_prog.sv sno_addr.sv sno_seq_transp.sv sno_seq_cam.sv sno_seq.sv sno_fv_seq.sv --top sno_fv_seq
prep -top sno_fv_seq

[files]
rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bg.sv
rtl/sno_seq_builtin.sv
rtl/sno_seq_prog.sv
rtl/sno_addr.sv
rtl/sno_seq_transp.sv
rtl/sno_seq_cam.sv
rtl/sno_seq.sv
dv/formal/sno_fv_seq.sv
