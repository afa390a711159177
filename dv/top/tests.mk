# Top-level tests of the memory build
$(call regression_test,top_smoke,dv/top/tb_top.f,tb_top,1,+test=smoke)
$(call regression_test,top_random,dv/top/tb_top.f,tb_top,1,+test=random,2)
$(call regression_test,top_same_id_reads,dv/top/tb_top.f,tb_top,1,+test=same_id_reads)
$(call regression_test,top_fifo_order,dv/top/tb_top.f,tb_top,1,+test=fifo_order)
$(call regression_test,top_same_awid_writes,dv/top/tb_top.f,tb_top,1,+test=same_awid_writes)
$(call regression_test,top_decerr,dv/top/tb_top.f,tb_top,1,+test=decerr)
$(call regression_test,top_slave_errors,dv/top/tb_top.f,tb_top,1,+test=slave_errors)
$(call regression_test,top_timeout,dv/top/tb_top.f,tb_top,1,+test=timeout)
$(call regression_test,top_ni_latency,dv/top/tb_top.f,tb_top,1,+test=ni_latency)
$(call regression_test,top_mesh_reset,dv/top/tb_top.f,tb_top,1,+test=mesh_reset,2)
$(call regression_test,top_tile_reset,dv/top/tb_top.f,tb_top,1,+test=tile_reset,2)
$(call regression_test,top_tile_reset_long_write,dv/top/tb_top.f,tb_top,1,+test=tile_reset_long_write)
$(call regression_test,top_reset_order,dv/top/tb_top.f,tb_top,1,+test=reset_order)
$(call regression_test,top_apb_mesh_reset,dv/top/tb_top.f,tb_top,1,+test=apb_mesh_reset)
$(call regression_test,top_regs,dv/top/tb_top.f,tb_top,1,+test=regs)
$(call regression_test,top_fused_tile,dv/top/tb_top.f,tb_top,1,+test=fused_tile)
$(call regression_test,top_random_init,dv/top/tb_top.f,tb_top,1,+test=random_init,,lnc_mesh_axi)
$(call regression_test,top_error_counters,dv/top/tb_top.f,tb_top,1,+test=error_counters)

# Use case 1, dead links and routers, at 4 x 4 in CI and 8 x 8 in the regression
# Seeds 1, 2 and 3 of the 8 x 8 runs are the three fault sets of the acceptance test. Each run prints a
# FIGURE line with the latency ratio, both means and the packets that switched to a circuit, and ends every
# request to an unreachable tile with DECERR within the DECERR bound.
$(call ci_test,top_uc1_fuses,dv/top/tb_top.f,tb_top,1,+test=uc1_fuses,,,900)
$(call regression_test,top_uc1_kill,dv/top/tb_top.f,tb_top,1,+test=uc1_kill)
$(call regression_test,top_uc1_fuses_8x8,dv/top/tb_top_8x8.f,tb_top,1,+test=uc1_fuses_8x8,2 3,,5400)
$(call regression_test,top_uc1_fuses_hotspot_8x8,dv/top/tb_top_8x8.f,tb_top,1,+test=uc1_fuses_hotspot_8x8,2 3,,5400)
$(call regression_test,top_uc1_kill_8x8,dv/top/tb_top_8x8.f,tb_top,1,+test=uc1_kill_8x8,2 3,,7200)

# top_uc1_fuses with the packet trace of every router and port, for dv/top/uc1_breakdown.py
$(call regression_test,top_uc1_fuses_trace,dv/top/tb_top_trace.f,tb_top,1,+test=uc1_fuses_trace +trace=build/test/top_uc1_fuses_trace.trace,,,1800)

# Use case 3, link errors and a link that dies under a packet
$(call regression_test,top_uc3_crc,dv/top/tb_top.f,tb_top,1,+test=uc3_crc)
$(call ci_test,top_uc3_cut,dv/top/tb_top.f,tb_top,1,+test=uc3_cut,,,900)
$(call regression_test,top_uc3_crc_long,dv/top/tb_top.f,tb_top,1,+test=uc3_crc_long +transactions=150 +crc_interval=25,2 3,,1800)

