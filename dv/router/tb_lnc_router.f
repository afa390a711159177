-f rtl/router/router.f
-f rtl/macros/macros_sim.f
-f rtl/common/common_chk.f
-f rtl/router/router_chk.f
dv/router/tb_circuit_pkg.sv
dv/router/tb_lnc_router_pkg.sv
dv/router/tb_lnc_router.sv
