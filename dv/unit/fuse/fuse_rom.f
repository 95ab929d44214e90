+define+TB_FUSE_CFG=SNO_CFG_ROM
-f dv/unit/fuse/fuse.f
