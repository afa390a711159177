// Stream segment delivery checker bind

bind lnc_axis_ni_deliver lnc_axis_ni_deliver_chk u_deliver_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .tile_up   (tile_up),
    .start     (start),
    .busy      (busy),
    .q_in_valid(q_in_valid),
    .q_in_ready(q_in_ready),
    .rd_pending(rd_pending),
    .end_push  (end_push),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .delivered (delivered)
);
