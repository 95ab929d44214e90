+define+SNO_TB_PORTS_ONLY
+define+SNO_TB_DUT=sno_top_small
+define+SNO_TOP_CFG=SNO_CFG_SMALL
+define+SNO_CAM_PORTS
-f rtl/models/macros.f
-f dv/tb/tb.f
