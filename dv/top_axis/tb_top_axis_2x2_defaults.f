+define+TB_TOP_AXIS_MESH_X=2
+define+TB_TOP_AXIS_MESH_Y=2
-f dv/top_axis/tb_top_axis.f
