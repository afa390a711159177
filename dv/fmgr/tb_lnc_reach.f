-f rtl/common/defs.f
-f rtl/common/common.f
-f rtl/router/fmgr.f
-f rtl/common/common_chk.f
rtl/router/lnc_fmgr_chk.sv
rtl/router/lnc_fmgr_bind.sv
dv/fmgr/tb_lnc_reach.sv
