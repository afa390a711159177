+define+TB_TOP_MESH_X=16
+define+TB_TOP_MESH_Y=2
-f dv/top/tb_top.f
