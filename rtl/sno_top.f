rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_sync.sv
rtl/sno_rst_sync.sv
rtl/sno_ram_1r1w.sv
rtl/sno_bg.sv
rtl/sno_net_crc.sv
rtl/sno_net_rx.sv
rtl/sno_net_link.sv
rtl/sno_net_master.sv
rtl/sno_net_node.sv
rtl/sno_tap.sv
rtl/sno_access_cdc_tck.sv
rtl/sno_access_cdc_clk.sv
rtl/sno_apb_slave.sv
rtl/sno_access_arb.sv
rtl/sno_access.sv
rtl/sno_sched_admit.sv
rtl/sno_sched_quiesce.sv
rtl/sno_sched_run.sv
rtl/sno_sched_serve.sv
rtl/sno_sched_period.sv
rtl/sno_sched.sv
rtl/sno_hub_regs.sv
rtl/sno_repair_table.sv
rtl/sno_fuse_load.sv
rtl/sno_fuse_prog.sv
rtl/sno_fuse_chain.sv
rtl/sno_fuse.sv
rtl/sno_hub.sv
rtl/sno_seq_builtin.sv
rtl/sno_seq_prog.sv
rtl/sno_addr.sv
rtl/sno_seq_transp.sv
rtl/sno_seq_cam.sv
rtl/sno_seq.sv
rtl/sno_cmp_fifo.sv
rtl/sno_misr.sv
rtl/sno_cmp_sig.sv
rtl/sno_cmp.sv
rtl/sno_bira_search.sv
rtl/sno_bira_collect.sv
rtl/sno_bira_control.sv
rtl/sno_bira.sv
rtl/sno_ctrl_regs.sv
rtl/sno_ctrl_result.sv
rtl/sno_ctrl_sig.sv
rtl/sno_ctrl_run.sv
rtl/sno_ctrl.sv
rtl/sno_collar_own.sv
rtl/sno_collar_rdata.sv
rtl/sno_collar_repair.sv
rtl/sno_collar_cam.sv
rtl/sno_collar.sv
rtl/sno_top.sv
