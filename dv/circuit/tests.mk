# Circuit tests

TESTS += circuit_smoke
circuit_smoke_FLIST := dv/circuit/tb_circuit.f
circuit_smoke_TOP := tb_circuit
circuit_smoke_SEEDS := 1
circuit_smoke_PLUSARGS := +test=smoke +name=circuit_smoke
circuit_smoke_RANDOM_INIT :=

TESTS += circuit_boot_link_k0
circuit_boot_link_k0_FLIST := dv/circuit/tb_circuit.f
circuit_boot_link_k0_TOP := tb_circuit
circuit_boot_link_k0_SEEDS := 1
circuit_boot_link_k0_PLUSARGS := +test=boot_link +k=0 +name=circuit_boot_link_k0
circuit_boot_link_k0_RANDOM_INIT :=

REGRESSION_TESTS += circuit_boot_link_k1
circuit_boot_link_k1_FLIST := dv/circuit/tb_circuit.f
circuit_boot_link_k1_TOP := tb_circuit
circuit_boot_link_k1_SEEDS := 1
circuit_boot_link_k1_PLUSARGS := +test=boot_link +k=1 +name=circuit_boot_link_k1
circuit_boot_link_k1_RANDOM_INIT :=

TESTS += circuit_boot_link_k2
circuit_boot_link_k2_FLIST := dv/circuit/tb_circuit.f
circuit_boot_link_k2_TOP := tb_circuit
circuit_boot_link_k2_SEEDS := 1
circuit_boot_link_k2_PLUSARGS := +test=boot_link +k=2 +name=circuit_boot_link_k2
circuit_boot_link_k2_RANDOM_INIT :=

REGRESSION_TESTS += circuit_boot_link_k3
circuit_boot_link_k3_FLIST := dv/circuit/tb_circuit.f
circuit_boot_link_k3_TOP := tb_circuit
circuit_boot_link_k3_SEEDS := 1
circuit_boot_link_k3_PLUSARGS := +test=boot_link +k=3 +name=circuit_boot_link_k3
circuit_boot_link_k3_RANDOM_INIT :=

TESTS += circuit_boot_link_k4
circuit_boot_link_k4_FLIST := dv/circuit/tb_circuit.f
circuit_boot_link_k4_TOP := tb_circuit
circuit_boot_link_k4_SEEDS := 1
circuit_boot_link_k4_PLUSARGS := +test=boot_link +k=4 +name=circuit_boot_link_k4
circuit_boot_link_k4_RANDOM_INIT :=

TESTS += circuit_case_busy_ttl_reachable
circuit_case_busy_ttl_reachable_FLIST := dv/circuit/tb_circuit_3x3_rvc1.f
circuit_case_busy_ttl_reachable_TOP := tb_circuit
circuit_case_busy_ttl_reachable_SEEDS := 1
circuit_case_busy_ttl_reachable_PLUSARGS := +test=case +case=busy_ttl_reachable +name=circuit_case_busy_ttl_reachable
circuit_case_busy_ttl_reachable_RANDOM_INIT :=

REGRESSION_TESTS += circuit_case_busy_ttl_unreachable
circuit_case_busy_ttl_unreachable_FLIST := dv/circuit/tb_circuit_3x3_rvc1.f
circuit_case_busy_ttl_unreachable_TOP := tb_circuit
circuit_case_busy_ttl_unreachable_SEEDS := 1
circuit_case_busy_ttl_unreachable_PLUSARGS := +test=case +case=busy_ttl_unreachable +name=circuit_case_busy_ttl_unreachable
circuit_case_busy_ttl_unreachable_RANDOM_INIT :=

TESTS += circuit_case_cut_fragment_complete
circuit_case_cut_fragment_complete_FLIST := dv/circuit/tb_circuit_3x3_rvc1.f
circuit_case_cut_fragment_complete_TOP := tb_circuit
circuit_case_cut_fragment_complete_SEEDS := 1
circuit_case_cut_fragment_complete_PLUSARGS := +test=case +case=cut_fragment_complete +name=circuit_case_cut_fragment_complete
circuit_case_cut_fragment_complete_RANDOM_INIT :=

