+define+TB_REACH_X=5
+define+TB_REACH_Y=3
-f dv/fmgr/tb_lnc_reach.f
