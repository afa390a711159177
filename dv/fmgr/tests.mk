# Fault manager tests
$(call ci_test,fmgr_boot,dv/fmgr/tb_lnc_fmgr.f,tb_lnc_fmgr,1 2,+test=boot,,lnc_fmgr lnc_link)
$(call ci_test,fmgr_causes,dv/fmgr/tb_lnc_fmgr.f,tb_lnc_fmgr,1 2 3,+test=causes,,lnc_fmgr lnc_link)
$(call ci_test,fmgr_exchange,dv/fmgr/tb_lnc_fmgr.f,tb_lnc_fmgr,1 2 3,+test=exchange,,lnc_fmgr lnc_link)
$(call ci_test,fmgr_router_death,dv/fmgr/tb_lnc_fmgr.f,tb_lnc_fmgr,1 2 3,+test=router_death,,lnc_fmgr lnc_link)
