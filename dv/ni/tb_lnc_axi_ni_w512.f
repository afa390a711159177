+define+TB_NI_FLIT_W=512
-f dv/ni/tb_lnc_axi_ni.f
