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
dv/checkers/lnc_credit_link_chk.sv
dv/top_bist/tb_bist_cost.sv
