// Datapath monitor checker bind

bind lnc_probe_track lnc_probe_track_chk #(
    .NUM_RVC(NUM_RVC)
) u_probe_track_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flit_sent     (flit_sent),
    .tail_sent     (tail_sent),
    .tail_out      (tail_out),
    .record_discard(record_discard),
    .drain_timer   (drain_timer),
    .abort_timer   (abort_timer)
);
