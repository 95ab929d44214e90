# ============================================================================
# M07.eqy : next_entry_q reset value in the sequencer
# ============================================================================

# Registers start from their reset values, on controller 0 of the default
# build, with no abort in the cycle of a collar start (M07_seq.sv). Every
# collar start then writes the register, and the transparent flag is set
# only by a collar start. The register is left unmatched with the state,
# the valid bit, the transparent flag, the registered first element and
# the abort, issue and pair entry decode, so that one partition holds all
# of them.

# The program store and the address generator are the same on both sides
# and are kept as black boxes. They are made black boxes after sim, because
# sim stops at a black box.

[gold]
read_slang -D SYNTHESIS --keep-hierarchy gold/rtl/sno_rom_pkg.sv gold/rtl/sno_pkg.sv gold/rtl/sno_bg.sv gold/rtl/sno_seq_builtin.sv gold/rtl/sno_seq_prog.sv gold/rtl/sno_addr.sv gold/rtl/sno_seq_transp.sv gold/rtl/sno_seq_cam.sv gold/rtl/sno_seq.sv M07_seq.sv --top M07_seq
prep -top M07_seq
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
blackbox sno_seq_prog* sno_addr*
flatten
memory_map

[gate]
read_slang -D SYNTHESIS --keep-hierarchy gate/rtl/sno_rom_pkg.sv gate/rtl/sno_pkg.sv gate/rtl/sno_bg.sv gate/rtl/sno_seq_builtin.sv gate/rtl/sno_seq_prog.sv gate/rtl/sno_addr.sv gate/rtl/sno_seq_transp.sv gate/rtl/sno_seq_cam.sv gate/rtl/sno_seq.sv M07_seq.sv --top M07_seq
prep -top M07_seq
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
blackbox sno_seq_prog* sno_addr*
flatten
memory_map

[match *]
gold-nomatch u_seq.next_entry_q
gold-nomatch u_seq.next_valid_q
gold-nomatch u_seq.state_q
gold-nomatch u_seq.active
gold-nomatch u_seq.first_*
gold-nomatch u_seq.enter_*
gold-nomatch u_seq.advance
gold-nomatch u_seq.abort*
gold-nomatch u_seq.issue
gold-nomatch u_seq.pause_end
gold-nomatch u_seq.u_transp.active_*
gold-nomatch u_seq.u_transp.first_*
gold-nomatch u_seq.u_transp.next_*
gold-nomatch u_seq.u_transp.enter_*
gold-nomatch u_seq.u_transp.issue_i
gold-nomatch u_seq.u_transp.running_i
gold-nomatch u_seq.u_transp.abort*
gold-nomatch u_seq.u_transp.u_first.*
gold-nomatch u_seq.u_transp.u_following.transparent_i

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
