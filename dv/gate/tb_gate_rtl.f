-f rtl/sno_top.f
syn/sno_top_small.sv
-f dv/gate/tb_gate.f
