+define+TB_MESH_X=8
+define+TB_MESH_Y=8
+define+TB_MESH_FLIT_W=64
-f rtl/router/router.f
-f rtl/macros/macros_sim.f
rtl/router/lnc_link_chk.sv
rtl/router/lnc_link_bind.sv
rtl/router/lnc_alloc_chk.sv
rtl/router/lnc_alloc_in_chk.sv
rtl/router/lnc_alloc_out_chk.sv
rtl/router/lnc_alloc_bind.sv
rtl/router/lnc_xbar_out_chk.sv
rtl/router/lnc_xbar_bind.sv
dv/mesh/tb_mesh_if.sv
dv/mesh/tb_mesh_pkg.sv
dv/mesh/tb_mesh.sv
