// Probe unit checker binds

bind lnc_probe lnc_probe_chk #(
    .NUM_VC   (NUM_VC),
    .NUM_RVC  (NUM_RVC),
    .TXQ_DEPTH(TXQ_DEPTH)
) u_probe_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .fire            (fire),
    .stall           (stall),
    .request         (request),
    .pick            (pick),
    .arrival_waiting (arrival_waiting),
    .rec_front       (rec_front),
    .drain_timer     (drain_timer),
    .decision        (decision),
    .protocol_error  (protocol_error),
    .rec             (rec),
    .out             (out),
    .rx_valid        (rx_valid),
    .rx_msg          (rx_msg),
    .probe_valid     (probe_valid),
    .probe_vc        (probe_vc),
    .arrival_valid   (arrival_valid),
    .abort_flag      (abort_flag),
    .ack_count       (ack_count),
    .term_valid      (term_valid),
    .txq_count       (txq_count),
    .record_bind_load(record_bind_load),
    .record_bind_vc  (record_bind_vc),
    .discard_q       (discard_q),
    .tile            (tile),
    .fault_map       (faults.map),
    .step_kind       (s3_kind),
    .step_term       (s3_term),
    .step_cached_cut (s3_cached_cut),
    .claim           (claim),
    .out_credit_full (out_credit_full)
);

bind lnc_probe_switch lnc_probe_switch_chk #(
    .NUM_VC (NUM_VC),
    .NUM_RVC(NUM_RVC)
) u_probe_switch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .switch_front (switch_front),
    .peek_valid   (peek_valid),
    .peek_vc      (peek_vc),
    .peek_grant   (peek_grant),
    .bind_load    (bind_load),
    .bind_vc      (bind_vc),
    .hold         (hold),
    .release_held (release_held),
    .rewind       (rewind),
    .sink_packet  (sink_packet),
    .notice_valid (notice_valid),
    .notice_vc    (notice_vc),
    .notice_head  (notice_head),
    .notice_sent  (notice_sent),
    .notice_cancel(notice_cancel),
    .notice_port  (notice_port),
    .fault_map    (fault_map)
);
