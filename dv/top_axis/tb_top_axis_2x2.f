+define+TB_TOP_AXIS_MESH_X=2
+define+TB_TOP_AXIS_MESH_Y=2
+define+TB_TOP_AXIS_FLIT_W=64
+define+TB_TOP_AXIS_NUM_VC=1
+define+TB_TOP_AXIS_VC_DEPTH=4
-f dv/top_axis/tb_top_axis.f
