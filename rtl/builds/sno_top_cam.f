+define+SNO_TOP_CFG=SNO_CFG_CAM
+define+SNO_CAM_PORTS
-f rtl/sno_top.f
