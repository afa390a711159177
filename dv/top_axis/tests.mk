# Top-level tests of the stream build
# CI runs short variants; the fault tests there shorten the probe budgets, and
# with them the drain bound, through ROUTE_CFG.
$(call regression_test,top_axis_smoke,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=smoke)
$(call regression_test,top_axis_random,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=random +messages=3,2 3)
$(call regression_test,top_axis_credit_stall,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=credit_stall +messages=2)
$(call regression_test,top_axis_credit_loss,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=credit_loss +short_bounds)
$(call regression_test,top_axis_segment_loss,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=segment_loss +short_bounds)
$(call regression_test,top_axis_quiet_loss,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=quiet_loss +short_bounds)
$(call regression_test,top_axis_credit_limit,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=credit_limit)
$(call regression_test,top_axis_dest_cut,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=dest_cut +short_bounds +messages=3)
$(call regression_test,top_axis_mesh_reset,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=mesh_reset +messages=3)
$(call regression_test,top_axis_tile_reset,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=tile_reset +short_bounds +messages=3)
$(call regression_test,top_axis_perf,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=perf)
$(call regression_test,top_axis_decerr_end,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=decerr_end +short_bounds)
$(call regression_test,top_axis_uncredited_drop,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=uncredited_drop +short_bounds,,,900)

# Long runs at the reset register values
$(call regression_test,top_axis_random_long,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=random +name=top_axis_random_long +messages=40 +watchdog=400000,2 3,,3600)
$(call regression_test,top_axis_credit_stall_long,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=credit_stall +name=top_axis_credit_stall_long +messages=8 +watchdog=400000,,,3600)
$(call regression_test,top_axis_credit_loss_long,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=credit_loss +name=top_axis_credit_loss_long,2,,1800)
$(call regression_test,top_axis_segment_loss_long,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=segment_loss +name=top_axis_segment_loss_long,2,,1800)
$(call regression_test,top_axis_dest_cut_long,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=dest_cut +name=top_axis_dest_cut_long +messages=12 +watchdog=400000,2,,3600)
$(call regression_test,top_axis_mesh_reset_long,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=mesh_reset +name=top_axis_mesh_reset_long +messages=12 +watchdog=400000,2,,3600)
$(call regression_test,top_axis_tile_reset_long,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=tile_reset +name=top_axis_tile_reset_long +messages=12 +watchdog=400000,2,,3600)
$(call regression_test,top_axis_decerr_end_long,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=decerr_end +name=top_axis_decerr_end_long,2,,1800)
$(call regression_test,top_axis_uncredited_drop_long,dv/top_axis/tb_top_axis.f,tb_top_axis,1,+test=uncredited_drop +name=top_axis_uncredited_drop_long +rounds=2,2,,3600)

# The suite at the sizes and parameter extremes of the specification
# The 2 x 2 build has FLIT_W 64, NUM_VC 1 and VC_DEPTH 4, the 3 x 5 build FLIT_W 512, NUM_VC 3 and VC_DEPTH 16,
# and the 16 x 2 and 16 x 16 builds the defaults
$(call ci_test,top_axis_smoke_2x2,dv/top_axis/tb_top_axis_2x2.f,tb_top_axis,1,+test=smoke +name=top_axis_smoke_2x2)
$(call regression_test,top_axis_random_2x2,dv/top_axis/tb_top_axis_2x2.f,tb_top_axis,1,+test=random +messages=3 +name=top_axis_random_2x2,2)
$(call regression_test,top_axis_smoke_3x5,dv/top_axis/tb_top_axis_3x5.f,tb_top_axis,1,+test=smoke +name=top_axis_smoke_3x5,,,1800)
$(call regression_test,top_axis_random_3x5,dv/top_axis/tb_top_axis_3x5.f,tb_top_axis,1,+test=random +messages=3 +name=top_axis_random_3x5,2,,3600)
$(call regression_test,top_axis_smoke_16x2,dv/top_axis/tb_top_axis_16x2.f,tb_top_axis,1,+test=smoke +name=top_axis_smoke_16x2,,,1800)
$(call regression_test,top_axis_random_16x2,dv/top_axis/tb_top_axis_16x2.f,tb_top_axis,1,+test=random +messages=3 +name=top_axis_random_16x2,2,,3600)
$(call regression_test,top_axis_smoke_16x16,dv/top_axis/tb_top_axis_16x16.f,tb_top_axis,1,+test=smoke +name=top_axis_smoke_16x16,,,3600)
$(call regression_test,top_axis_random_16x16,dv/top_axis/tb_top_axis_16x16.f,tb_top_axis,1,+test=random +messages=1 +name=top_axis_random_16x16,,,3600)

# Fault and reset cases at 2 x 2 with the other parameters at their defaults
$(call ci_test,top_axis_late_segment_2x2,dv/top_axis/tb_top_axis_2x2_defaults.f,tb_top_axis,1,+test=late_segment +name=top_axis_late_segment_2x2,2 3 4 5 6)
$(call ci_test,top_axis_stale_notice_2x2,dv/top_axis/tb_top_axis_2x2_defaults.f,tb_top_axis,1,+test=stale_notice +name=top_axis_stale_notice_2x2,2 3 4)
$(call ci_test,top_axis_boundary_loss_2x2,dv/top_axis/tb_top_axis_2x2_defaults.f,tb_top_axis,6,+test=boundary_loss +name=top_axis_boundary_loss_2x2,1 2 3 4 5 7 8,,1800)
$(call ci_test,top_axis_sender_reset_2x2,dv/top_axis/tb_top_axis_2x2_defaults.f,tb_top_axis,1,+test=sender_reset +name=top_axis_sender_reset_2x2,2 3 4)
$(call ci_test,top_axis_mesh_reset_flight_2x2,dv/top_axis/tb_top_axis_2x2_defaults.f,tb_top_axis,1,+test=mesh_reset_flight +name=top_axis_mesh_reset_flight_2x2,2 3 4)

# Error and skip counts in bursts at 2 x 2 with 16 channels of 16 segments
$(call ci_test,top_axis_skip_burst_2x2,dv/top_axis/tb_top_axis_2x2_channels.f,tb_top_axis,1,+test=skip_burst +name=top_axis_skip_burst_2x2,2 3)
$(call ci_test,top_axis_decerr_burst_2x2,dv/top_axis/tb_top_axis_2x2_channels.f,tb_top_axis,1,+test=decerr_burst +messages=64 +name=top_axis_decerr_burst_2x2,2 3)