REGRESSION_TESTS += circuit_case_pipe_no_bypass
circuit_case_pipe_no_bypass_FLIST := dv/circuit/tb_circuit_3x3_rvc1.f
circuit_case_pipe_no_bypass_TOP := tb_circuit
circuit_case_pipe_no_bypass_SEEDS := 1
circuit_case_pipe_no_bypass_PLUSARGS := +test=case +case=pipe_no_bypass +name=circuit_case_pipe_no_bypass
circuit_case_pipe_no_bypass_RANDOM_INIT :=

REGRESSION_TESTS += circuit_case_pipe_stall_only
circuit_case_pipe_stall_only_FLIST := dv/circuit/tb_circuit_3x3_rvc1.f
circuit_case_pipe_stall_only_TOP := tb_circuit
circuit_case_pipe_stall_only_SEEDS := 1
circuit_case_pipe_stall_only_PLUSARGS := +test=case +case=pipe_stall_only +name=circuit_case_pipe_stall_only
circuit_case_pipe_stall_only_RANDOM_INIT :=

REGRESSION_TESTS += circuit_case_stale_claim
circuit_case_stale_claim_FLIST := dv/circuit/tb_circuit_3x3_rvc1.f
circuit_case_stale_claim_TOP := tb_circuit
circuit_case_stale_claim_SEEDS := 1
circuit_case_stale_claim_PLUSARGS := +test=case +case=stale_claim +name=circuit_case_stale_claim
circuit_case_stale_claim_RANDOM_INIT :=

TESTS += circuit_case_stale_fragment_refusal
circuit_case_stale_fragment_refusal_FLIST := dv/circuit/tb_circuit_3x3_rvc1.f
circuit_case_stale_fragment_refusal_TOP := tb_circuit
circuit_case_stale_fragment_refusal_SEEDS := 1
circuit_case_stale_fragment_refusal_PLUSARGS := +test=case +case=stale_fragment_refusal +name=circuit_case_stale_fragment_refusal
circuit_case_stale_fragment_refusal_RANDOM_INIT :=

REGRESSION_TESTS += circuit_case_switch_port_retry
circuit_case_switch_port_retry_FLIST := dv/circuit/tb_circuit_3x3_rvc1.f
circuit_case_switch_port_retry_TOP := tb_circuit
circuit_case_switch_port_retry_SEEDS := 1
circuit_case_switch_port_retry_PLUSARGS := +test=case +case=switch_port_retry +name=circuit_case_switch_port_retry
circuit_case_switch_port_retry_RANDOM_INIT :=

TESTS += circuit_case_tail_release_complete
circuit_case_tail_release_complete_FLIST := dv/circuit/tb_circuit_3x3_rvc1.f
circuit_case_tail_release_complete_TOP := tb_circuit
circuit_case_tail_release_complete_SEEDS := 1
circuit_case_tail_release_complete_PLUSARGS := +test=case +case=tail_release_complete +name=circuit_case_tail_release_complete
circuit_case_tail_release_complete_RANDOM_INIT :=

TESTS += circuit_cache_fault
circuit_cache_fault_FLIST := dv/circuit/tb_circuit.f
circuit_cache_fault_TOP := tb_circuit
circuit_cache_fault_SEEDS := 1
circuit_cache_fault_PLUSARGS := +test=cache_fault +name=circuit_cache_fault
circuit_cache_fault_RANDOM_INIT :=

REGRESSION_TESTS += circuit_last_rvc
circuit_last_rvc_FLIST := dv/circuit/tb_circuit_4x4_rvc1.f
circuit_last_rvc_TOP := tb_circuit
circuit_last_rvc_SEEDS := 1
circuit_last_rvc_PLUSARGS := +test=last_rvc +name=circuit_last_rvc
circuit_last_rvc_RANDOM_INIT :=

