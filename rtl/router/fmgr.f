rtl/router/lnc_fmgr.sv
