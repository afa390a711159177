+define+IBUF_TB_MIN
+define+IBUF_TB_FLOPS
-f dv/ibuf/tb_lnc_ibuf.f
