# ============================================================================
# M50_small.eqy : SIG_EXPECT write bound behind the register layer
# ============================================================================

# The reduced build has four collars per controller, a power of two, so the
# wider bound would write entry 0 when the entry index is 4. The table is
# therefore proved with the register layer that drives it, on controller 0
# of the reduced build, from reset values. The request register, the access
# state and the write port of the table are left unmatched, so that one
# partition holds the decode of every table write.

# The other blocks of the controller are the same on both sides and are kept
# as black boxes. They are made black boxes after sim, because sim stops at
# a black box.

[gold]
read_slang -D SYNTHESIS -G CFG=sno_pkg::SNO_CFG_SMALL -G IDX=0 --keep-hierarchy gold/rtl/sno_rom_pkg.sv gold/rtl/sno_pkg.sv gold/rtl/models/fakeregfile_64x64.sv gold/rtl/sno_ram_1r1w.sv gold/rtl/sno_bg.sv gold/rtl/sno_net_crc.sv gold/rtl/sno_net_rx.sv gold/rtl/sno_net_link.sv gold/rtl/sno_net_node.sv gold/rtl/sno_seq_builtin.sv gold/rtl/sno_seq_prog.sv gold/rtl/sno_addr.sv gold/rtl/sno_seq_transp.sv gold/rtl/sno_seq_cam.sv gold/rtl/sno_seq.sv gold/rtl/sno_cmp_fifo.sv gold/rtl/sno_misr.sv gold/rtl/sno_cmp_sig.sv gold/rtl/sno_cmp.sv gold/rtl/sno_bira_search.sv gold/rtl/sno_bira_collect.sv gold/rtl/sno_bira_control.sv gold/rtl/sno_bira.sv gold/rtl/sno_ctrl_regs.sv gold/rtl/sno_ctrl_result.sv gold/rtl/sno_ctrl_sig.sv gold/rtl/sno_ctrl_run.sv gold/rtl/sno_ctrl.sv --top sno_ctrl
prep -top sno_ctrl
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
blackbox sno_net_node* sno_ctrl_run* sno_seq* sno_cmp* sno_bira*
flatten
memory_map

[gate]
read_slang -D SYNTHESIS -G CFG=sno_pkg::SNO_CFG_SMALL -G IDX=0 --keep-hierarchy gate/rtl/sno_rom_pkg.sv gate/rtl/sno_pkg.sv gate/rtl/models/fakeregfile_64x64.sv gate/rtl/sno_ram_1r1w.sv gate/rtl/sno_bg.sv gate/rtl/sno_net_crc.sv gate/rtl/sno_net_rx.sv gate/rtl/sno_net_link.sv gate/rtl/sno_net_node.sv gate/rtl/sno_seq_builtin.sv gate/rtl/sno_seq_prog.sv gate/rtl/sno_addr.sv gate/rtl/sno_seq_transp.sv gate/rtl/sno_seq_cam.sv gate/rtl/sno_seq.sv gate/rtl/sno_cmp_fifo.sv gate/rtl/sno_misr.sv gate/rtl/sno_cmp_sig.sv gate/rtl/sno_cmp.sv gate/rtl/sno_bira_search.sv gate/rtl/sno_bira_collect.sv gate/rtl/sno_bira_control.sv gate/rtl/sno_bira.sv gate/rtl/sno_ctrl_regs.sv gate/rtl/sno_ctrl_result.sv gate/rtl/sno_ctrl_sig.sv gate/rtl/sno_ctrl_run.sv gate/rtl/sno_ctrl.sv --top sno_ctrl
prep -top sno_ctrl
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
blackbox sno_net_node* sno_ctrl_run* sno_seq* sno_cmp* sno_bira*
flatten
memory_map

[match *]
gold-nomatch u_regs.state_q
gold-nomatch u_regs.req_q
gold-nomatch u_regs.offset
gold-nomatch u_regs.expect_*
gold-nomatch expect_we
gold-nomatch expect_entry
gold-nomatch u_sig.we_i
gold-nomatch u_sig.entry_i
gold-nomatch u_sig.write_*
gold-nomatch u_sig.g_word.*.u_ram.we_i
gold-nomatch u_sig.g_word.*.u_ram.waddr_i
gold-nomatch u_sig.g_word.*.u_ram.write_ok

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
