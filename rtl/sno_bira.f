rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bira_search.sv
rtl/sno_bira_collect.sv
rtl/sno_bira_control.sv
rtl/sno_bira.sv
