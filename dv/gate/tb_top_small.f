+define+SNO_TOP_CFG=SNO_CFG_SMALL
-f rtl/sno_top.f
-f rtl/models/macros.f
-f dv/tb/tb.f
