// Stream NI checker bind

bind lnc_axis_ni lnc_axis_ni_chk u_ni_chk (
    .clk_tile     (clk_tile),
    .rst_tile_n   (rst_tile_n),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tkeep (m_axis_tkeep),
    .m_axis_tlast (m_axis_tlast),
    .m_axis_tdest (m_axis_tdest),
    .m_axis_tid   (m_axis_tid),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready)
);

// Shared flop FIFO of the AXI NI, bound here for the stream build
bind lnc_axi_ni_fifo lnc_axi_ni_fifo_chk #(
    .DEPTH   (DEPTH),
    .RESERVED(RESERVED),
    .COUNT_W (COUNT_W)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
