+incdir+dv/top_axis
+incdir+dv/common
-f rtl/lnc_mesh_axis.f
-f rtl/macros/macros_sim.f
-f rtl/common/common_chk.f
-f rtl/ni_axis/ni_axis_chk.f
-f rtl/router/router_chk.f
+incdir+dv/checkers
dv/checkers/lnc_credit_link_chk.sv
rtl/regs/lnc_regs_chk.sv
rtl/regs/lnc_regs_bind.sv
dv/top_axis/tb_top_axis_pkg.sv
dv/top_axis/tb_top_axis_tile_if.sv
dv/top_axis/tb_top_axis_mesh_if.sv
dv/top_axis/tb_top_axis_agent_pkg.sv
dv/top_axis/tb_top_axis_env_pkg.sv
dv/top_axis/tb_top_axis_test_pkg.sv
dv/top_axis/tb_top_axis.sv
