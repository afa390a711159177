+define+IBUF_TB_LOCAL
+define+IBUF_TB_FLOPS
-f dv/ibuf/tb_lnc_ibuf.f
