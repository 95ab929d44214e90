-f rtl/builds/sno_top_min.f
-f rtl/models/macros.f
-f dv/tb/tb.f
