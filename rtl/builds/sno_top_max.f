+define+SNO_TOP_CFG=SNO_CFG_MAX
-f rtl/sno_top.f
