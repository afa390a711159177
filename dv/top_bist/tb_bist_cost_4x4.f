+define+TB_BIST_COST_X=4
+define+TB_BIST_COST_Y=4
-f rtl/router/router.f
-f rtl/macros/macros_sim.f
-f rtl/common/common_chk.f
rtl/router/lnc_ibuf_chk.sv
rtl/router/lnc_ibuf_bind.sv
rtl/router/lnc_link_chk.sv
rtl/router/lnc_link_bind.sv
rtl/router/lnc_alloc_chk.sv
rtl/router/lnc_alloc_in_chk.sv
rtl/router/lnc_alloc_out_chk.sv
rtl/router/lnc_alloc_bind.sv
rtl/router/lnc_xbar_out_chk.sv
rtl/router/lnc_xbar_bind.sv
rtl/router/lnc_bist_chk.sv
rtl/router/lnc_bist_bind.sv
rtl/router/lnc_fmgr_chk.sv
rtl/router/lnc_fmgr_bind.sv
rtl/router/lnc_probe_chk.sv
rtl/router/lnc_probe_switch_chk.sv
rtl/router/lnc_probe_bind.sv
dv/mesh/tb_mesh_if.sv
dv/mesh/tb_mesh_pkg.sv
dv/checkers/lnc_credit_link_chk.sv
dv/top_bist/tb_bist_cost.sv
