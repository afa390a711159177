# Top-level tests of the memory build

TESTS += top_smoke
top_smoke_FLIST := dv/top/tb_top.f
top_smoke_TOP := tb_top
top_smoke_SEEDS := 1
top_smoke_PLUSARGS := +test=smoke
top_smoke_RANDOM_INIT :=

TESTS += top_random
top_random_FLIST := dv/top/tb_top.f
top_random_TOP := tb_top
top_random_SEEDS := 1
top_random_REGRESSION_SEEDS := 2
top_random_PLUSARGS := +test=random
top_random_RANDOM_INIT :=

REGRESSION_TESTS += top_same_id_reads
top_same_id_reads_FLIST := dv/top/tb_top.f
top_same_id_reads_TOP := tb_top
top_same_id_reads_SEEDS := 1
top_same_id_reads_PLUSARGS := +test=same_id_reads
top_same_id_reads_RANDOM_INIT :=

REGRESSION_TESTS += top_fifo_order
top_fifo_order_FLIST := dv/top/tb_top.f
top_fifo_order_TOP := tb_top
top_fifo_order_SEEDS := 1
top_fifo_order_PLUSARGS := +test=fifo_order
top_fifo_order_RANDOM_INIT :=

REGRESSION_TESTS += top_same_awid_writes
top_same_awid_writes_FLIST := dv/top/tb_top.f
top_same_awid_writes_TOP := tb_top
top_same_awid_writes_SEEDS := 1
top_same_awid_writes_PLUSARGS := +test=same_awid_writes
top_same_awid_writes_RANDOM_INIT :=

TESTS += top_decerr
top_decerr_FLIST := dv/top/tb_top.f
top_decerr_TOP := tb_top
top_decerr_SEEDS := 1
top_decerr_PLUSARGS := +test=decerr
top_decerr_RANDOM_INIT :=

REGRESSION_TESTS += top_slave_errors
top_slave_errors_FLIST := dv/top/tb_top.f
top_slave_errors_TOP := tb_top
top_slave_errors_SEEDS := 1
top_slave_errors_PLUSARGS := +test=slave_errors
top_slave_errors_RANDOM_INIT :=

TESTS += top_timeout
top_timeout_FLIST := dv/top/tb_top.f
top_timeout_TOP := tb_top
top_timeout_SEEDS := 1
top_timeout_PLUSARGS := +test=timeout
top_timeout_RANDOM_INIT :=

TESTS += top_ni_latency
top_ni_latency_FLIST := dv/top/tb_top.f
top_ni_latency_TOP := tb_top
top_ni_latency_SEEDS := 1
top_ni_latency_PLUSARGS := +test=ni_latency
top_ni_latency_RANDOM_INIT :=

REGRESSION_TESTS += top_mesh_reset
top_mesh_reset_FLIST := dv/top/tb_top.f
top_mesh_reset_TOP := tb_top
top_mesh_reset_SEEDS := 1
top_mesh_reset_REGRESSION_SEEDS := 2
top_mesh_reset_PLUSARGS := +test=mesh_reset
top_mesh_reset_RANDOM_INIT :=

TESTS += top_tile_reset
top_tile_reset_FLIST := dv/top/tb_top.f
top_tile_reset_TOP := tb_top
top_tile_reset_SEEDS := 1
top_tile_reset_REGRESSION_SEEDS := 2
top_tile_reset_PLUSARGS := +test=tile_reset
top_tile_reset_RANDOM_INIT :=

REGRESSION_TESTS += top_tile_reset_long_write
top_tile_reset_long_write_FLIST := dv/top/tb_top.f
top_tile_reset_long_write_TOP := tb_top
top_tile_reset_long_write_SEEDS := 1
top_tile_reset_long_write_PLUSARGS := +test=tile_reset_long_write
top_tile_reset_long_write_RANDOM_INIT :=

REGRESSION_TESTS += top_reset_order
top_reset_order_FLIST := dv/top/tb_top.f
top_reset_order_TOP := tb_top
top_reset_order_SEEDS := 1
top_reset_order_PLUSARGS := +test=reset_order
top_reset_order_RANDOM_INIT :=

TESTS += top_apb_mesh_reset
top_apb_mesh_reset_FLIST := dv/top/tb_top.f
top_apb_mesh_reset_TOP := tb_top
top_apb_mesh_reset_SEEDS := 1
top_apb_mesh_reset_PLUSARGS := +test=apb_mesh_reset
top_apb_mesh_reset_RANDOM_INIT :=

TESTS += top_regs
top_regs_FLIST := dv/top/tb_top.f
top_regs_TOP := tb_top
top_regs_SEEDS := 1
top_regs_PLUSARGS := +test=regs
top_regs_RANDOM_INIT :=

