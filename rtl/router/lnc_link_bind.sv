// Link checker bind

bind lnc_link lnc_link_chk #(
    .FLIT_W(FLIT_W)
) u_link_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .dead             (dead),
    .tx_valid         (tx_valid),
    .tx_word          (tx_word),
    .tx_ready         (tx_ready),
    .new_word         (new_word),
    .next_seq         (next_seq),
    .base_seq         (base_seq),
    .send_seq         (send_seq),
    .accepted         (accepted),
    .accepted_seq     (accepted_seq),
    .rx_flit_valid    (rx_flit.valid),
    .rx_credit_msg    (rx_credit.msg),
    .rx_circ_msg      (rx_circ.msg),
    .rx_circ_ready    (rx_circ.ready),
    .skid_overflow    (skid_overflow),
    .credit_overflow  (credit_overflow),
    .good_word        (good_word),
    .heartbeat_timeout(cfg.heartbeat_timeout),
    .silence_expired  (silence_expired),
    .error_count      (error_count),
    .current_count    (current_count),
    .bucket_count     (bucket_count)
);
