-f rtl/sno_top.f
-f dv/tb/tb.f
