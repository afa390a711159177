+incdir+dv/top
-f rtl/lnc_mesh_axi.f
-f rtl/macros/macros_sim.f
-f rtl/common/common_chk.f
-f rtl/ni/ni_chk.f
rtl/router/lnc_alloc_chk.sv
rtl/router/lnc_alloc_in_chk.sv
rtl/router/lnc_alloc_out_chk.sv
rtl/router/lnc_alloc_bind.sv
rtl/router/lnc_ibuf_chk.sv
rtl/router/lnc_ibuf_bind.sv
rtl/router/lnc_bist_chk.sv
rtl/router/lnc_bist_bind.sv
rtl/router/lnc_fmgr_chk.sv
rtl/router/lnc_fmgr_bind.sv
rtl/router/lnc_probe_chk.sv
rtl/router/lnc_probe_switch_chk.sv
rtl/router/lnc_probe_bind.sv
rtl/router/lnc_link_chk.sv
rtl/router/lnc_link_bind.sv
rtl/router/lnc_route_chk.sv
rtl/router/lnc_route_bind.sv
rtl/router/lnc_xbar_out_chk.sv
rtl/router/lnc_xbar_bind.sv
rtl/regs/lnc_regs_chk.sv
rtl/regs/lnc_regs_bind.sv
dv/top/tb_top_pkg.sv
dv/top/tb_top_tile_if.sv
dv/top/tb_top_mesh_if.sv
dv/top/tb_top_agent_pkg.sv
dv/top/tb_top_test_pkg.sv
dv/top/tb_top.sv
