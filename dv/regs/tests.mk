$(call ci_test,regs_access,dv/regs/tb_lnc_regs.f,tb_lnc_regs,1 2,+test=access,,lnc_regs)
$(call ci_test,regs_counters,dv/regs/tb_lnc_regs.f,tb_lnc_regs,1 2,+test=counters,,lnc_regs)
$(call ci_test,regs_reset,dv/regs/tb_lnc_regs.f,tb_lnc_regs,1 2 3,+test=reset,,lnc_regs)
$(call ci_test,regs_fault,dv/regs/tb_lnc_regs.f,tb_lnc_regs,1 2,+test=fault,,lnc_regs)
