# ============================================================================
# M50.eqy : SIG_EXPECT write bound in the table of seven builds
# ============================================================================

# The inputs are free, so entries at and past the table depth are written
# too. The RAM wrapper drops a write past a depth that is not a power of two,
# and a 16-entry table has no index past its depth. The write bound and the
# write enable and address check of each RAM are left unmatched. The reduced
# build, whose table of four entries would take entry 4 as entry 0, is
# proved with its register layer in M50_small.eqy.

[gold]
read_slang -D SYNTHESIS gold/rtl/sno_rom_pkg.sv gold/rtl/sno_pkg.sv gold/rtl/sno_ram_1r1w.sv gold/rtl/sno_ctrl_sig.sv M50_sig.sv --top M50_sig
prep -top M50_sig
flatten
async2sync
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/sno_rom_pkg.sv gate/rtl/sno_pkg.sv gate/rtl/sno_ram_1r1w.sv gate/rtl/sno_ctrl_sig.sv M50_sig.sv --top M50_sig
prep -top M50_sig
flatten
async2sync
memory_map

[match *]
gold-nomatch *.write_in_table
gold-nomatch *.u_ram.we_i
gold-nomatch *.u_ram.write_ok

[strategy sat]
use sat
depth 1