TESTS += top_fused_tile
top_fused_tile_FLIST := dv/top/tb_top.f
top_fused_tile_TOP := tb_top
top_fused_tile_SEEDS := 1
top_fused_tile_PLUSARGS := +test=fused_tile
top_fused_tile_RANDOM_INIT :=

TESTS += top_random_init
top_random_init_FLIST := dv/top/tb_top.f
top_random_init_TOP := tb_top
top_random_init_SEEDS := 1
top_random_init_PLUSARGS := +test=random_init
top_random_init_RANDOM_INIT := lnc_mesh_axi

TESTS += top_error_counters
top_error_counters_FLIST := dv/top/tb_top.f
top_error_counters_TOP := tb_top
top_error_counters_SEEDS := 1
top_error_counters_PLUSARGS := +test=error_counters
top_error_counters_RANDOM_INIT :=

# Use case 1, dead links and routers, at 4 x 4 in CI and 8 x 8 in the regression

TESTS += top_uc1_fuses
top_uc1_fuses_FLIST := dv/top/tb_top.f
top_uc1_fuses_TOP := tb_top
top_uc1_fuses_SEEDS := 1
top_uc1_fuses_PLUSARGS := +test=uc1_fuses
top_uc1_fuses_RANDOM_INIT :=

TESTS += top_uc1_kill
top_uc1_kill_FLIST := dv/top/tb_top.f
top_uc1_kill_TOP := tb_top
top_uc1_kill_SEEDS := 1
top_uc1_kill_PLUSARGS := +test=uc1_kill
top_uc1_kill_RANDOM_INIT :=

REGRESSION_TESTS += top_uc1_fuses_8x8
top_uc1_fuses_8x8_FLIST := dv/top/tb_top_8x8.f
top_uc1_fuses_8x8_TOP := tb_top
top_uc1_fuses_8x8_SEEDS := 1
top_uc1_fuses_8x8_REGRESSION_SEEDS := 2
top_uc1_fuses_8x8_PLUSARGS := +test=uc1_fuses_8x8
top_uc1_fuses_8x8_RANDOM_INIT :=
top_uc1_fuses_8x8_TIMEOUT := 1800

REGRESSION_TESTS += top_uc1_fuses_hotspot_8x8
top_uc1_fuses_hotspot_8x8_FLIST := dv/top/tb_top_8x8.f
top_uc1_fuses_hotspot_8x8_TOP := tb_top
top_uc1_fuses_hotspot_8x8_SEEDS := 1
top_uc1_fuses_hotspot_8x8_REGRESSION_SEEDS := 2
top_uc1_fuses_hotspot_8x8_PLUSARGS := +test=uc1_fuses_hotspot_8x8
top_uc1_fuses_hotspot_8x8_RANDOM_INIT :=
top_uc1_fuses_hotspot_8x8_TIMEOUT := 1800

REGRESSION_TESTS += top_uc1_kill_8x8
top_uc1_kill_8x8_FLIST := dv/top/tb_top_8x8.f
top_uc1_kill_8x8_TOP := tb_top
top_uc1_kill_8x8_SEEDS := 1
top_uc1_kill_8x8_REGRESSION_SEEDS := 2
top_uc1_kill_8x8_PLUSARGS := +test=uc1_kill_8x8
top_uc1_kill_8x8_RANDOM_INIT :=
top_uc1_kill_8x8_TIMEOUT := 1800

# Use case 3, link errors and a link that dies under a packet

TESTS += top_uc3_crc
top_uc3_crc_FLIST := dv/top/tb_top.f
top_uc3_crc_TOP := tb_top
top_uc3_crc_SEEDS := 1
top_uc3_crc_PLUSARGS := +test=uc3_crc
top_uc3_crc_RANDOM_INIT :=

TESTS += top_uc3_cut
top_uc3_cut_FLIST := dv/top/tb_top.f
top_uc3_cut_TOP := tb_top
top_uc3_cut_SEEDS := 1
top_uc3_cut_PLUSARGS := +test=uc3_cut
top_uc3_cut_RANDOM_INIT :=

REGRESSION_TESTS += top_uc3_crc_long
top_uc3_crc_long_FLIST := dv/top/tb_top.f
top_uc3_crc_long_TOP := tb_top
top_uc3_crc_long_SEEDS := 1
top_uc3_crc_long_REGRESSION_SEEDS := 2 3
top_uc3_crc_long_PLUSARGS := +test=uc3_crc_long +transactions=150 +crc_interval=25
top_uc3_crc_long_RANDOM_INIT :=
top_uc3_crc_long_TIMEOUT := 1800
