rtl/common/lnc_pkg.sv
rtl/common/lnc_flit_if.sv
rtl/common/lnc_credit_if.sv
rtl/common/lnc_circ_if.sv
rtl/common/lnc_link_ctl_if.sv
-f rtl/common/common.f
-f rtl/router/link.f
-f rtl/common/common_chk.f
rtl/router/lnc_link_chk.sv
rtl/router/lnc_link_bind.sv
dv/link/lnc_link_tb_if.sv
dv/link/lnc_link_tb_pkg.sv
dv/link/tb_lnc_link.sv
