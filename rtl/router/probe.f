rtl/router/lnc_probe_pkg.sv
rtl/router/lnc_probe_fifo.sv
rtl/router/lnc_route_cache.sv
rtl/router/lnc_probe_search.sv
rtl/router/lnc_probe_decide.sv
rtl/router/lnc_probe_switch.sv
rtl/router/lnc_probe.sv
