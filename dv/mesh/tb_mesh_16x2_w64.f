+define+TB_MESH_X=16
+define+TB_MESH_Y=2
+define+TB_MESH_FLIT_W=64
+define+TB_MESH_NUM_VC=3
+define+TB_MESH_NUM_RVC=2
+define+TB_MESH_VC_DEPTH=16
+define+TB_MESH_RVC_DEPTH=8
-f dv/mesh/tb_mesh.f
