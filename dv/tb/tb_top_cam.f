-f rtl/builds/sno_top_cam.f
-f rtl/models/macros.f
-f dv/tb/tb.f
