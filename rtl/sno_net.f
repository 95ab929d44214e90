rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_net_crc.sv
rtl/sno_net_rx.sv
rtl/sno_net_link.sv
rtl/sno_net_master.sv
rtl/sno_net_node.sv
