+define+IBUF_TB_LOCAL
+define+IBUF_TB_FLOPS
-f dv/bist/tb_lnc_bist.f
