-f rtl/builds/sno_top_edge.f
-f rtl/models/macros.f
-f dv/tb/tb.f
