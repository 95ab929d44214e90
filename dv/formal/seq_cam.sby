# ============================================================================
# seq_cam.sby : CAM-ML operations and the invalidate sweep
# ============================================================================

[tasks]
bmc
prove
cover

[options]
bmc: mode bmc
bmc: depth 30
prove: mode prove
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_seq_builtin.sv sno_seq_prog.sv sno_addr.sv sno_seq_transp.sv sno_seq_cam.sv sno_seq.sv sno_fv_seq_cam.sv --top sno_fv_seq_cam
prep -top sno_fv_seq_cam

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
dv/formal/sno_fv_seq_cam.sv
