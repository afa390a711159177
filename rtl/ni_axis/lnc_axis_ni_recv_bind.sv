// Stream receiver checker bind

bind lnc_axis_ni_recv lnc_axis_ni_recv_chk #(
    .CHANNELS        (CHANNELS),
    .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS)
) u_recv_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .credit_valid(credit_valid),
    .credit_ready(credit_ready),
    .seg_keep    (seg_keep),
    .wr_ch       (wr_ch),
    .wr_seq      (wr_seq),
    .start       (start),
    .start_end   (start_end),
    .pick        (pick),
    .pick_first  (slot_first[pick][pick_slot]),
    .pick_msg    (slot_msg[pick][pick_slot]),
    .open_slot   (open_slot),
    .skip        (skip),
    .close       (close),
    .head_seq    (head_seq),
    .known       (known),
    .in_msg      (in_msg),
    .quiet_end   (quiet_end),
    .hdr_pend    (hdr_pend),
    .key_valid   (key_valid),
    .discard     (discard)
);
