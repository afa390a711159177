+define+TB_MESH_X=2
+define+TB_MESH_Y=2
-f dv/mesh/tb_mesh.f
