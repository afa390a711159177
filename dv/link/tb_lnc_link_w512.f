+define+LNC_LINK_TB_FLIT_W=512
-f dv/link/tb_lnc_link.f
