+define+TB_BIST_COST_X=4
+define+TB_BIST_COST_Y=4
-f rtl/router/router.f
-f rtl/macros/macros_sim.f
-f rtl/common/common_chk.f
-f rtl/router/router_chk.f
dv/mesh/tb_mesh_if.sv
dv/mesh/tb_mesh_pkg.sv
dv/checkers/lnc_credit_link_chk.sv
dv/top_bist/tb_bist_cost.sv
