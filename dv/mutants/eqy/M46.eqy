# ============================================================================
# M46.eqy : rom_q reset value in the comparator of the ROM build
# ============================================================================

# Registers start from their reset values. The mutated register is left
# unmatched with the pass-end flag that guards its only read.

[gold]
read_slang -D SYNTHESIS -G CFG=sno_pkg::SNO_CFG_ROM gold/rtl/sno_rom_pkg.sv gold/rtl/sno_pkg.sv gold/rtl/sno_bg.sv gold/rtl/sno_ram_1r1w.sv gold/rtl/sno_cmp_fifo.sv gold/rtl/sno_misr.sv gold/rtl/sno_cmp_sig.sv gold/rtl/sno_cmp.sv --top sno_cmp
prep -top sno_cmp
flatten
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
memory_map

[gate]
read_slang -D SYNTHESIS -G CFG=sno_pkg::SNO_CFG_ROM gate/rtl/sno_rom_pkg.sv gate/rtl/sno_pkg.sv gate/rtl/sno_bg.sv gate/rtl/sno_ram_1r1w.sv gate/rtl/sno_cmp_fifo.sv gate/rtl/sno_misr.sv gate/rtl/sno_cmp_sig.sv gate/rtl/sno_cmp.sv --top sno_cmp
prep -top sno_cmp
flatten
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
memory_map

[match *]
gold-nomatch rom_q
gold-nomatch expected_sig
gold-nomatch u_sig.expected_i
gold-nomatch u_sig.reference
gold-nomatch u_sig.mismatch
gold-nomatch u_sig.mismatch_o
gold-nomatch sig_mismatch
gold-nomatch u_sig.pass_end_q
gold-nomatch u_sig.pass_end_o
gold-nomatch sig_pass_end

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
