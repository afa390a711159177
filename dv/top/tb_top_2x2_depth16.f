+define+TB_TOP_MESH_X=2
+define+TB_TOP_MESH_Y=2
+define+TB_TOP_FLIT_W=64
+define+TB_TOP_NUM_VC=1
+define+TB_TOP_VC_DEPTH=16
-f dv/top/tb_top.f
