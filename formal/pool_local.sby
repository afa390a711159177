# Redirection table proof, local port

[tasks]
prove

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang --top lnc_ibuf_pool_formal -G LOCAL=1 lnc_pkg.sv lnc_secded_pkg.sv lnc_ibuf_pkg.sv lnc_rr_arb.sv lnc_ibuf_vc.sv lnc_ibuf_credit.sv lnc_ibuf_pool.sv lnc_ibuf_pool_formal.sv
prep -top lnc_ibuf_pool_formal

[files]
../rtl/common/lnc_pkg.sv
../rtl/common/lnc_secded_pkg.sv
../rtl/router/lnc_ibuf_pkg.sv
../rtl/common/lnc_rr_arb.sv
../rtl/router/lnc_ibuf_vc.sv
../rtl/router/lnc_ibuf_credit.sv
../rtl/router/lnc_ibuf_pool.sv
lnc_ibuf_pool_formal.sv
