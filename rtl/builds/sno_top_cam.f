+define+SNO_TOP_CFG=SNO_CFG_CAM
-f rtl/sno_top.f
