+incdir+dv/top
+incdir+dv/common
-f rtl/lnc_mesh_axi.f
-f rtl/macros/macros_sim.f
-f rtl/common/common_chk.f
-f rtl/ni/ni_chk.f
-f rtl/router/router_chk.f
rtl/regs/lnc_regs_chk.sv
rtl/regs/lnc_regs_bind.sv
dv/top/tb_top_pkg.sv
dv/top/tb_top_tile_if.sv
dv/top/tb_top_mesh_if.sv
dv/top/tb_top_agent_pkg.sv
dv/top/tb_top_test_pkg.sv
dv/checkers/lnc_credit_link_chk.sv
dv/top_bist/tb_top_bist_pkg.sv
dv/top_bist/tb_top_bist.sv
