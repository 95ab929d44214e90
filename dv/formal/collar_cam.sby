# ============================================================================
# collar_cam.sby : CAM collar ownership and search timing
# ============================================================================

[tasks]
cam_sl1 prove gidx0
cam_sl2 prove gidx1
cam_sl3 prove gidx2
cam_sl1_cover cover gidx0
cam_sl3_cover cover gidx2

[options]
prove: mode prove
prove: depth 10
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
gidx0: read_slang -D SYNTHESIS -G GIDX=0 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_collar_own.sv sno_collar_rdata.sv sno_collar_cam.sv sno_fv_collar_cam.sv --top sno_fv_collar_cam
gidx1: read_slang -D SYNTHESIS -G GIDX=1 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_collar_own.sv sno_collar_rdata.sv sno_collar_cam.sv sno_fv_collar_cam.sv --top sno_fv_collar_cam
gidx2: read_slang -D SYNTHESIS -G GIDX=2 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_collar_own.sv sno_collar_rdata.sv sno_collar_cam.sv sno_fv_collar_cam.sv --top sno_fv_collar_cam
prep -top sno_fv_collar_cam

[files]
rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bg.sv
rtl/sno_collar_own.sv
rtl/sno_collar_rdata.sv
rtl/sno_collar_cam.sv
dv/formal/sno_fv_collar_cam.sv
