// Probe unit queue checker bind

bind lnc_probe_tx lnc_probe_tx_chk #(
    .NUM_RVC  (NUM_RVC),
    .TXQ_DEPTH(TXQ_DEPTH)
) u_probe_tx_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .fire        (fire),
    .decision    (decision),
    .own_dead    (own_dead),
    .txq_count   (txq_count),
    .send_valid  (send_valid),
    .probeq_count(probeq_count)
);
