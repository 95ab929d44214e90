+define+SNO_TOP_CFG=SNO_CFG_EDGE
-f rtl/sno_top.f
