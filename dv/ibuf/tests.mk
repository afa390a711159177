# Slot pool unit tests

TESTS += ibuf_random
ibuf_random_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_random_TOP := tb_lnc_ibuf
ibuf_random_SEEDS := 1 2 3
ibuf_random_PLUSARGS := +test=random
ibuf_random_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_routes
ibuf_routes_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_routes_TOP := tb_lnc_ibuf
ibuf_routes_SEEDS := 1
ibuf_routes_REGRESSION_SEEDS := 2 3
ibuf_routes_PLUSARGS := +test=routes
ibuf_routes_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_swap_race
ibuf_swap_race_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_swap_race_TOP := tb_lnc_ibuf
ibuf_swap_race_SEEDS := 1
ibuf_swap_race_REGRESSION_SEEDS := 2 3
ibuf_swap_race_PLUSARGS := +test=swap_race
ibuf_swap_race_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_parked
ibuf_parked_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_parked_TOP := tb_lnc_ibuf
ibuf_parked_SEEDS := 1
ibuf_parked_REGRESSION_SEEDS := 2 3
ibuf_parked_PLUSARGS := +test=parked
ibuf_parked_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_alone
ibuf_alone_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_alone_TOP := tb_lnc_ibuf
ibuf_alone_SEEDS := 1
ibuf_alone_REGRESSION_SEEDS := 2 3
ibuf_alone_PLUSARGS := +test=alone
ibuf_alone_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_shrink
ibuf_shrink_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_shrink_TOP := tb_lnc_ibuf
ibuf_shrink_SEEDS := 1
ibuf_shrink_REGRESSION_SEEDS := 2 3
ibuf_shrink_PLUSARGS := +test=shrink
ibuf_shrink_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_retire
ibuf_retire_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_retire_TOP := tb_lnc_ibuf
ibuf_retire_SEEDS := 1
ibuf_retire_REGRESSION_SEEDS := 2 3
ibuf_retire_PLUSARGS := +test=retire
ibuf_retire_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_retire_spare
ibuf_retire_spare_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_retire_spare_TOP := tb_lnc_ibuf
ibuf_retire_spare_SEEDS := 1
ibuf_retire_spare_REGRESSION_SEEDS := 2 3
ibuf_retire_spare_PLUSARGS := +test=retire_spare
ibuf_retire_spare_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_reset
ibuf_reset_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_reset_TOP := tb_lnc_ibuf
ibuf_reset_SEEDS := 1
ibuf_reset_REGRESSION_SEEDS := 2 3
ibuf_reset_PLUSARGS := +test=reset
ibuf_reset_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_flag_fault
ibuf_flag_fault_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_flag_fault_TOP := tb_lnc_ibuf
ibuf_flag_fault_SEEDS := 1
ibuf_flag_fault_REGRESSION_SEEDS := 2 3
ibuf_flag_fault_PLUSARGS := +test=flag_fault
ibuf_flag_fault_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_ecc_double
ibuf_ecc_double_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_ecc_double_TOP := tb_lnc_ibuf
ibuf_ecc_double_SEEDS := 1
ibuf_ecc_double_REGRESSION_SEEDS := 2 3
ibuf_ecc_double_PLUSARGS := +test=ecc_double
ibuf_ecc_double_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_ecc_single
ibuf_ecc_single_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_ecc_single_TOP := tb_lnc_ibuf
ibuf_ecc_single_SEEDS := 1
ibuf_ecc_single_REGRESSION_SEEDS := 2 3
ibuf_ecc_single_PLUSARGS := +test=ecc_single
ibuf_ecc_single_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_random
ibuf_local_random_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_random_TOP := tb_lnc_ibuf
ibuf_local_random_SEEDS := 1 2 3
ibuf_local_random_PLUSARGS := +test=random
ibuf_local_random_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_routes
ibuf_local_routes_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_routes_TOP := tb_lnc_ibuf
ibuf_local_routes_SEEDS := 1
ibuf_local_routes_REGRESSION_SEEDS := 2 3
ibuf_local_routes_PLUSARGS := +test=routes
ibuf_local_routes_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_swap_race
ibuf_local_swap_race_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_swap_race_TOP := tb_lnc_ibuf
ibuf_local_swap_race_SEEDS := 1
ibuf_local_swap_race_REGRESSION_SEEDS := 2 3
ibuf_local_swap_race_PLUSARGS := +test=swap_race
ibuf_local_swap_race_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_parked
ibuf_local_parked_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_parked_TOP := tb_lnc_ibuf
ibuf_local_parked_SEEDS := 1
ibuf_local_parked_REGRESSION_SEEDS := 2 3
ibuf_local_parked_PLUSARGS := +test=parked
ibuf_local_parked_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_alone
ibuf_local_alone_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_alone_TOP := tb_lnc_ibuf
ibuf_local_alone_SEEDS := 1
ibuf_local_alone_REGRESSION_SEEDS := 2 3
ibuf_local_alone_PLUSARGS := +test=alone
ibuf_local_alone_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_shrink
ibuf_local_shrink_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_shrink_TOP := tb_lnc_ibuf
ibuf_local_shrink_SEEDS := 1
ibuf_local_shrink_REGRESSION_SEEDS := 2 3
ibuf_local_shrink_PLUSARGS := +test=shrink
ibuf_local_shrink_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_retire
ibuf_local_retire_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_retire_TOP := tb_lnc_ibuf
ibuf_local_retire_SEEDS := 1
ibuf_local_retire_REGRESSION_SEEDS := 2 3
ibuf_local_retire_PLUSARGS := +test=retire
ibuf_local_retire_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_retire_spare
ibuf_local_retire_spare_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_retire_spare_TOP := tb_lnc_ibuf
ibuf_local_retire_spare_SEEDS := 1
ibuf_local_retire_spare_REGRESSION_SEEDS := 2 3
ibuf_local_retire_spare_PLUSARGS := +test=retire_spare
ibuf_local_retire_spare_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_reset
ibuf_local_reset_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_reset_TOP := tb_lnc_ibuf
ibuf_local_reset_SEEDS := 1
ibuf_local_reset_REGRESSION_SEEDS := 2 3
ibuf_local_reset_PLUSARGS := +test=reset
ibuf_local_reset_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_flag_fault
ibuf_local_flag_fault_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_flag_fault_TOP := tb_lnc_ibuf
ibuf_local_flag_fault_SEEDS := 1
ibuf_local_flag_fault_REGRESSION_SEEDS := 2 3
ibuf_local_flag_fault_PLUSARGS := +test=flag_fault
ibuf_local_flag_fault_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_ecc_double
ibuf_local_ecc_double_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_ecc_double_TOP := tb_lnc_ibuf
ibuf_local_ecc_double_SEEDS := 1
ibuf_local_ecc_double_REGRESSION_SEEDS := 2 3
ibuf_local_ecc_double_PLUSARGS := +test=ecc_double
ibuf_local_ecc_double_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_ecc_single
ibuf_local_ecc_single_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_ecc_single_TOP := tb_lnc_ibuf
ibuf_local_ecc_single_SEEDS := 1
ibuf_local_ecc_single_REGRESSION_SEEDS := 2 3
ibuf_local_ecc_single_PLUSARGS := +test=ecc_single
ibuf_local_ecc_single_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_min_random
ibuf_min_random_FLIST := dv/ibuf/tb_lnc_ibuf_min.f
ibuf_min_random_TOP := tb_lnc_ibuf
ibuf_min_random_SEEDS := 1
ibuf_min_random_REGRESSION_SEEDS := 2 3
ibuf_min_random_PLUSARGS := +test=random
ibuf_min_random_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_min_swap_race
ibuf_min_swap_race_FLIST := dv/ibuf/tb_lnc_ibuf_min.f
ibuf_min_swap_race_TOP := tb_lnc_ibuf
ibuf_min_swap_race_SEEDS := 1
ibuf_min_swap_race_REGRESSION_SEEDS := 2 3
ibuf_min_swap_race_PLUSARGS := +test=swap_race
ibuf_min_swap_race_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_min_parked
ibuf_min_parked_FLIST := dv/ibuf/tb_lnc_ibuf_min.f
ibuf_min_parked_TOP := tb_lnc_ibuf
ibuf_min_parked_SEEDS := 1
ibuf_min_parked_REGRESSION_SEEDS := 2 3
ibuf_min_parked_PLUSARGS := +test=parked
ibuf_min_parked_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_min_alone
ibuf_min_alone_FLIST := dv/ibuf/tb_lnc_ibuf_min.f
ibuf_min_alone_TOP := tb_lnc_ibuf
ibuf_min_alone_SEEDS := 1
ibuf_min_alone_REGRESSION_SEEDS := 2 3
ibuf_min_alone_PLUSARGS := +test=alone
ibuf_min_alone_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_min_shrink
ibuf_min_shrink_FLIST := dv/ibuf/tb_lnc_ibuf_min.f
ibuf_min_shrink_TOP := tb_lnc_ibuf
ibuf_min_shrink_SEEDS := 1
ibuf_min_shrink_REGRESSION_SEEDS := 2 3
ibuf_min_shrink_PLUSARGS := +test=shrink
ibuf_min_shrink_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_min_retire
ibuf_min_retire_FLIST := dv/ibuf/tb_lnc_ibuf_min.f
ibuf_min_retire_TOP := tb_lnc_ibuf
ibuf_min_retire_SEEDS := 1
ibuf_min_retire_REGRESSION_SEEDS := 2 3
ibuf_min_retire_PLUSARGS := +test=retire
ibuf_min_retire_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_min_retire_spare
ibuf_min_retire_spare_FLIST := dv/ibuf/tb_lnc_ibuf_min.f
ibuf_min_retire_spare_TOP := tb_lnc_ibuf
ibuf_min_retire_spare_SEEDS := 1
ibuf_min_retire_spare_REGRESSION_SEEDS := 2 3
ibuf_min_retire_spare_PLUSARGS := +test=retire_spare
ibuf_min_retire_spare_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_min_ecc_double
ibuf_min_ecc_double_FLIST := dv/ibuf/tb_lnc_ibuf_min.f
ibuf_min_ecc_double_TOP := tb_lnc_ibuf
ibuf_min_ecc_double_SEEDS := 1
ibuf_min_ecc_double_REGRESSION_SEEDS := 2 3
ibuf_min_ecc_double_PLUSARGS := +test=ecc_double
ibuf_min_ecc_double_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_max_random
ibuf_max_random_FLIST := dv/ibuf/tb_lnc_ibuf_max.f
ibuf_max_random_TOP := tb_lnc_ibuf
ibuf_max_random_SEEDS := 1
ibuf_max_random_REGRESSION_SEEDS := 2 3
ibuf_max_random_PLUSARGS := +test=random
ibuf_max_random_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_max_swap_race
ibuf_max_swap_race_FLIST := dv/ibuf/tb_lnc_ibuf_max.f
ibuf_max_swap_race_TOP := tb_lnc_ibuf
ibuf_max_swap_race_SEEDS := 1
ibuf_max_swap_race_REGRESSION_SEEDS := 2 3
ibuf_max_swap_race_PLUSARGS := +test=swap_race
ibuf_max_swap_race_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_max_parked
ibuf_max_parked_FLIST := dv/ibuf/tb_lnc_ibuf_max.f
ibuf_max_parked_TOP := tb_lnc_ibuf
ibuf_max_parked_SEEDS := 1
ibuf_max_parked_REGRESSION_SEEDS := 2 3
ibuf_max_parked_PLUSARGS := +test=parked
ibuf_max_parked_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_max_alone
ibuf_max_alone_FLIST := dv/ibuf/tb_lnc_ibuf_max.f
ibuf_max_alone_TOP := tb_lnc_ibuf
ibuf_max_alone_SEEDS := 1
ibuf_max_alone_REGRESSION_SEEDS := 2 3
ibuf_max_alone_PLUSARGS := +test=alone
ibuf_max_alone_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_max_shrink
ibuf_max_shrink_FLIST := dv/ibuf/tb_lnc_ibuf_max.f
ibuf_max_shrink_TOP := tb_lnc_ibuf
ibuf_max_shrink_SEEDS := 1
ibuf_max_shrink_REGRESSION_SEEDS := 2 3
ibuf_max_shrink_PLUSARGS := +test=shrink
ibuf_max_shrink_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_max_retire
ibuf_max_retire_FLIST := dv/ibuf/tb_lnc_ibuf_max.f
ibuf_max_retire_TOP := tb_lnc_ibuf
ibuf_max_retire_SEEDS := 1
ibuf_max_retire_REGRESSION_SEEDS := 2 3
ibuf_max_retire_PLUSARGS := +test=retire
ibuf_max_retire_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_max_retire_spare
ibuf_max_retire_spare_FLIST := dv/ibuf/tb_lnc_ibuf_max.f
ibuf_max_retire_spare_TOP := tb_lnc_ibuf
ibuf_max_retire_spare_SEEDS := 1
ibuf_max_retire_spare_REGRESSION_SEEDS := 2 3
ibuf_max_retire_spare_PLUSARGS := +test=retire_spare
ibuf_max_retire_spare_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_max_ecc_double
ibuf_max_ecc_double_FLIST := dv/ibuf/tb_lnc_ibuf_max.f
ibuf_max_ecc_double_TOP := tb_lnc_ibuf
ibuf_max_ecc_double_SEEDS := 1
ibuf_max_ecc_double_REGRESSION_SEEDS := 2 3
ibuf_max_ecc_double_PLUSARGS := +test=ecc_double
ibuf_max_ecc_double_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_circuit
ibuf_circuit_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_circuit_TOP := tb_lnc_ibuf
ibuf_circuit_SEEDS := 1
ibuf_circuit_REGRESSION_SEEDS := 2 3
ibuf_circuit_PLUSARGS := +test=circuit
ibuf_circuit_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_local_circuit
ibuf_local_circuit_FLIST := dv/ibuf/tb_lnc_ibuf_local.f
ibuf_local_circuit_TOP := tb_lnc_ibuf
ibuf_local_circuit_SEEDS := 1
ibuf_local_circuit_REGRESSION_SEEDS := 2 3
ibuf_local_circuit_PLUSARGS := +test=circuit
ibuf_local_circuit_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_min_circuit
ibuf_min_circuit_FLIST := dv/ibuf/tb_lnc_ibuf_min.f
ibuf_min_circuit_TOP := tb_lnc_ibuf
ibuf_min_circuit_SEEDS := 1
ibuf_min_circuit_REGRESSION_SEEDS := 2 3
ibuf_min_circuit_PLUSARGS := +test=circuit
ibuf_min_circuit_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_max_circuit
ibuf_max_circuit_FLIST := dv/ibuf/tb_lnc_ibuf_max.f
ibuf_max_circuit_TOP := tb_lnc_ibuf
ibuf_max_circuit_SEEDS := 1
ibuf_max_circuit_REGRESSION_SEEDS := 2 3
ibuf_max_circuit_PLUSARGS := +test=circuit
ibuf_max_circuit_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_cancel
ibuf_cancel_FLIST := dv/ibuf/tb_lnc_ibuf.f
ibuf_cancel_TOP := tb_lnc_ibuf
ibuf_cancel_SEEDS := 1
ibuf_cancel_REGRESSION_SEEDS := 2 3
ibuf_cancel_PLUSARGS := +test=cancel
ibuf_cancel_RANDOM_INIT := lnc_ibuf

TESTS += ibuf_min_cancel
ibuf_min_cancel_FLIST := dv/ibuf/tb_lnc_ibuf_min.f
ibuf_min_cancel_TOP := tb_lnc_ibuf
ibuf_min_cancel_SEEDS := 1
ibuf_min_cancel_REGRESSION_SEEDS := 2 3
ibuf_min_cancel_PLUSARGS := +test=cancel
ibuf_min_cancel_RANDOM_INIT := lnc_ibuf
