+define+SNO_TOP_CFG=SNO_CFG_SMALL
+define+SNO_CAM_PORTS
-f rtl/sno_top.f
-f rtl/models/macros.f
-f dv/tb/tb.f
