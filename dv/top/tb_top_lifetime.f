+define+LNC_SLICE_W=12
-f dv/top/tb_top_2x2.f
dv/top/tb_top_lifetime.sv
