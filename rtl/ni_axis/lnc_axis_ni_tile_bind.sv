// Stream NI tile side checker bind

bind lnc_axis_ni_tile lnc_axis_ni_tile_chk u_tile_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .m_beat    (m_beat),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .recv_valid(recv_valid),
    .recv_ready(recv_ready)
);
