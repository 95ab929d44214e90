+define+SNO_TOP_CFG=SNO_CFG_MIN
-f rtl/sno_top.f
