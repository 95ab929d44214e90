-f rtl/builds/sno_top_ring.f
-f rtl/models/macros.f
-f dv/tb/tb.f
