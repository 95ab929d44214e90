+define+SNO_TOP_CFG=SNO_CFG_ROM
-f rtl/sno_top.f
