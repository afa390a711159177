TESTS += regs_access
regs_access_FLIST := dv/regs/tb_lnc_regs.f
regs_access_TOP := tb_lnc_regs
regs_access_SEEDS := 1 2
regs_access_PLUSARGS := +test=access
regs_access_RANDOM_INIT := lnc_regs

TESTS += regs_counters
regs_counters_FLIST := dv/regs/tb_lnc_regs.f
regs_counters_TOP := tb_lnc_regs
regs_counters_SEEDS := 1 2
regs_counters_PLUSARGS := +test=counters
regs_counters_RANDOM_INIT := lnc_regs

TESTS += regs_reset
regs_reset_FLIST := dv/regs/tb_lnc_regs.f
regs_reset_TOP := tb_lnc_regs
regs_reset_SEEDS := 1 2 3
regs_reset_PLUSARGS := +test=reset
regs_reset_RANDOM_INIT := lnc_regs

TESTS += regs_fault
regs_fault_FLIST := dv/regs/tb_lnc_regs.f
regs_fault_TOP := tb_lnc_regs
regs_fault_SEEDS := 1 2
regs_fault_PLUSARGS := +test=fault
regs_fault_RANDOM_INIT := lnc_regs
