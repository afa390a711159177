# Credit invariant proof

[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top lnc_credit_formal lnc_pkg.sv lnc_flit_if.sv lnc_credit_if.sv lnc_ovc_if.sv lnc_probe_out_if.sv lnc_rr_arb.sv lnc_link_credit.sv lnc_xbar_out.sv lnc_credit_formal.sv
prep -top lnc_credit_formal

[files]
../rtl/common/lnc_pkg.sv
../rtl/common/lnc_flit_if.sv
../rtl/common/lnc_credit_if.sv
../rtl/common/lnc_ovc_if.sv
../rtl/common/lnc_probe_out_if.sv
../rtl/common/lnc_rr_arb.sv
../rtl/router/lnc_link_credit.sv
../rtl/router/lnc_xbar_out.sv
lnc_credit_formal.sv