# Fault paths: a port that dies at a head's VC grant, notices at a dead port, K changed in operation,
# late answers to reused tags and the order after a timed-out write
$(call regression_test,top_reroute_at,dv/top/tb_top.f,tb_top,1,+test=reroute_at)
$(call regression_test,top_reroute_after,dv/top/tb_top.f,tb_top,1,+test=reroute_after)
$(call regression_test,top_reroute_before,dv/top/tb_top.f,tb_top,1,+test=reroute_before)
$(call regression_test,top_reroute_won,dv/top/tb_top.f,tb_top,1,+test=reroute_won)
$(call regression_test,top_reroute_won_late,dv/top/tb_top.f,tb_top,1,+test=reroute_won_late)
$(call regression_test,top_notice_dead_port,dv/top/tb_top.f,tb_top,1,+test=notice_dead_port)
$(call regression_test,top_k_change,dv/top/tb_top.f,tb_top,1,+test=k_change,2)
$(call regression_test,top_k_change_one,dv/top/tb_top.f,tb_top,1,+test=k_change_one,2)
$(call regression_test,top_k_change_long,dv/top/tb_top.f,tb_top,1,+test=k_change_long +transactions=200,2 3,,1800)
$(call regression_test,top_k_change_detours,dv/top/tb_top.f,tb_top,1,+test=k_change_detours,2)
$(call regression_test,top_k_change_one_detours,dv/top/tb_top.f,tb_top,1,+test=k_change_one_detours,2)
$(call regression_test,top_stale_response,dv/top/tb_top.f,tb_top,1,+test=stale_response)
$(call ci_test,top_lifetime,dv/top/tb_top_lifetime.f,tb_top_lifetime,1,+test=lifetime)
$(call regression_test,top_timeout_write_order,dv/top/tb_top.f,tb_top,1,+test=timeout_write_order)

# The detour faults of top_k_change_detours with fewer transactions, and a tile cut off under use case 1 load
$(call ci_test,top_k_change_detours_short,dv/top/tb_top.f,tb_top,1,+test=k_change_detours_short +transactions=36)
$(call ci_test,top_uc1_unreachable,dv/top/tb_top.f,tb_top,1,+test=uc1_unreachable)
$(call regression_test,top_uc1_unreachable_8x8,dv/top/tb_top_8x8.f,tb_top,1,+test=uc1_unreachable_8x8,,,5400)

# More than 16 answers lost on one tag, and the tag in use again, at the full slice and at slices of 4,096 cycles
$(call regression_test,top_tag_losses,dv/top/tb_top.f,tb_top,1,+test=tag_losses,,,86400)
$(call regression_test,top_tag_losses_short,dv/top/tb_top_short_slice.f,tb_top,1,+test=tag_losses_short,,,1800)

