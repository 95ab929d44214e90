+define+TB_FUSE_CFG=SNO_CFG_CAM
-f dv/unit/fuse/fuse.f
