+define+SNO_TOP_CFG=SNO_CFG_RING
-f rtl/sno_top.f
