+define+SNO_CAM_PORTS
-f rtl/sno_top.f
syn/sno_top_small.sv
