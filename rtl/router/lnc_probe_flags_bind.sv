// Circuit message flag checker bind

bind lnc_probe_flags lnc_probe_flags_chk #(
    .NUM_RVC(NUM_RVC)
) u_probe_flags_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .probe_arrive(probe_arrive),
    .abort_arrive(abort_arrive),
    .ack_arrive  (ack_arrive),
    .term_arrive (term_arrive),
    .ack_count   (ack_count)
);
