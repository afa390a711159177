-f rtl/router/router.f
syn/lnc_router_syn.sv
