rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
dv/cov/cov_access.sv
dv/cov/cov_tap.sv
dv/cov/cov_net_master.sv
dv/cov/cov_net_node.sv
dv/cov/cov_sched.sv
dv/cov/cov_ctrl.sv
dv/cov/cov_collar.sv
dv/cov/cov_fifo.sv
dv/cov/cov_bira.sv
dv/cov/cov_fuse.sv
dv/cov/cov_transp.sv
dv/cov/cov_sig.sv
dv/cov/cov_cam.sv
dv/cov/cov_bind.sv
