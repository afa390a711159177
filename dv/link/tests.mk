# Link layer tests

TESTS += link_throughput
link_throughput_FLIST := dv/link/tb_lnc_link.f
link_throughput_TOP := tb_lnc_link
link_throughput_SEEDS := 1 2 3
link_throughput_PLUSARGS := +test=throughput
link_throughput_RANDOM_INIT := lnc_link

TESTS += link_random
link_random_FLIST := dv/link/tb_lnc_link.f
link_random_TOP := tb_lnc_link
link_random_SEEDS := 1 2 3
link_random_PLUSARGS := +test=random
link_random_RANDOM_INIT := lnc_link

TESTS += link_ack_loss
link_ack_loss_FLIST := dv/link/tb_lnc_link.f
link_ack_loss_TOP := tb_lnc_link
link_ack_loss_SEEDS := 1 2 3
link_ack_loss_PLUSARGS := +test=ack_loss
link_ack_loss_RANDOM_INIT := lnc_link

TESTS += link_replay_timeout
link_replay_timeout_FLIST := dv/link/tb_lnc_link.f
link_replay_timeout_TOP := tb_lnc_link
link_replay_timeout_SEEDS := 1 2 3
link_replay_timeout_PLUSARGS := +test=replay_timeout
link_replay_timeout_RANDOM_INIT := lnc_link

TESTS += link_crc_replay
link_crc_replay_FLIST := dv/link/tb_lnc_link.f
link_crc_replay_TOP := tb_lnc_link
link_crc_replay_SEEDS := 1 2 3
link_crc_replay_PLUSARGS := +test=crc_replay
link_crc_replay_RANDOM_INIT := lnc_link

TESTS += link_mid_reset
link_mid_reset_FLIST := dv/link/tb_lnc_link.f
link_mid_reset_TOP := tb_lnc_link
link_mid_reset_SEEDS := 1 2 3
link_mid_reset_PLUSARGS := +test=mid_reset
link_mid_reset_RANDOM_INIT := lnc_link

TESTS += link_heartbeat_death
link_heartbeat_death_FLIST := dv/link/tb_lnc_link.f
link_heartbeat_death_TOP := tb_lnc_link
link_heartbeat_death_SEEDS := 1 2 3
link_heartbeat_death_PLUSARGS := +test=heartbeat_death
link_heartbeat_death_RANDOM_INIT := lnc_link

TESTS += link_error_death
link_error_death_FLIST := dv/link/tb_lnc_link.f
link_error_death_TOP := tb_lnc_link
link_error_death_SEEDS := 1 2 3
link_error_death_PLUSARGS := +test=error_death
link_error_death_RANDOM_INIT := lnc_link

TESTS += link_force_dead
link_force_dead_FLIST := dv/link/tb_lnc_link.f
link_force_dead_TOP := tb_lnc_link
link_force_dead_SEEDS := 1 2 3
link_force_dead_PLUSARGS := +test=force_dead
link_force_dead_RANDOM_INIT := lnc_link

TESTS += link_random_w64
link_random_w64_FLIST := dv/link/tb_lnc_link_w64.f
link_random_w64_TOP := tb_lnc_link
link_random_w64_SEEDS := 1 2
link_random_w64_PLUSARGS := +test=random_w64
link_random_w64_RANDOM_INIT := lnc_link

TESTS += link_random_w512
link_random_w512_FLIST := dv/link/tb_lnc_link_w512.f
link_random_w512_TOP := tb_lnc_link
link_random_w512_SEEDS := 1 2
link_random_w512_PLUSARGS := +test=random_w512
link_random_w512_RANDOM_INIT := lnc_link

TESTS += link_error_window
link_error_window_FLIST := dv/link/tb_lnc_link.f
link_error_window_TOP := tb_lnc_link
link_error_window_SEEDS := 1 2 3
link_error_window_PLUSARGS := +test=error_window
link_error_window_RANDOM_INIT := lnc_link

TESTS += link_credit_changes
link_credit_changes_FLIST := dv/link/tb_lnc_link.f
link_credit_changes_TOP := tb_lnc_link
link_credit_changes_SEEDS := 1 2 3
link_credit_changes_PLUSARGS := +test=credit_changes
link_credit_changes_RANDOM_INIT := lnc_link
