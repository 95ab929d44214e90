+define+TB_FUSE_CFG=SNO_CFG_SMALL
-f dv/unit/fuse/fuse.f
