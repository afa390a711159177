TESTS += router_latency
router_latency_FLIST := dv/router/tb_lnc_router.f
router_latency_TOP := tb_lnc_router
router_latency_SEEDS := 1
router_latency_PLUSARGS := +test=latency
router_latency_RANDOM_INIT := lnc_router

TESTS += router_random
router_random_FLIST := dv/router/tb_lnc_router.f
router_random_TOP := tb_lnc_router
router_random_SEEDS := 1 2 3
router_random_PLUSARGS := +test=random
router_random_RANDOM_INIT := lnc_router

TESTS += router_back_to_back
router_back_to_back_FLIST := dv/router/tb_lnc_router.f
router_back_to_back_TOP := tb_lnc_router
router_back_to_back_SEEDS := 1 2 3
router_back_to_back_PLUSARGS := +test=back_to_back
router_back_to_back_RANDOM_INIT := lnc_router

TESTS += router_saturate
router_saturate_FLIST := dv/router/tb_lnc_router.f
router_saturate_TOP := tb_lnc_router
router_saturate_SEEDS := 1 2
router_saturate_PLUSARGS := +test=saturate
router_saturate_RANDOM_INIT := lnc_router

TESTS += router_fault
router_fault_FLIST := dv/router/tb_lnc_router.f
router_fault_TOP := tb_lnc_router
router_fault_SEEDS := 1 2 3
router_fault_PLUSARGS := +test=fault
router_fault_RANDOM_INIT := lnc_router
