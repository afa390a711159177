-f rtl/common/defs.f
-f rtl/common/common.f
-f rtl/router/ibuf.f
-f rtl/router/link.f
-f rtl/router/fmgr.f
rtl/router/lnc_route.sv
rtl/router/lnc_alloc_in.sv
rtl/router/lnc_alloc_out.sv
rtl/router/lnc_alloc.sv
rtl/router/lnc_xbar_out.sv
rtl/router/lnc_xbar.sv
rtl/router/lnc_circ_mux.sv
rtl/router/lnc_router.sv
-f rtl/macros/macros_sim.f
-f rtl/common/common_chk.f
rtl/router/lnc_ibuf_chk.sv
rtl/router/lnc_ibuf_bind.sv
rtl/router/lnc_bist_chk.sv
rtl/router/lnc_bist_bind.sv
rtl/router/lnc_link_chk.sv
rtl/router/lnc_link_bind.sv
rtl/router/lnc_fmgr_chk.sv
rtl/router/lnc_fmgr_bind.sv
rtl/router/lnc_route_chk.sv
rtl/router/lnc_route_bind.sv
rtl/router/lnc_alloc_chk.sv
rtl/router/lnc_alloc_in_chk.sv
rtl/router/lnc_alloc_out_chk.sv
rtl/router/lnc_alloc_bind.sv
rtl/router/lnc_xbar_out_chk.sv
rtl/router/lnc_xbar_bind.sv
dv/router/tb_circuit_pkg.sv
dv/router/tb_probe_model.sv
dv/router/tb_lnc_router_pkg.sv
dv/router/tb_lnc_router.sv
