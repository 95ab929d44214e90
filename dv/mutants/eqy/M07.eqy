# ============================================================================
# M07.eqy : next_entry_q reset value in the sequencer
# ============================================================================

# Registers start from their reset values. The mutated register is left
# unmatched with the valid bit and the decode that guard its first read.

[gold]
read_slang -D SYNTHESIS gold/rtl/sno_rom_pkg.sv gold/rtl/sno_pkg.sv gold/rtl/sno_bg.sv gold/rtl/sno_seq_builtin.sv gold/rtl/sno_seq_prog.sv gold/rtl/sno_addr.sv gold/rtl/sno_seq_transp.sv gold/rtl/sno_seq_cam.sv gold/rtl/sno_seq.sv --top sno_seq
prep -top sno_seq
flatten
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/sno_rom_pkg.sv gate/rtl/sno_pkg.sv gate/rtl/sno_bg.sv gate/rtl/sno_seq_builtin.sv gate/rtl/sno_seq_prog.sv gate/rtl/sno_addr.sv gate/rtl/sno_seq_transp.sv gate/rtl/sno_seq_cam.sv gate/rtl/sno_seq.sv --top sno_seq
prep -top sno_seq
flatten
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
memory_map

[match *]
gold-nomatch next_entry_q
gold-nomatch next_valid_q
gold-nomatch first_word
gold-nomatch first_last
gold-nomatch first_builtin
gold-nomatch first_builtin_last
gold-nomatch enter_pair
gold-nomatch enter_word
gold-nomatch u_first.*

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
