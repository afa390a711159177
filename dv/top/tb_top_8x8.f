+define+TB_TOP_MESH_X=8
+define+TB_TOP_MESH_Y=8
-f dv/top/tb_top.f
