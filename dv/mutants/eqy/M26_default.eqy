# ============================================================================
# M26_default.eqy : latency table bound in every comparator of the default build
# ============================================================================

[gold]
read_slang -D SYNTHESIS -D M26_CFG=SNO_CFG_DEFAULT --keep-hierarchy gold/rtl/sno_rom_pkg.sv gold/rtl/sno_pkg.sv gold/rtl/sno_bg.sv gold/rtl/sno_ram_1r1w.sv gold/rtl/sno_cmp_fifo.sv gold/rtl/sno_misr.sv gold/rtl/sno_cmp_sig.sv gold/rtl/sno_cmp.sv M26_cmp.sv --top M26_cmp
hierarchy -top M26_cmp
blackbox sno_cmp_fifo*
prep -top M26_cmp
flatten
async2sync

[gate]
read_slang -D SYNTHESIS -D M26_CFG=SNO_CFG_DEFAULT --keep-hierarchy gate/rtl/sno_rom_pkg.sv gate/rtl/sno_pkg.sv gate/rtl/sno_bg.sv gate/rtl/sno_ram_1r1w.sv gate/rtl/sno_cmp_fifo.sv gate/rtl/sno_misr.sv gate/rtl/sno_cmp_sig.sv gate/rtl/sno_cmp.sv M26_cmp.sv --top M26_cmp
hierarchy -top M26_cmp
blackbox sno_cmp_fifo*
prep -top M26_cmp
flatten
async2sync

[strategy sat]
use sat
depth 1
