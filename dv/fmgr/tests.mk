# Fault manager tests

TESTS += fmgr_boot
fmgr_boot_FLIST := dv/fmgr/tb_lnc_fmgr.f
fmgr_boot_TOP := tb_lnc_fmgr
fmgr_boot_SEEDS := 1 2
fmgr_boot_PLUSARGS := +test=boot
fmgr_boot_RANDOM_INIT := lnc_fmgr lnc_link

TESTS += fmgr_causes
fmgr_causes_FLIST := dv/fmgr/tb_lnc_fmgr.f
fmgr_causes_TOP := tb_lnc_fmgr
fmgr_causes_SEEDS := 1 2 3
fmgr_causes_PLUSARGS := +test=causes
fmgr_causes_RANDOM_INIT := lnc_fmgr lnc_link

TESTS += fmgr_exchange
fmgr_exchange_FLIST := dv/fmgr/tb_lnc_fmgr.f
fmgr_exchange_TOP := tb_lnc_fmgr
fmgr_exchange_SEEDS := 1 2 3
fmgr_exchange_PLUSARGS := +test=exchange
fmgr_exchange_RANDOM_INIT := lnc_fmgr lnc_link

TESTS += fmgr_router_death
fmgr_router_death_FLIST := dv/fmgr/tb_lnc_fmgr.f
fmgr_router_death_TOP := tb_lnc_fmgr
fmgr_router_death_SEEDS := 1 2 3
fmgr_router_death_PLUSARGS := +test=router_death
fmgr_router_death_RANDOM_INIT := lnc_fmgr lnc_link
