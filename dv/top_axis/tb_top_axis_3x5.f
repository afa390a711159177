+define+TB_TOP_AXIS_MESH_X=3
+define+TB_TOP_AXIS_MESH_Y=5
+define+TB_TOP_AXIS_FLIT_W=512
+define+TB_TOP_AXIS_NUM_VC=3
+define+TB_TOP_AXIS_VC_DEPTH=16
-f dv/top_axis/tb_top_axis.f
