// Packet trace binds of the top testbench

bind lnc_router tb_top_router_trace #(
    .NVC(NVC)
) u_router_trace (
    .clk(clk),
    .rst_n(rst_n),
    .tile(tile),
    .write_valid({routed[4].valid, routed[3].valid, routed[2].valid, routed[1].valid, routed[0].valid}),
    .write_kind({routed[4].sb.kind, routed[3].sb.kind, routed[2].sb.kind, routed[1].sb.kind, routed[0].sb.kind}),
    .write_vc({routed[4].sb.vc, routed[3].sb.vc, routed[2].sb.vc, routed[1].sb.vc, routed[0].sb.vc}),
    .write_head({
      routed[4].data[63:0], routed[3].data[63:0], routed[2].data[63:0], routed[1].data[63:0], routed[0].data[63:0]
    }),
    .write_switch(route_switch),
    .inject_header(inject.data[191:64]),
    .read_valid({switched[4].valid, switched[3].valid, switched[2].valid, switched[1].valid, switched[0].valid}),
    .read_kind({
      switched[4].sb.kind, switched[3].sb.kind, switched[2].sb.kind, switched[1].sb.kind, switched[0].sb.kind
    }),
    .read_vc({switched[4].sb.vc, switched[3].sb.vc, switched[2].sb.vc, switched[1].sb.vc, switched[0].sb.vc}),
    .read_head({
      switched[4].data[63:0],
      switched[3].data[63:0],
      switched[2].data[63:0],
      switched[1].data[63:0],
      switched[0].data[63:0]
    }),
    .read_peek({
      pin[4].peek_head_valid,
      pin[3].peek_head_valid,
      pin[2].peek_head_valid,
      pin[1].peek_head_valid,
      pin[0].peek_head_valid
    }),
    .read_notice({
      g_input[4].notice_q, g_input[3].notice_q, g_input[2].notice_q, g_input[1].notice_q, g_input[0].notice_q
    }),
    .depart_valid({departure[4].valid, departure[3].valid, departure[2].valid, departure[1].valid, departure[0].valid}),
    .depart_kind({
      departure[4].sb.kind, departure[3].sb.kind, departure[2].sb.kind, departure[1].sb.kind, departure[0].sb.kind
    }),
    .depart_vc({departure[4].sb.vc, departure[3].sb.vc, departure[2].sb.vc, departure[1].sb.vc, departure[0].sb.vc}),
    .depart_poison({
      departure[4].sb.poison,
      departure[3].sb.poison,
      departure[2].sb.poison,
      departure[1].sb.poison,
      departure[0].sb.poison
    }),
    .depart_head({
      departure[4].data[63:0],
      departure[3].data[63:0],
      departure[2].data[63:0],
      departure[1].data[63:0],
      departure[0].data[63:0]
    }),
    .switch_front({
      pin[4].switch_front, pin[3].switch_front, pin[2].switch_front, pin[1].switch_front, pin[0].switch_front
    }),
    .bind_load({pin[4].bind_load, pin[3].bind_load, pin[2].bind_load, pin[1].bind_load, pin[0].bind_load}),
    .release_held({
      pin[4].release_held, pin[3].release_held, pin[2].release_held, pin[1].release_held, pin[0].release_held
    }),
    .rewind({pin[4].rewind, pin[3].rewind, pin[2].rewind, pin[1].rewind, pin[0].rewind}),
    .sink_packet({pin[4].sink_packet, pin[3].sink_packet, pin[2].sink_packet, pin[1].sink_packet, pin[0].sink_packet}),
    .notice_sent({pin[4].notice_sent, pin[3].notice_sent, pin[2].notice_sent, pin[1].notice_sent, pin[0].notice_sent}),
    .rx_msg({rx_probe[3].msg, rx_probe[2].msg, rx_probe[1].msg, rx_probe[0].msg}),
    .tx_msg({tx_probe[3].msg, tx_probe[2].msg, tx_probe[1].msg, tx_probe[0].msg}),
    .tx_ready({tx_probe[3].ready, tx_probe[2].ready, tx_probe[1].ready, tx_probe[0].ready})
);

bind lnc_tile_axi tb_top_tile_trace u_tile_trace (
    .clk_tile  (clk_tile),
    .rst_tile_n(rst_tile_n),
    .tile      (tile),
    .s_awvalid (s_axi_awvalid),
    .s_awready (s_axi_awready),
    .s_awid    (s_axi_awid),
    .s_awaddr  (s_axi_awaddr),
    .s_awlen   (s_axi_awlen),
    .s_arvalid (s_axi_arvalid),
    .s_arready (s_axi_arready),
    .s_arid    (s_axi_arid),
    .s_araddr  (s_axi_araddr),
    .s_arlen   (s_axi_arlen),
    .s_bvalid  (s_axi_bvalid),
    .s_bready  (s_axi_bready),
    .s_bid     (s_axi_bid),
    .s_bresp   (s_axi_bresp),
    .s_rvalid  (s_axi_rvalid),
    .s_rready  (s_axi_rready),
    .s_rlast   (s_axi_rlast),
    .s_rid     (s_axi_rid),
    .s_rresp   (s_axi_rresp),
    .m_awvalid (m_axi_awvalid),
    .m_awready (m_axi_awready),
    .m_awid    (m_axi_awid),
    .m_awaddr  (m_axi_awaddr),
    .m_arvalid (m_axi_arvalid),
    .m_arready (m_axi_arready),
    .m_arid    (m_axi_arid),
    .m_araddr  (m_axi_araddr),
    .m_bvalid  (m_axi_bvalid),
    .m_bready  (m_axi_bready),
    .m_bid     (m_axi_bid),
    .m_rvalid  (m_axi_rvalid),
    .m_rready  (m_axi_rready),
    .m_rlast   (m_axi_rlast),
    .m_rid     (m_axi_rid)
);
