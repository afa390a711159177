rtl/common/lnc_pkg.sv
rtl/common/lnc_flit_if.sv
rtl/common/lnc_credit_if.sv
rtl/common/lnc_circ_if.sv
rtl/common/lnc_link_ctl_if.sv
rtl/common/lnc_ivc_if.sv
rtl/common/lnc_ovc_if.sv
rtl/common/lnc_fault_if.sv
rtl/common/lnc_bist_if.sv
-f rtl/common/common.f
-f rtl/router/ibuf.f
-f rtl/router/link.f
rtl/router/lnc_route.sv
rtl/router/lnc_alloc_in.sv
rtl/router/lnc_alloc_out.sv
rtl/router/lnc_alloc.sv
rtl/router/lnc_xbar_out.sv
rtl/router/lnc_xbar.sv
rtl/router/lnc_router.sv
