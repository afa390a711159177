// Allocator checker binds

bind lnc_alloc lnc_alloc_chk #(
    .NUM_PORTS(lnc_pkg::NUM_PORTS)
) u_alloc_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .va_grant_at(va_grant_at),
    .st_grant_at(st_grant_at),
    .sa_granted (sa_granted)
);

bind lnc_alloc_in lnc_alloc_in_chk #(
    .NUM_VC (NUM_VC),
    .NUM_RVC(NUM_RVC)
) u_alloc_in_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .front_valid (ivc.front_valid),
    .front_kind  (ivc.front_kind),
    .front_switch(ivc.front_switch),
    .read_valid  (ivc.read_valid),
    .read_vc     (ivc.read_vc),
    .active      (active),
    .out_port_hot(out_port_hot),
    .out_vc      (out_vc),
    .va_won      (va_won),
    .sa_granted  (sa_granted),
    .peek_grant  (peek_grant),
    .peek_vc     (peek_vc_q),
    .switch_front(switch_front_q),
    .sinking     (sinking),
    .drop_mode   (drop_mode),
    .discard     (discard_q),
    .hold        (hold),
    .bind_load   (circuit.bind_load),
    .bind_port   (circuit.bind_port),
    .bind_vc     (circuit.bind_vc),
    .rewind      (circuit.rewind),
    .sink_packet (circuit.sink_packet),
    .notice_q    (notice_q),
    .notice_sent (notice_sent),
    .read_keep   (read_keep),
    .settle      (settle),
    .recall      (recall)
);

bind lnc_alloc_out lnc_alloc_out_chk #(
    .NUM_VC (NUM_VC),
    .NUM_RVC(NUM_RVC)
) u_alloc_out_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .vc_free    (ovc.vc_free),
    .credit_ok  (ovc.credit_ok),
    .port_ready (ovc.port_ready),
    .va_valid   (ovc.va_valid),
    .va_vc      (ovc.va_vc),
    .st_valid   (ovc.st_valid),
    .st_vc      (ovc.st_vc),
    .va_vc_hot  (va_vc_hot),
    .st_vc_hot  (st_vc_hot),
    .st_grant   (st_grant),
    .sa_spec    (sa_spec),
    .nonspec_any(nonspec_any),
    .probe_send (probe_send)
);
