-f rtl/builds/sno_top_max.f
-f rtl/models/macros.f
-f dv/tb/tb.f
