// Crossbar checker binds

bind lnc_xbar_out lnc_xbar_out_chk #(
    .FLIT_W (FLIT_W),
    .NUM_VC (NUM_VC),
    .NUM_RVC(NUM_RVC)
) u_xbar_out_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .in_valid    (in_valid),
    .st_valid_q  (st_valid_q),
    .st_in_port_q(st_in_port_q),
    .st_valid    (ovc.st_valid),
    .st_vc       (ovc.st_vc),
    .va_valid    (ovc.va_valid),
    .va_vc       (ovc.va_vc),
    .credit_msg  (credit.msg),
    .allocated   (allocated),
    .counter     (counter),
    .depth       (depth),
    .in_sb       (in_sb),
    .in_data     (in_data),
    .probe_take  (probe_take),
    .probe_vc    (circuit.send_vc),
    .probe_q     (probe_q),
    .ready       (ready)
);
