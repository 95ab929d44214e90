-f rtl/sno_access.f
+incdir+dv/unit/access
dv/unit/access/tb_access.sv
