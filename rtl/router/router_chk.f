rtl/router/lnc_ibuf_chk.sv
rtl/router/lnc_ibuf_bind.sv
rtl/router/lnc_bist_chk.sv
rtl/router/lnc_bist_bind.sv
rtl/router/lnc_link_chk.sv
rtl/router/lnc_link_bind.sv
rtl/router/lnc_route_chk.sv
rtl/router/lnc_route_bind.sv
rtl/router/lnc_alloc_chk.sv
rtl/router/lnc_alloc_in_chk.sv
rtl/router/lnc_alloc_out_chk.sv
rtl/router/lnc_alloc_bind.sv
rtl/router/lnc_xbar_out_chk.sv
rtl/router/lnc_xbar_bind.sv
rtl/router/lnc_fmgr_chk.sv
rtl/router/lnc_fmgr_bind.sv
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
