-f rtl/sno_top.f
-f rtl/models/macros.f
-f dv/tb/tb.f
