# ============================================================================
# cmp.sby : comparator fail accounting, signature and CAM records
# ============================================================================

[tasks]
prove accounting
cover accounting
sig sig_prove signature
sig_cover sig_reach signature
cam cam_prove cam_records
cam_cover cam_reach cam_records

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 48
sig_prove: mode prove
sig_prove: depth 10
sig_reach: mode cover
sig_reach: depth 24
cam_prove: mode prove
cam_prove: depth 10
cam_reach: mode cover
cam_reach: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices
sig_prove: smtbmc yices
sig_reach: smtbmc yices
cam_prove: smtbmc yices
cam_reach: smtbmc yices

[script]
accounting: read_slang -D SYNTHESIS sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_ram_1r1w.sv sno_cmp_fifo.sv sno_misr.sv sno_cmp_sig.sv sno_cmp.sv sno_fv_cmp.sv --top sno_fv_cmp
signature: read_slang -D SYNTHESIS -G SIG=1 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_ram_1r1w.sv sno_cmp_fifo.sv sno_misr.sv sno_cmp_sig.sv sno_cmp.sv sno_fv_cmp.sv --top sno_fv_cmp
cam_records: read_slang -D SYNTHESIS -G CAM=1 sno_rom_pkg.sv sno_pkg.sv sno_bg.sv sno_ram_1r1w.sv sno_cmp_fifo.sv sno_misr.sv sno_cmp_sig.sv sno_cmp.sv sno_fv_cmp.sv --top sno_fv_cmp
prep -top sno_fv_cmp

[files]
rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bg.sv
rtl/sno_ram_1r1w.sv
rtl/sno_cmp_fifo.sv
rtl/sno_misr.sv
rtl/sno_cmp_sig.sv
rtl/sno_cmp.sv
dv/formal/sno_fv_cmp.sv