# The suite at the sizes and parameter extremes of the specification
# The 2 x 2 build has FLIT_W 64, NUM_VC 1 and VC_DEPTH 4, the 3 x 5 build FLIT_W 512, NUM_VC 3 and VC_DEPTH 16,
# and the 16 x 2 and 16 x 16 builds the defaults
$(call ci_test,top_smoke_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=smoke_2x2)
$(call ci_test,top_random_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=random_2x2)
$(call ci_test,top_decerr_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=decerr_2x2)
$(call ci_test,top_tile_reset_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=tile_reset_2x2)
$(call ci_test,top_regs_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=regs_2x2)
$(call ci_test,top_uc1_fuses_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=uc1_fuses_2x2)
$(call regression_test,top_smoke_3x5,dv/top/tb_top_3x5.f,tb_top,1,+test=smoke_3x5,,,1800)
$(call regression_test,top_random_3x5,dv/top/tb_top_3x5.f,tb_top,1,+test=random_3x5,,,1800)
$(call regression_test,top_decerr_3x5,dv/top/tb_top_3x5.f,tb_top,1,+test=decerr_3x5,,,1800)
$(call regression_test,top_tile_reset_3x5,dv/top/tb_top_3x5.f,tb_top,1,+test=tile_reset_3x5,,,1800)
$(call regression_test,top_regs_3x5,dv/top/tb_top_3x5.f,tb_top,1,+test=regs_3x5,,,1800)
$(call regression_test,top_uc1_fuses_3x5,dv/top/tb_top_3x5.f,tb_top,1,+test=uc1_fuses_3x5,,,1800)
$(call regression_test,top_uc1_kill_3x5,dv/top/tb_top_3x5.f,tb_top,1,+test=uc1_kill_3x5,,,1800)
$(call regression_test,top_smoke_16x2,dv/top/tb_top_16x2.f,tb_top,1,+test=smoke_16x2,,,1800)
$(call regression_test,top_random_16x2,dv/top/tb_top_16x2.f,tb_top,1,+test=random_16x2,,,1800)
$(call regression_test,top_decerr_16x2,dv/top/tb_top_16x2.f,tb_top,1,+test=decerr_16x2,,,1800)
$(call regression_test,top_tile_reset_16x2,dv/top/tb_top_16x2.f,tb_top,1,+test=tile_reset_16x2,,,1800)
$(call regression_test,top_regs_16x2,dv/top/tb_top_16x2.f,tb_top,1,+test=regs_16x2,,,1800)
# At seed 1 top_uc1_fuses_16x2 fuses links 1-17 and 26-27. Packets of row 1 that cross between columns 10
# and 11 switch at tile 26 or 27 and go around by circuits over links 10-26, 10-11 and 11-27. At 0.1 flits
# per tile and cycle, 0.026 transactions or 0.053 packets per tile and cycle, each direction offers about
# 0.09 circuits per cycle and class (eastward 11 tiles x 0.053 x 10/31, westward 5 x 0.053 x 22/31, half
# of them in each class), close to the
# C_LINK = NUM_RVC / T_HOLD of the recovery VCs of one class, about 3 / 33 = 0.09 circuits per cycle for
# circuits of five to six hops. Every transaction must complete with OKAY. top_uc1_fuses_16x2_inside offers
# 0.02 flits per tile and cycle, well inside C_LINK. top_uc1_fuses_16x2_over offers 0.2, about twice C_LINK,
# so packets around the faults may end with SLVERR by NI_TIMEOUT (+over_capacity). It checks that only
# they do, none before NI_TIMEOUT, and that no data is corrupted or duplicated.
$(call regression_test,top_uc1_fuses_16x2,dv/top/tb_top_16x2.f,tb_top,1,+test=uc1_fuses_16x2,,,5400)
$(call regression_test,top_uc1_fuses_16x2_inside,dv/top/tb_top_16x2.f,tb_top,1,+test=uc1_fuses_16x2 +load_percent=2,,,5400)
$(call regression_test,top_uc1_fuses_16x2_over,dv/top/tb_top_16x2.f,tb_top,1,+test=uc1_fuses_16x2 +over_capacity +load_percent=20,,,5400)
$(call regression_test,top_uc1_kill_16x2,dv/top/tb_top_16x2.f,tb_top,1,+test=uc1_kill_16x2,,,1800)
$(call regression_test,top_smoke_16x16,dv/top/tb_top_16x16.f,tb_top,1,+test=smoke_16x16,,,3600)
$(call regression_test,top_random_16x16,dv/top/tb_top_16x16.f,tb_top,1,+test=random_16x16 +transactions=4,,,3600)

# Groups and tiles cut off by links forced dead under use case 1 load: DECERR across the cut within the DECERR bound
$(call ci_test,top_uc1_group_cut,dv/top/tb_top.f,tb_top,1,+test=uc1_group_cut,,,900)
# top_uc1_group_cut_8x8 cuts off tiles 21, 22, 29, 30, 37 and 38 by their ten boundary links, and the seed
# draws six more dead links elsewhere. At 0.1 flits per tile and cycle (0.0263 transactions per tile and cycle)
# the group's detours alone load link 36-44 most: 0.093 circuits per cycle in each class, held 30.4 cycles on
# average by the estimates of the recovery VC hold (K = 2, 1.9 flits per packet), against
# C_LINK = NUM_RVC / T_HOLD = 3 / 30.4 = 0.099, so 0.94 of the capacity before the six other links add their
# circuits. The run computes the use of C_LINK for its whole fault set and prints it. Above 1, a transaction
# between connected tiles whose path meets a fault may end with SLVERR, and only by the NI timeout, no earlier
# than NI_TIMEOUT after its request, while every other one must end with OKAY, once and with its data.
# top_uc1_group_cut_8x8_inside offers 0.05 flits per tile and cycle, 0.47 of C_LINK on link 36-44 from the
# group alone, must be inside the capacity with its six other links as well, and must end every transaction
# between connected tiles with OKAY.
$(call regression_test,top_uc1_group_cut_8x8,dv/top/tb_top_8x8.f,tb_top,1,+test=uc1_group_cut_8x8,,,5400)
$(call regression_test,top_uc1_group_cut_8x8_inside,dv/top/tb_top_8x8.f,tb_top,1,+test=uc1_group_cut_8x8 +load_percent=5 +inside_capacity,,,5400)
$(call regression_test,top_stale_neighbor,dv/top/tb_top.f,tb_top,1,+test=stale_neighbor,,,3600)
$(call regression_test,top_decerr_afar,dv/top/tb_top.f,tb_top,1,+test=decerr_afar,,,3600)

