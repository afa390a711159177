# Probe unit tests
PROBE_TESTS := probe_k0 probe_k2 probe_nack probe_busy_claim probe_complete_cache \
  probe_kill_retry probe_decerr probe_dead_uncommitted probe_dead_committed \
  probe_switch_complete probe_kill_cut probe_busy_retry probe_destination probe_input_dead probe_ttl_hold probe_turn_back probe_parallel probe_handover probe_wait probe_identity probe_k_carried \
  model_pipe_no_bypass model_pipe_stall_only probe_notice_circuit probe_verdict_launch \
  probe_verdict_kill probe_verdict_bound probe_dead_end probe_claim_kept probe_claim_cfg probe_backoff_cap \
  probe_wait_limit model_pipe_arrival_first probe_tag_reuse probe_tag_kill_behind_tail probe_tags_full

$(foreach test,$(PROBE_TESTS),$(call ci_test,$(test),dv/probe/tb_lnc_probe.f,tb_lnc_probe,1,+test=$(test)))
