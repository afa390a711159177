rtl/router/lnc_probe_pkg.sv
rtl/router/lnc_probe_fifo.sv
rtl/router/lnc_probe_tx.sv
rtl/router/lnc_probe_claim.sv
rtl/router/lnc_probe_flags.sv
rtl/router/lnc_probe_track.sv
rtl/router/lnc_probe_events.sv
rtl/router/lnc_probe_pick.sv
rtl/router/lnc_route_cache.sv
rtl/router/lnc_probe_locate.sv
rtl/router/lnc_probe_read.sv
rtl/router/lnc_probe_search.sv
rtl/router/lnc_probe_view.sv
rtl/router/lnc_probe_decide.sv
rtl/router/lnc_probe_context.sv
rtl/router/lnc_probe_switch.sv
rtl/router/lnc_probe.sv
