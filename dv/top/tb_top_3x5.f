+define+TB_TOP_MESH_X=3
+define+TB_TOP_MESH_Y=5
+define+TB_TOP_FLIT_W=512
+define+TB_TOP_NUM_VC=3
+define+TB_TOP_VC_DEPTH=16
-f dv/top/tb_top.f