# W, R and AR rates at s_axi between neighbors at 64-bit flits, one normal VC of 4, 8 and 16 slots
$(call regression_test,top_channel_rates_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=channel_rates_2x2)
$(call regression_test,top_channel_rates_depth8_2x2,dv/top/tb_top_2x2_depth8.f,tb_top,1,+test=channel_rates_depth8_2x2)
$(call regression_test,top_channel_rates_depth16_2x2,dv/top/tb_top_2x2_depth16.f,tb_top,1,+test=channel_rates_depth16_2x2)

# LINK_CFG and ROUTE_CFG written on every tile together in operation, with legal values only
$(call ci_test,top_link_cfg_lower_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=link_cfg_lower_2x2)
$(call regression_test,top_link_cfg_lower,dv/top/tb_top.f,tb_top,1,+test=link_cfg_lower,,,1800)
$(call ci_test,top_link_cfg_random_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=link_cfg_random_2x2,2 3 4)
$(call regression_test,top_link_cfg_random,dv/top/tb_top.f,tb_top,1,+test=link_cfg_random,2,,1800)
$(call ci_test,top_route_cfg_churn_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=route_cfg_churn_2x2,2 3 4)
$(call regression_test,top_route_cfg_churn,dv/top/tb_top.f,tb_top,1,+test=route_cfg_churn,2,,1800)

# Resets that cut a partly injected packet, write beats pending at s_axi, a request held by the target's
# slave and requests queued behind a partly sent write, at 2 x 2
$(call ci_test,top_tile_reset_inject_2x2,dv/top/tb_top_2x2.f,tb_top,2,+test=tile_reset_inject_2x2,1 3 4)
$(call ci_test,top_tile_reset_idle_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=tile_reset_idle_2x2,2 3 5)
$(call ci_test,top_mesh_reset_w_pending_2x2,dv/top/tb_top_2x2.f,tb_top,2 4,+test=mesh_reset_w_pending_2x2,1 3)
$(call ci_test,top_mesh_reset_held_2x2,dv/top/tb_top_2x2.f,tb_top,1 2,+test=mesh_reset_held_2x2,3 4)
$(call ci_test,top_mesh_reset_queued_2x2,dv/top/tb_top_2x2.f,tb_top,1 2,+test=mesh_reset_queued_2x2,3 4)

# Writes taken at s_axi whose W beats come only after one to nine mesh resets, at 2 x 2 in CI and 4 x 4
# in the regression, where one seed takes about three minutes
$(call ci_test,top_mesh_resets_before_w_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=mesh_resets_before_w_2x2,2 3 4)
$(call regression_test,top_mesh_resets_before_w,dv/top/tb_top.f,tb_top,1,+test=mesh_resets_before_w,2 3)

# One tile keeps two single-beat reads and two single-beat writes waiting at s_axi, first outside the mesh
# (DECERR from its NI), then to a neighbor's SLVERR area: CNT_DECERR and CNT_SLVERR equal the completions.
# The 4 x 4 run sets the tile clocks to the mesh period.
$(call ci_test,top_error_count_burst_2x2,dv/top/tb_top_2x2.f,tb_top,1,+test=error_count_burst_2x2 +slverr_transactions=1000,2 3)
$(call regression_test,top_error_count_burst,dv/top/tb_top.f,tb_top,1,+test=error_count_burst +transactions=1500 +tile_half_period=938,2)
