-f syn/sno_top_small.f
-f dv/gate/tb_gate.f
