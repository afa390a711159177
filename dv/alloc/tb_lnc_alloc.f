rtl/common/lnc_pkg.sv
rtl/common/lnc_ivc_if.sv
rtl/common/lnc_ovc_if.sv
rtl/common/lnc_probe_in_if.sv
rtl/common/lnc_prio_rr_arb.sv
rtl/common/lnc_arb_chk.sv
rtl/common/lnc_arb_bind.sv
rtl/router/lnc_alloc_in.sv
rtl/router/lnc_alloc_out.sv
rtl/router/lnc_alloc.sv
rtl/router/lnc_alloc_chk.sv
rtl/router/lnc_alloc_in_chk.sv
rtl/router/lnc_alloc_out_chk.sv
rtl/router/lnc_alloc_bind.sv
dv/alloc/tb_lnc_alloc_pkg.sv
dv/alloc/tb_lnc_alloc.sv