TESTS += circuit_budget_backtrack
circuit_budget_backtrack_FLIST := dv/circuit/tb_circuit.f
circuit_budget_backtrack_TOP := tb_circuit
circuit_budget_backtrack_SEEDS := 1
circuit_budget_backtrack_PLUSARGS := +test=budget_backtrack +name=circuit_budget_backtrack
circuit_budget_backtrack_RANDOM_INIT :=

REGRESSION_TESTS += circuit_review_row7
circuit_review_row7_FLIST := dv/circuit/tb_circuit_8x8_w128.f
circuit_review_row7_TOP := tb_circuit
circuit_review_row7_SEEDS := 1
circuit_review_row7_PLUSARGS := +test=review_row7 +name=circuit_review_row7
circuit_review_row7_RANDOM_INIT :=

TESTS += circuit_unreachable
circuit_unreachable_FLIST := dv/circuit/tb_circuit.f
circuit_unreachable_TOP := tb_circuit
circuit_unreachable_SEEDS := 1
circuit_unreachable_PLUSARGS := +test=unreachable +name=circuit_unreachable
circuit_unreachable_RANDOM_INIT :=

TESTS += circuit_drain
circuit_drain_FLIST := dv/circuit/tb_circuit.f
circuit_drain_TOP := tb_circuit
circuit_drain_SEEDS := 1
circuit_drain_REGRESSION_SEEDS := 2
circuit_drain_PLUSARGS := +test=drain +links=3 +cycles=2000 +name=circuit_drain
circuit_drain_RANDOM_INIT :=

REGRESSION_TESTS += circuit_death_worm
circuit_death_worm_FLIST := dv/circuit/tb_circuit.f
circuit_death_worm_TOP := tb_circuit
circuit_death_worm_SEEDS := 1
circuit_death_worm_PLUSARGS := +test=death_worm +name=circuit_death_worm
circuit_death_worm_RANDOM_INIT :=

TESTS += circuit_death_circuit
circuit_death_circuit_FLIST := dv/circuit/tb_circuit.f
circuit_death_circuit_TOP := tb_circuit
circuit_death_circuit_SEEDS := 1
circuit_death_circuit_PLUSARGS := +test=death_circuit +name=circuit_death_circuit
circuit_death_circuit_RANDOM_INIT :=

TESTS += circuit_use_case1_short
circuit_use_case1_short_FLIST := dv/circuit/tb_circuit.f
circuit_use_case1_short_TOP := tb_circuit
circuit_use_case1_short_SEEDS := 1
circuit_use_case1_short_PLUSARGS := +test=use_case1 +warmup=300 +window=1000 +name=circuit_use_case1_short
circuit_use_case1_short_RANDOM_INIT :=

REGRESSION_TESTS += circuit_drain_8x8
circuit_drain_8x8_FLIST := dv/circuit/tb_circuit_8x8_w128.f
circuit_drain_8x8_TOP := tb_circuit
circuit_drain_8x8_SEEDS := 1
circuit_drain_8x8_REGRESSION_SEEDS := 2 3
circuit_drain_8x8_PLUSARGS := +test=drain +links=6 +routers=1 +cycles=4000 +name=circuit_drain_8x8
circuit_drain_8x8_RANDOM_INIT :=
circuit_drain_8x8_TIMEOUT := 3600

REGRESSION_TESTS += circuit_use_case1
circuit_use_case1_FLIST := dv/circuit/tb_circuit_8x8_w128.f
circuit_use_case1_TOP := tb_circuit
circuit_use_case1_SEEDS := 1
circuit_use_case1_PLUSARGS := +test=use_case1 +warmup=500 +window=3000 +name=circuit_use_case1
circuit_use_case1_RANDOM_INIT :=
circuit_use_case1_TIMEOUT := 3600
