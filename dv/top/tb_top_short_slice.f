+define+LNC_SLICE_W=12
-f dv/top/tb_top.f
