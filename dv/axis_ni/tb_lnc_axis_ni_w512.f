+define+TB_AXIS_FLIT_W=512
-f dv/axis_ni/tb_lnc_axis_ni.f
