# ============================================================================
# M08.eqy : pending_q reset value in the session control
# ============================================================================

# Registers start from their reset values. The mutated register is left
# unmatched with the session state that guards its first read.

[gold]
read_slang -D SYNTHESIS gold/rtl/sno_rom_pkg.sv gold/rtl/sno_pkg.sv gold/rtl/sno_ctrl_result.sv gold/rtl/sno_ctrl_run.sv --top sno_ctrl_run
prep -top sno_ctrl_run
flatten
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
memory_map

[gate]
read_slang -D SYNTHESIS gate/rtl/sno_rom_pkg.sv gate/rtl/sno_pkg.sv gate/rtl/sno_ctrl_result.sv gate/rtl/sno_ctrl_run.sv --top sno_ctrl_run
prep -top sno_ctrl_run
flatten
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
memory_map

[match *]
gold-nomatch pending_q
gold-nomatch state_q
gold-nomatch found
gold-nomatch next_collar

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
