// Stream sender checker bind

bind lnc_axis_ni_send lnc_axis_ni_send_chk #(
    .CHANNELS        (CHANNELS),
    .CHANNEL_SEGMENTS(CHANNEL_SEGMENTS),
    .SEGMENT_FLITS   (SEGMENT_FLITS)
) u_send_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .beat_valid   (beat_valid),
    .beat_ready   (beat_ready),
    .desc_push    (desc_push),
    .desc_in_ready(desc_in_ready),
    .desc_valid   (desc_valid),
    .desc_ready   (desc_ready),
    .seq          (seq),
    .acked        (acked),
    .take_seg     (take_seg),
    .open         (open),
    .open_channel (4'(open_ch)),
    .unreachable  (unreachable),
    .restarting   (restarting),
    .act_open     (act_open),
    .open_units   (open_units),
    .front_marked (id_ok && !tile_dead && unreachable[c]),
    .act_retry    (act_retry),
    .slot_assign  (slot_assign),
    .slot_free    (slot_free[close_ch]),
    .close_channel(4'(close_ch)),
    .close_first  (desc_in.first),
    .close_slot   (desc_in.slot)
);

bind lnc_axis_ni_send_sync lnc_axis_ni_send_sync_chk #(
    .CHANNELS(CHANNELS)
) u_sync_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sync_valid (sync_valid),
    .sync_ready (sync_ready),
    .unreachable(unreachable),
    .probe_start(probe_start)
);

bind lnc_axis_ni_send_unit lnc_axis_ni_send_unit_chk u_unit_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .push         (push),
    .unit_in_ready(unit_in_ready)
);
