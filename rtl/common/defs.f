rtl/common/lnc_pkg.sv
rtl/common/lnc_flit_if.sv
rtl/common/lnc_credit_if.sv
rtl/common/lnc_circ_if.sv
rtl/common/lnc_link_ctl_if.sv
rtl/common/lnc_ivc_if.sv
rtl/common/lnc_ovc_if.sv
rtl/common/lnc_fault_if.sv
rtl/common/lnc_cfg_if.sv
rtl/common/lnc_reg_if.sv
rtl/common/lnc_bist_if.sv
rtl/common/lnc_probe_in_if.sv
rtl/common/lnc_probe_out_if.sv
