TESTS += alloc_random
alloc_random_FLIST := dv/alloc/tb_lnc_alloc.f
alloc_random_TOP := tb_lnc_alloc
alloc_random_SEEDS := 1
alloc_random_REGRESSION_SEEDS := 2 3
alloc_random_PLUSARGS := +test=random
alloc_random_RANDOM_INIT := lnc_alloc

TESTS += alloc_saturate
alloc_saturate_FLIST := dv/alloc/tb_lnc_alloc.f
alloc_saturate_TOP := tb_lnc_alloc
alloc_saturate_SEEDS := 1
alloc_saturate_REGRESSION_SEEDS := 2 3
alloc_saturate_PLUSARGS := +test=saturate
alloc_saturate_RANDOM_INIT := lnc_alloc

TESTS += alloc_fair
alloc_fair_FLIST := dv/alloc/tb_lnc_alloc.f
alloc_fair_TOP := tb_lnc_alloc
alloc_fair_SEEDS := 1
alloc_fair_REGRESSION_SEEDS := 2 3
alloc_fair_PLUSARGS := +test=fair
alloc_fair_RANDOM_INIT := lnc_alloc

TESTS += alloc_priority
alloc_priority_FLIST := dv/alloc/tb_lnc_alloc.f
alloc_priority_TOP := tb_lnc_alloc
alloc_priority_SEEDS := 1
alloc_priority_PLUSARGS := +test=priority
alloc_priority_RANDOM_INIT := lnc_alloc

TESTS += alloc_group_priority
alloc_group_priority_FLIST := dv/alloc/tb_lnc_alloc.f
alloc_group_priority_TOP := tb_lnc_alloc
alloc_group_priority_SEEDS := 1
alloc_group_priority_REGRESSION_SEEDS := 2 3
alloc_group_priority_PLUSARGS := +test=group_priority
alloc_group_priority_RANDOM_INIT := lnc_alloc
