rtl/common/lnc_pkg.sv
rtl/router/lnc_route_cache.sv
dv/router/tb_lnc_route_cache.sv
