+define+TB_MESH_X=3
+define+TB_MESH_Y=5
+define+TB_MESH_FLIT_W=512
+define+TB_MESH_NUM_VC=3
+define+TB_MESH_NUM_RVC=3
+define+TB_MESH_VC_DEPTH=16
+define+TB_MESH_RVC_DEPTH=16
-f dv/mesh/tb_mesh.f
