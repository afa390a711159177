# Arbiter grant proof

[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top lnc_arb_formal lnc_rr_arb.sv lnc_prio_rr_arb.sv lnc_arb_formal.sv
prep -top lnc_arb_formal

[files]
../rtl/common/lnc_rr_arb.sv
../rtl/common/lnc_prio_rr_arb.sv
lnc_arb_formal.sv
