TESTS += router_latency
router_latency_FLIST := dv/router/tb_lnc_router.f
router_latency_TOP := tb_lnc_router
router_latency_SEEDS := 1
router_latency_PLUSARGS := +test=latency
router_latency_RANDOM_INIT := lnc_router

TESTS += router_random
router_random_FLIST := dv/router/tb_lnc_router.f
router_random_TOP := tb_lnc_router
router_random_SEEDS := 1
router_random_REGRESSION_SEEDS := 2 3
router_random_PLUSARGS := +test=random
router_random_RANDOM_INIT := lnc_router

TESTS += router_back_to_back
router_back_to_back_FLIST := dv/router/tb_lnc_router.f
router_back_to_back_TOP := tb_lnc_router
router_back_to_back_SEEDS := 1
router_back_to_back_REGRESSION_SEEDS := 2 3
router_back_to_back_PLUSARGS := +test=back_to_back
router_back_to_back_RANDOM_INIT := lnc_router

TESTS += router_saturate
router_saturate_FLIST := dv/router/tb_lnc_router.f
router_saturate_TOP := tb_lnc_router
router_saturate_SEEDS := 1
router_saturate_REGRESSION_SEEDS := 2
router_saturate_PLUSARGS := +test=saturate
router_saturate_RANDOM_INIT := lnc_router

TESTS += router_fault
router_fault_FLIST := dv/router/tb_lnc_router_circuit.f
router_fault_TOP := tb_lnc_router
router_fault_SEEDS := 1
router_fault_REGRESSION_SEEDS := 2 3
router_fault_PLUSARGS := +test=fault
router_fault_RANDOM_INIT := lnc_router

TESTS += router_circuit_bind
router_circuit_bind_FLIST := dv/router/tb_lnc_router_circuit.f
router_circuit_bind_TOP := tb_lnc_router
router_circuit_bind_SEEDS := 1
router_circuit_bind_PLUSARGS := +test=circuit_bind
router_circuit_bind_RANDOM_INIT := lnc_router

TESTS += router_circuit_hold
router_circuit_hold_FLIST := dv/router/tb_lnc_router_circuit.f
router_circuit_hold_TOP := tb_lnc_router
router_circuit_hold_SEEDS := 1
router_circuit_hold_PLUSARGS := +test=circuit_hold
router_circuit_hold_RANDOM_INIT := lnc_router

TESTS += router_circuit_rewind
router_circuit_rewind_FLIST := dv/router/tb_lnc_router_circuit.f
router_circuit_rewind_TOP := tb_lnc_router
router_circuit_rewind_SEEDS := 1
router_circuit_rewind_PLUSARGS := +test=circuit_rewind
router_circuit_rewind_RANDOM_INIT := lnc_router

TESTS += router_circuit_sink
router_circuit_sink_FLIST := dv/router/tb_lnc_router_circuit.f
router_circuit_sink_TOP := tb_lnc_router
router_circuit_sink_SEEDS := 1
router_circuit_sink_PLUSARGS := +test=circuit_sink
router_circuit_sink_RANDOM_INIT := lnc_router

TESTS += router_circuit_notice
router_circuit_notice_FLIST := dv/router/tb_lnc_router_circuit.f
router_circuit_notice_TOP := tb_lnc_router
router_circuit_notice_SEEDS := 1
router_circuit_notice_PLUSARGS := +test=circuit_notice
router_circuit_notice_RANDOM_INIT := lnc_router

TESTS += router_circuit_probe
router_circuit_probe_FLIST := dv/router/tb_lnc_router_circuit.f
router_circuit_probe_TOP := tb_lnc_router
router_circuit_probe_SEEDS := 1
router_circuit_probe_PLUSARGS := +test=circuit_probe
router_circuit_probe_RANDOM_INIT := lnc_router

TESTS += router_circuit_cut
router_circuit_cut_FLIST := dv/router/tb_lnc_router_circuit.f
router_circuit_cut_TOP := tb_lnc_router
router_circuit_cut_SEEDS := 1
router_circuit_cut_PLUSARGS := +test=circuit_cut
router_circuit_cut_RANDOM_INIT := lnc_router

TESTS += router_circuit_close
router_circuit_close_FLIST := dv/router/tb_lnc_router_circuit.f
router_circuit_close_TOP := tb_lnc_router
router_circuit_close_SEEDS := 1
router_circuit_close_PLUSARGS := +test=circuit_close
router_circuit_close_RANDOM_INIT := lnc_router
