# Slot test engine unit tests

TESTS += bist_faults
bist_faults_FLIST := dv/bist/tb_lnc_bist.f
bist_faults_TOP := tb_lnc_bist
bist_faults_SEEDS := 1
bist_faults_REGRESSION_SEEDS := 2 3
bist_faults_PLUSARGS := +test=faults
bist_faults_RANDOM_INIT := lnc_ibuf

TESTS += bist_min_faults
bist_min_faults_FLIST := dv/bist/tb_lnc_bist_min.f
bist_min_faults_TOP := tb_lnc_bist
bist_min_faults_SEEDS := 1
bist_min_faults_REGRESSION_SEEDS := 2 3
bist_min_faults_PLUSARGS := +test=faults
bist_min_faults_RANDOM_INIT := lnc_ibuf

TESTS += bist_local_faults
bist_local_faults_FLIST := dv/bist/tb_lnc_bist_local.f
bist_local_faults_TOP := tb_lnc_bist
bist_local_faults_SEEDS := 1
bist_local_faults_REGRESSION_SEEDS := 2 3
bist_local_faults_PLUSARGS := +test=faults
bist_local_faults_RANDOM_INIT := lnc_ibuf

TESTS += bist_min_exhaust
bist_min_exhaust_FLIST := dv/bist/tb_lnc_bist_min.f
bist_min_exhaust_TOP := tb_lnc_bist
bist_min_exhaust_SEEDS := 1
bist_min_exhaust_REGRESSION_SEEDS := 2 3
bist_min_exhaust_PLUSARGS := +test=exhaust
bist_min_exhaust_RANDOM_INIT := lnc_ibuf

TESTS += bist_local_exhaust
bist_local_exhaust_FLIST := dv/bist/tb_lnc_bist_local.f
bist_local_exhaust_TOP := tb_lnc_bist
bist_local_exhaust_SEEDS := 1
bist_local_exhaust_REGRESSION_SEEDS := 2 3
bist_local_exhaust_PLUSARGS := +test=exhaust
bist_local_exhaust_RANDOM_INIT := lnc_ibuf

TESTS += bist_coupling
bist_coupling_FLIST := dv/bist/tb_lnc_bist.f
bist_coupling_TOP := tb_lnc_bist
bist_coupling_SEEDS := 1
bist_coupling_REGRESSION_SEEDS := 2 3
bist_coupling_PLUSARGS := +test=coupling
bist_coupling_RANDOM_INIT := lnc_ibuf

TESTS += bist_min_coupling
bist_min_coupling_FLIST := dv/bist/tb_lnc_bist_min.f
bist_min_coupling_TOP := tb_lnc_bist
bist_min_coupling_SEEDS := 1
bist_min_coupling_REGRESSION_SEEDS := 2 3
bist_min_coupling_PLUSARGS := +test=coupling
bist_min_coupling_RANDOM_INIT := lnc_ibuf

TESTS += bist_tail
bist_tail_FLIST := dv/bist/tb_lnc_bist.f
bist_tail_TOP := tb_lnc_bist
bist_tail_SEEDS := 1
bist_tail_REGRESSION_SEEDS := 2 3
bist_tail_PLUSARGS := +test=tail
bist_tail_RANDOM_INIT := lnc_ibuf

TESTS += bist_min_tail
bist_min_tail_FLIST := dv/bist/tb_lnc_bist_min.f
bist_min_tail_TOP := tb_lnc_bist
bist_min_tail_SEEDS := 1
bist_min_tail_REGRESSION_SEEDS := 2 3
bist_min_tail_PLUSARGS := +test=tail
bist_min_tail_RANDOM_INIT := lnc_ibuf

TESTS += bist_circuit
bist_circuit_FLIST := dv/bist/tb_lnc_bist.f
bist_circuit_TOP := tb_lnc_bist
bist_circuit_SEEDS := 1
bist_circuit_REGRESSION_SEEDS := 2 3
bist_circuit_PLUSARGS := +test=circuit
bist_circuit_RANDOM_INIT := lnc_ibuf

TESTS += bist_local_circuit
bist_local_circuit_FLIST := dv/bist/tb_lnc_bist_local.f
bist_local_circuit_TOP := tb_lnc_bist
bist_local_circuit_SEEDS := 1
bist_local_circuit_REGRESSION_SEEDS := 2 3
bist_local_circuit_PLUSARGS := +test=circuit
bist_local_circuit_RANDOM_INIT := lnc_ibuf

TESTS += bist_mesh_2x2
bist_mesh_2x2_FLIST := dv/mesh/tb_mesh_2x2.f
bist_mesh_2x2_TOP := tb_mesh
bist_mesh_2x2_SEEDS := 1
bist_mesh_2x2_REGRESSION_SEEDS := 2
bist_mesh_2x2_PLUSARGS := +test=smoke +name=bist_mesh_2x2 +bist_period=32 +packets=150
bist_mesh_2x2_RANDOM_INIT := lnc_router

TESTS += bist_mesh_2x2_retire
bist_mesh_2x2_retire_FLIST := dv/mesh/tb_mesh_2x2.f
bist_mesh_2x2_retire_TOP := tb_mesh
bist_mesh_2x2_retire_SEEDS := 1
bist_mesh_2x2_retire_PLUSARGS := +test=smoke +name=bist_mesh_2x2_retire +bist_period=32 +bist_faults
bist_mesh_2x2_retire_RANDOM_INIT := lnc_router
