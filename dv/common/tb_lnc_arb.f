rtl/common/lnc_rr_arb.sv
rtl/common/lnc_prio_rr_arb.sv
rtl/common/lnc_arb_chk.sv
rtl/common/lnc_arb_bind.sv
dv/common/tb_lnc_arb.sv
