rtl/router/lnc_reach.sv
rtl/router/lnc_fmgr.sv
