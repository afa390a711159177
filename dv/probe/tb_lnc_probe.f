+incdir+dv/probe
-f rtl/common/defs.f
-f rtl/common/common.f
-f rtl/router/probe.f
-f rtl/common/common_chk.f
rtl/router/lnc_probe_chk.sv
rtl/router/lnc_probe_switch_chk.sv
rtl/router/lnc_probe_context_chk.sv
rtl/router/lnc_probe_tx_chk.sv
rtl/router/lnc_probe_claim_chk.sv
rtl/router/lnc_probe_flags_chk.sv
rtl/router/lnc_probe_track_chk.sv
rtl/router/lnc_probe_bind.sv
rtl/router/lnc_probe_context_bind.sv
rtl/router/lnc_probe_tx_bind.sv
rtl/router/lnc_probe_claim_bind.sv
rtl/router/lnc_probe_flags_bind.sv
rtl/router/lnc_probe_track_bind.sv
dv/probe/tb_lnc_probe.sv
