# Allocator output stage proof

[tasks]
prove

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --top lnc_alloc_out_formal lnc_pkg.sv lnc_ovc_if.sv lnc_prio_rr_arb.sv lnc_alloc_out.sv lnc_alloc_out_formal.sv
prep -top lnc_alloc_out_formal

[files]
../rtl/common/lnc_pkg.sv
../rtl/common/lnc_ovc_if.sv
../rtl/common/lnc_prio_rr_arb.sv
../rtl/router/lnc_alloc_out.sv
lnc_alloc_out_formal.sv
