TESTS += ni_loopback
ni_loopback_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_loopback_TOP := tb_lnc_axi_ni
ni_loopback_SEEDS := 1
ni_loopback_REGRESSION_SEEDS := 2
ni_loopback_PLUSARGS := +test=loopback
ni_loopback_RANDOM_INIT :=

TESTS += ni_decerr
ni_decerr_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_decerr_TOP := tb_lnc_axi_ni
ni_decerr_SEEDS := 1
ni_decerr_REGRESSION_SEEDS := 2
ni_decerr_PLUSARGS := +test=decerr
ni_decerr_RANDOM_INIT :=

TESTS += ni_timeout
ni_timeout_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_timeout_TOP := tb_lnc_axi_ni
ni_timeout_SEEDS := 1
ni_timeout_REGRESSION_SEEDS := 2
ni_timeout_PLUSARGS := +test=timeout
ni_timeout_RANDOM_INIT :=

TESTS += ni_poison
ni_poison_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_poison_TOP := tb_lnc_axi_ni
ni_poison_SEEDS := 1
ni_poison_REGRESSION_SEEDS := 2
ni_poison_PLUSARGS := +test=poison
ni_poison_RANDOM_INIT :=

TESTS += ni_faults
ni_faults_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_faults_TOP := tb_lnc_axi_ni
ni_faults_SEEDS := 1
ni_faults_REGRESSION_SEEDS := 2 3
ni_faults_PLUSARGS := +test=faults
ni_faults_RANDOM_INIT :=

TESTS += ni_tile_reset
ni_tile_reset_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_tile_reset_TOP := tb_lnc_axi_ni
ni_tile_reset_SEEDS := 1
ni_tile_reset_REGRESSION_SEEDS := 2 3
ni_tile_reset_PLUSARGS := +test=tile_reset
ni_tile_reset_RANDOM_INIT :=

TESTS += ni_double_tile_reset
ni_double_tile_reset_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_double_tile_reset_TOP := tb_lnc_axi_ni
ni_double_tile_reset_SEEDS := 1
ni_double_tile_reset_REGRESSION_SEEDS := 2
ni_double_tile_reset_PLUSARGS := +test=double_tile_reset
ni_double_tile_reset_RANDOM_INIT :=

TESTS += ni_mesh_reset
ni_mesh_reset_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_mesh_reset_TOP := tb_lnc_axi_ni
ni_mesh_reset_SEEDS := 1
ni_mesh_reset_REGRESSION_SEEDS := 2 3
ni_mesh_reset_PLUSARGS := +test=mesh_reset
ni_mesh_reset_RANDOM_INIT :=

TESTS += ni_reset_first_cycle
ni_reset_first_cycle_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_reset_first_cycle_TOP := tb_lnc_axi_ni
ni_reset_first_cycle_SEEDS := 1
ni_reset_first_cycle_REGRESSION_SEEDS := 2
ni_reset_first_cycle_PLUSARGS := +test=reset_first_cycle
ni_reset_first_cycle_RANDOM_INIT :=

TESTS += ni_same_id_read
ni_same_id_read_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_same_id_read_TOP := tb_lnc_axi_ni
ni_same_id_read_SEEDS := 1
ni_same_id_read_REGRESSION_SEEDS := 2
ni_same_id_read_PLUSARGS := +test=same_id_read
ni_same_id_read_RANDOM_INIT :=

TESTS += ni_old_write
ni_old_write_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_old_write_TOP := tb_lnc_axi_ni
ni_old_write_SEEDS := 1
ni_old_write_REGRESSION_SEEDS := 2
ni_old_write_PLUSARGS := +test=old_write
ni_old_write_RANDOM_INIT :=

TESTS += ni_fused_tile
ni_fused_tile_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_fused_tile_TOP := tb_lnc_axi_ni
ni_fused_tile_SEEDS := 1
ni_fused_tile_PLUSARGS := +test=fused_tile
ni_fused_tile_RANDOM_INIT :=

TESTS += ni_loopback_w64
ni_loopback_w64_FLIST := dv/ni/tb_lnc_axi_ni_w64.f
ni_loopback_w64_TOP := tb_lnc_axi_ni
ni_loopback_w64_SEEDS := 1
ni_loopback_w64_PLUSARGS := +test=loopback +name=ni_loopback_w64
ni_loopback_w64_RANDOM_INIT :=

REGRESSION_TESTS += ni_faults_w64
ni_faults_w64_FLIST := dv/ni/tb_lnc_axi_ni_w64.f
ni_faults_w64_TOP := tb_lnc_axi_ni
ni_faults_w64_SEEDS := 1
ni_faults_w64_PLUSARGS := +test=faults +name=ni_faults_w64
ni_faults_w64_RANDOM_INIT :=

REGRESSION_TESTS += ni_loopback_w128
ni_loopback_w128_FLIST := dv/ni/tb_lnc_axi_ni_w128.f
ni_loopback_w128_TOP := tb_lnc_axi_ni
ni_loopback_w128_SEEDS := 1
ni_loopback_w128_PLUSARGS := +test=loopback +name=ni_loopback_w128
ni_loopback_w128_RANDOM_INIT :=

TESTS += ni_loopback_w512
ni_loopback_w512_FLIST := dv/ni/tb_lnc_axi_ni_w512.f
ni_loopback_w512_TOP := tb_lnc_axi_ni
ni_loopback_w512_SEEDS := 1
ni_loopback_w512_PLUSARGS := +test=loopback +name=ni_loopback_w512
ni_loopback_w512_RANDOM_INIT :=

TESTS += ni_faults_w512
ni_faults_w512_FLIST := dv/ni/tb_lnc_axi_ni_w512.f
ni_faults_w512_TOP := tb_lnc_axi_ni
ni_faults_w512_SEEDS := 1
ni_faults_w512_PLUSARGS := +test=faults +name=ni_faults_w512
ni_faults_w512_RANDOM_INIT :=

TESTS += ni_mesh_smoke
ni_mesh_smoke_FLIST := dv/ni/tb_lnc_mesh_axi_smoke.f
ni_mesh_smoke_TOP := tb_lnc_mesh_axi_smoke
ni_mesh_smoke_SEEDS := 1
ni_mesh_smoke_PLUSARGS := +count=30
ni_mesh_smoke_RANDOM_INIT :=

TESTS += ni_stalled_target
ni_stalled_target_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_stalled_target_TOP := tb_lnc_axi_ni
ni_stalled_target_SEEDS := 1
ni_stalled_target_REGRESSION_SEEDS := 2
ni_stalled_target_PLUSARGS := +test=stalled_target
ni_stalled_target_RANDOM_INIT :=

TESTS += ni_recovery_eject
ni_recovery_eject_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_recovery_eject_TOP := tb_lnc_axi_ni
ni_recovery_eject_SEEDS := 1
ni_recovery_eject_REGRESSION_SEEDS := 2
ni_recovery_eject_PLUSARGS := +test=recovery_eject +count=40
ni_recovery_eject_RANDOM_INIT :=

TESTS += ni_exclusive
ni_exclusive_FLIST := dv/ni/tb_lnc_axi_ni.f
ni_exclusive_TOP := tb_lnc_axi_ni
ni_exclusive_SEEDS := 1
ni_exclusive_REGRESSION_SEEDS := 2
ni_exclusive_PLUSARGS := +test=exclusive
ni_exclusive_RANDOM_INIT :=
