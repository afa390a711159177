+define+IBUF_TB_MIN
+define+IBUF_TB_FLOPS
-f dv/bist/tb_lnc_bist.f
