-f rtl/builds/sno_top_rom.f
-f rtl/models/macros.f
-f dv/tb/tb.f
