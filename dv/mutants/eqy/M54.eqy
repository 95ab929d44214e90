# ============================================================================
# M54.eqy : CAM step counter reset value in the sequencer
# ============================================================================

# Registers start from their reset values, on controller 1 of the CAM build,
# which holds two CAM collars. Every collar start loads the step counter, and
# until then the CAM state is idle and the run flag clear. The counter is
# left unmatched with that state, the flag and the nets decoded from them.

# The March, transparent and program blocks are the same on both sides and
# are kept as black boxes. They are made black boxes after sim, because sim
# stops at a black box.

[gold]
read_slang -D SYNTHESIS -G CFG=sno_pkg::SNO_CFG_CAM -G IDX=1 --keep-hierarchy gold/rtl/sno_rom_pkg.sv gold/rtl/sno_pkg.sv gold/rtl/sno_bg.sv gold/rtl/sno_seq_builtin.sv gold/rtl/sno_seq_prog.sv gold/rtl/sno_addr.sv gold/rtl/sno_seq_transp.sv gold/rtl/sno_seq_cam.sv gold/rtl/sno_seq.sv --top sno_seq
prep -top sno_seq
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
blackbox sno_seq_prog* sno_addr* sno_seq_transp*
flatten
memory_map

[gate]
read_slang -D SYNTHESIS -G CFG=sno_pkg::SNO_CFG_CAM -G IDX=1 --keep-hierarchy gate/rtl/sno_rom_pkg.sv gate/rtl/sno_pkg.sv gate/rtl/sno_bg.sv gate/rtl/sno_seq_builtin.sv gate/rtl/sno_seq_prog.sv gate/rtl/sno_addr.sv gate/rtl/sno_seq_transp.sv gate/rtl/sno_seq_cam.sv gate/rtl/sno_seq.sv --top sno_seq
prep -top sno_seq
async2sync
sim -clock clk_i -resetn rst_n_i -rstlen 1 -n 1 -w
blackbox sno_seq_prog* sno_addr* sno_seq_transp*
flatten
memory_map

[match *]
gold-nomatch g_cam.u_cam.step_q
gold-nomatch g_cam.u_cam.state_q
gold-nomatch cam_run_q
gold-nomatch g_cam.u_cam.issue
gold-nomatch g_cam.u_cam.sweep_issue
gold-nomatch g_cam.u_cam.working
gold-nomatch g_cam.u_cam.issue_o
gold-nomatch g_cam.u_cam.busy_o
gold-nomatch g_cam.u_cam.done_o
gold-nomatch g_cam.u_cam.sweeping_o
gold-nomatch g_cam.u_cam.restore_o
gold-nomatch cam_issue
gold-nomatch cam_busy
gold-nomatch cam_done
gold-nomatch cam_sweeping
gold-nomatch cam_restore
gold-nomatch g_cam.u_cam.element_end
gold-nomatch g_cam.u_cam.run_end
gold-nomatch g_cam.u_cam.final_op
gold-nomatch g_cam.u_cam.is_write
gold-nomatch g_cam.u_cam.complement
gold-nomatch g_cam.u_cam.mode
gold-nomatch g_cam.u_cam.address
gold-nomatch g_cam.u_cam.op_o
gold-nomatch g_cam.u_cam.check_o
gold-nomatch g_cam.u_cam.resume_op_o
gold-nomatch cam_op
gold-nomatch cam_check
gold-nomatch cam_resume_op

[strategy sat]
use sat
depth 1

[strategy pdr]
use sby
engine abc pdr
