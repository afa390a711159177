+define+TB_TOP_AXIS_MESH_X=2
+define+TB_TOP_AXIS_MESH_Y=2
+define+TB_TOP_AXIS_CHANNELS=16
+define+TB_TOP_AXIS_CHANNEL_SEGMENTS=16
-f dv/top_axis/tb_top_axis.f
