+incdir+dv/probe
-f rtl/common/defs.f
-f rtl/common/common.f
-f rtl/router/probe.f
-f rtl/common/common_chk.f
rtl/router/lnc_probe_chk.sv
rtl/router/lnc_probe_switch_chk.sv
rtl/router/lnc_probe_bind.sv
dv/probe/tb_lnc_probe.sv
