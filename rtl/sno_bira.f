rtl/sno_pkg.sv
rtl/sno_bira_search.sv
rtl/sno_bira.sv
