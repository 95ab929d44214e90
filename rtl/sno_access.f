rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_sync.sv
rtl/sno_rst_sync.sv
rtl/sno_tap.sv
rtl/sno_access_cdc_tck.sv
rtl/sno_access_cdc_clk.sv
rtl/sno_apb_slave.sv
rtl/sno_access_arb.sv
rtl/sno_access.sv
