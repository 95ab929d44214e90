+define+SNO_TB_PORTS_ONLY
-f rtl/sno_top.f
-f rtl/models/macros.f
-f dv/tb/tb.f
