+define+TB_MESH_X=16
+define+TB_MESH_Y=2
+define+TB_MESH_FLIT_W=512
+define+TB_MESH_NUM_VC=1
+define+TB_MESH_NUM_RVC=3
+define+TB_MESH_VC_DEPTH=4
+define+TB_MESH_RVC_DEPTH=4
-f dv/mesh/tb_mesh.f
