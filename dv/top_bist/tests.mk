# Buffer test acceptance: use case 2 at the top and the throughput cost

# Short slot periods keep a sweep of a 58-slot pool near 7,500 cycles
TOP_BIST_SHORT := +period=64 +retention=8 +window=6

REGRESSION_TESTS += top_bist_off
top_bist_off_FLIST := dv/top_bist/tb_top_bist.f
top_bist_off_TOP := tb_top_bist
top_bist_off_SEEDS := 1
top_bist_off_PLUSARGS := +test=bist_off +name=top_bist_off +cycles=3000 +window=6
top_bist_off_RANDOM_INIT :=

REGRESSION_TESTS += top_bist_detect
top_bist_detect_FLIST := dv/top_bist/tb_top_bist.f
top_bist_detect_TOP := tb_top_bist
top_bist_detect_SEEDS := 1
top_bist_detect_REGRESSION_SEEDS := 2
top_bist_detect_PLUSARGS := +test=bist_detect +name=top_bist_detect +sites=ram +faults=6 $(TOP_BIST_SHORT)
top_bist_detect_RANDOM_INIT :=

REGRESSION_TESTS += top_bist_detect_side
top_bist_detect_side_FLIST := dv/top_bist/tb_top_bist.f
top_bist_detect_side_TOP := tb_top_bist
top_bist_detect_side_SEEDS := 1
top_bist_detect_side_PLUSARGS := +test=bist_detect +name=top_bist_detect_side +sites=side +faults=6 $(TOP_BIST_SHORT)
top_bist_detect_side_RANDOM_INIT :=

REGRESSION_TESTS += top_bist_spares
top_bist_spares_FLIST := dv/top_bist/tb_top_bist.f
top_bist_spares_TOP := tb_top_bist
top_bist_spares_SEEDS := 1
top_bist_spares_PLUSARGS := +test=bist_spares +name=top_bist_spares +sites=ram $(TOP_BIST_SHORT)
top_bist_spares_RANDOM_INIT :=

REGRESSION_TESTS += top_bist_port_fail
top_bist_port_fail_FLIST := dv/top_bist/tb_top_bist.f
top_bist_port_fail_TOP := tb_top_bist
top_bist_port_fail_SEEDS := 1
top_bist_port_fail_PLUSARGS := +test=bist_port_fail +name=top_bist_port_fail +sites=ram +cycles=4000 $(TOP_BIST_SHORT)
top_bist_port_fail_RANDOM_INIT :=

REGRESSION_TESTS += top_bist_local_fail
top_bist_local_fail_FLIST := dv/top_bist/tb_top_bist.f
top_bist_local_fail_TOP := tb_top_bist
top_bist_local_fail_SEEDS := 1
top_bist_local_fail_PLUSARGS := +test=bist_local_fail +name=top_bist_local_fail +sites=ram +cycles=5000 $(TOP_BIST_SHORT)
top_bist_local_fail_RANDOM_INIT :=

TESTS += top_bist_coupling
top_bist_coupling_FLIST := dv/top_bist/tb_top_bist.f
top_bist_coupling_TOP := tb_top_bist
top_bist_coupling_SEEDS := 1
top_bist_coupling_REGRESSION_SEEDS := 2
top_bist_coupling_PLUSARGS := +test=bist_coupling +name=top_bist_coupling $(TOP_BIST_SHORT)
top_bist_coupling_RANDOM_INIT :=

REGRESSION_TESTS += top_bist_tail
top_bist_tail_FLIST := dv/top_bist/tb_top_bist.f
top_bist_tail_TOP := tb_top_bist
top_bist_tail_SEEDS := 1
top_bist_tail_PLUSARGS := +test=bist_tail +name=top_bist_tail $(TOP_BIST_SHORT)
top_bist_tail_RANDOM_INIT :=

TESTS += bist_cost_4x4
bist_cost_4x4_FLIST := dv/top_bist/tb_bist_cost_4x4.f
bist_cost_4x4_TOP := tb_bist_cost
bist_cost_4x4_SEEDS := 1
bist_cost_4x4_PLUSARGS := +name=bist_cost_4x4 +period=1024 +load=300 +warmup=500 +window=5000
bist_cost_4x4_RANDOM_INIT :=

# Acceptance runs at the default BIST_PERIOD of 1,024
REGRESSION_TESTS += top_bist_acceptance
top_bist_acceptance_FLIST := dv/top_bist/tb_top_bist.f
top_bist_acceptance_TOP := tb_top_bist
top_bist_acceptance_SEEDS := 1
top_bist_acceptance_REGRESSION_SEEDS := 2
top_bist_acceptance_PLUSARGS := +test=bist_acceptance +name=top_bist_acceptance +sites=both +faults=8 +window=4
top_bist_acceptance_RANDOM_INIT :=
top_bist_acceptance_TIMEOUT := 14400

REGRESSION_TESTS += top_bist_coupling_1024
top_bist_coupling_1024_FLIST := dv/top_bist/tb_top_bist.f
top_bist_coupling_1024_TOP := tb_top_bist
top_bist_coupling_1024_SEEDS := 1
top_bist_coupling_1024_REGRESSION_SEEDS := 2 3
top_bist_coupling_1024_PLUSARGS := +test=bist_coupling +name=top_bist_coupling_1024
top_bist_coupling_1024_RANDOM_INIT :=
top_bist_coupling_1024_TIMEOUT := 3600

REGRESSION_TESTS += bist_cost
bist_cost_FLIST := dv/top_bist/tb_bist_cost.f
bist_cost_TOP := tb_bist_cost
bist_cost_SEEDS := 1
bist_cost_REGRESSION_SEEDS := 2
bist_cost_PLUSARGS := +name=bist_cost +period=1024 +load=300 +warmup=2000 +window=20000
bist_cost_RANDOM_INIT :=
bist_cost_TIMEOUT := 7200
