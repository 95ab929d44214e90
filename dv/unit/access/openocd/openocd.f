-f rtl/sno_access.f
dv/unit/access/openocd/tb_access_openocd.sv
dv/unit/access/openocd/rbb_server.c
