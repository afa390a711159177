# Allocator grant proof

[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang --top lnc_alloc_formal lnc_pkg.sv lnc_ivc_if.sv lnc_ovc_if.sv lnc_probe_in_if.sv lnc_prio_rr_arb.sv lnc_rr_arb.sv lnc_alloc_in.sv lnc_alloc_out.sv lnc_alloc.sv lnc_alloc_formal.sv
prep -top lnc_alloc_formal

[files]
../rtl/common/lnc_pkg.sv
../rtl/common/lnc_ivc_if.sv
../rtl/common/lnc_ovc_if.sv
../rtl/common/lnc_probe_in_if.sv
../rtl/common/lnc_prio_rr_arb.sv
../rtl/common/lnc_rr_arb.sv
../rtl/router/lnc_alloc_in.sv
../rtl/router/lnc_alloc_out.sv
../rtl/router/lnc_alloc.sv
lnc_alloc_formal.sv
