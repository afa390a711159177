+define+IBUF_TB_MAX
-f dv/ibuf/tb_lnc_ibuf.f
