-f rtl/router/router.f
-f rtl/macros/macros_sim.f
-f rtl/common/common_chk.f
-f rtl/router/router_chk.f
dv/mesh/tb_mesh_if.sv
dv/mesh/tb_mesh_pkg.sv
dv/mesh/tb_mesh.sv
-f dv/checkers/credit_chk.f
