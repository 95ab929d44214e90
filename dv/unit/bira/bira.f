rtl/sno_rom_pkg.sv
rtl/sno_pkg.sv
rtl/sno_bira_search.sv
rtl/sno_bira_collect.sv
rtl/sno_bira_control.sv
rtl/sno_bira.sv
dv/unit/bira/tb_bira_pkg.sv
dv/unit/bira/tb_bira_unit.sv
dv/unit/bira/tb_bira.sv
dv/formal/sva_bira.sv
