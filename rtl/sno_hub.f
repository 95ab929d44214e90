rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_sync.sv
rtl/sno_rst_sync.sv
rtl/sno_ram_1r1w.sv
rtl/sno_tap.sv
rtl/sno_access_cdc_tck.sv
rtl/sno_access_cdc_clk.sv
rtl/sno_apb_slave.sv
rtl/sno_access_arb.sv
rtl/sno_access.sv
rtl/sno_net_crc.sv
rtl/sno_net_rx.sv
rtl/sno_net_master.sv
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
