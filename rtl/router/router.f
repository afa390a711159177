-f rtl/common/defs.f
-f rtl/common/common.f
-f rtl/router/ibuf.f
-f rtl/router/link.f
-f rtl/router/fmgr.f
-f rtl/router/probe.f
rtl/router/lnc_route.sv
rtl/router/lnc_alloc_in.sv
rtl/router/lnc_alloc_out.sv
rtl/router/lnc_alloc.sv
rtl/router/lnc_xbar_out.sv
rtl/router/lnc_xbar.sv
rtl/router/lnc_circ_mux.sv
rtl/router/lnc_router.sv
