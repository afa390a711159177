# Buffer test acceptance: use case 2 at the top and the throughput cost

# Short slot periods keep a sweep of a 58-slot pool near 7,500 cycles
TOP_BIST_SHORT := +period=64 +retention=8 +window=6
$(call regression_test,top_bist_off,dv/top_bist/tb_top_bist.f,tb_top_bist,1,+test=bist_off +name=top_bist_off +cycles=3000 +window=6)
$(call regression_test,top_bist_detect,dv/top_bist/tb_top_bist.f,tb_top_bist,1,+test=bist_detect +name=top_bist_detect +sites=ram +faults=6 $(TOP_BIST_SHORT),2)
$(call regression_test,top_bist_detect_side,dv/top_bist/tb_top_bist.f,tb_top_bist,1,+test=bist_detect +name=top_bist_detect_side +sites=side +faults=6 $(TOP_BIST_SHORT))
$(call regression_test,top_bist_spares,dv/top_bist/tb_top_bist.f,tb_top_bist,1,+test=bist_spares +name=top_bist_spares +sites=ram $(TOP_BIST_SHORT))
$(call regression_test,top_bist_port_fail,dv/top_bist/tb_top_bist.f,tb_top_bist,1,+test=bist_port_fail +name=top_bist_port_fail +sites=ram +cycles=4000 $(TOP_BIST_SHORT))
$(call regression_test,top_bist_local_fail,dv/top_bist/tb_top_bist.f,tb_top_bist,1,+test=bist_local_fail +name=top_bist_local_fail +sites=ram +cycles=5000 $(TOP_BIST_SHORT))
$(call regression_test,top_bist_coupling,dv/top_bist/tb_top_bist.f,tb_top_bist,1,+test=bist_coupling +name=top_bist_coupling $(TOP_BIST_SHORT),2)
$(call regression_test,top_bist_tail,dv/top_bist/tb_top_bist.f,tb_top_bist,1,+test=bist_tail +name=top_bist_tail $(TOP_BIST_SHORT))
$(call regression_test,bist_cost_4x4,dv/top_bist/tb_bist_cost_4x4.f,tb_bist_cost,1,+name=bist_cost_4x4 +period=1024 +load=300 +warmup=500 +window=5000)

# Acceptance runs at the default BIST_PERIOD of 1,024
$(call regression_test,top_bist_acceptance,dv/top_bist/tb_top_bist.f,tb_top_bist,1,+test=bist_acceptance +name=top_bist_acceptance +sites=both +faults=8 +window=4,2,,14400)
$(call regression_test,top_bist_coupling_1024,dv/top_bist/tb_top_bist.f,tb_top_bist,1,+test=bist_coupling +name=top_bist_coupling_1024,2 3,,3600)
$(call regression_test,bist_cost,dv/top_bist/tb_bist_cost.f,tb_bist_cost,1,+name=bist_cost +period=1024 +load=300 +warmup=2000 +window=20000,2,,7200)
