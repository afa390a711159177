// AXI NI checker binds

bind lnc_axi_ni lnc_axi_ni_chk #(
    .FLIT_W (FLIT_W),
    .ADDR_W (ADDR_W),
    .NUM_VC (NUM_VC),
    .NUM_RVC(NUM_RVC)
) u_ni_chk (
    .clk_mesh     (clk_mesh),
    .rst_mesh_n   (rst_mesh_n),
    .clk_tile     (clk_tile),
    .rst_tile_n   (rst_tile_n),
    .mesh_up      (mesh_up),
    .s_axi_awid   (s_axi.awid),
    .s_axi_awaddr (s_axi.awaddr),
    .s_axi_awlen  (s_axi.awlen),
    .s_axi_awvalid(s_axi.awvalid),
    .s_axi_awready(s_axi.awready),
    .s_axi_wdata  (s_axi.wdata),
    .s_axi_wstrb  (s_axi.wstrb),
    .s_axi_wlast  (s_axi.wlast),
    .s_axi_wvalid (s_axi.wvalid),
    .s_axi_wready (s_axi.wready),
    .s_axi_bid    (s_axi.bid),
    .s_axi_bresp  (s_axi.bresp),
    .s_axi_bvalid (s_axi.bvalid),
    .s_axi_bready (s_axi.bready),
    .s_axi_arid   (s_axi.arid),
    .s_axi_araddr (s_axi.araddr),
    .s_axi_arlen  (s_axi.arlen),
    .s_axi_arvalid(s_axi.arvalid),
    .s_axi_arready(s_axi.arready),
    .s_axi_rid    (s_axi.rid),
    .s_axi_rdata  (s_axi.rdata),
    .s_axi_rresp  (s_axi.rresp),
    .s_axi_rlast  (s_axi.rlast),
    .s_axi_rvalid (s_axi.rvalid),
    .s_axi_rready (s_axi.rready),
    .m_axi_awid   (m_axi.awid),
    .m_axi_awaddr (m_axi.awaddr),
    .m_axi_awlen  (m_axi.awlen),
    .m_axi_awvalid(m_axi.awvalid),
    .m_axi_awready(m_axi.awready),
    .m_axi_wdata  (m_axi.wdata),
    .m_axi_wstrb  (m_axi.wstrb),
    .m_axi_wlast  (m_axi.wlast),
    .m_axi_wvalid (m_axi.wvalid),
    .m_axi_wready (m_axi.wready),
    .m_axi_bvalid (m_axi.bvalid),
    .m_axi_bready (m_axi.bready),
    .m_axi_arid   (m_axi.arid),
    .m_axi_araddr (m_axi.araddr),
    .m_axi_arlen  (m_axi.arlen),
    .m_axi_arvalid(m_axi.arvalid),
    .m_axi_arready(m_axi.arready),
    .m_axi_rvalid (m_axi.rvalid),
    .m_axi_rready (m_axi.rready),
    .wrq_valid    (tile_wrq_valid),
    .rsp_valid    (tile_rsp_valid),
    .inject_valid (inject.valid),
    .inject_sb    (inject.sb),
    .eject_valid  (eject.valid),
    .eject_sb     (eject.sb),
    .eject_credit (eject_credit.msg)
);

bind lnc_axi_ni_tags lnc_axi_ni_tags_chk u_tags_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .valid        (valid),
    .write        (write),
    .pending      (pending),
    .network      (network),
    .id           (id),
    .dst          (dst),
    .same_write_id(same_write_id),
    .same_read_id (same_read_id),
    .same_read_dst(same_read_dst),
    .wr_id        (wr_id),
    .rd_id        (rd_id),
    .rd_dst       (rd_dst),
    .rd_load      (rd_load),
    .wr_load      (wr_load),
    .rd_alloc_fire(rd_alloc_fire),
    .rd_tag       (rd_tag),
    .wr_alloc_fire(wr_alloc_fire),
    .wr_tag_ok    (wr_tag_ok),
    .wr_tag       (wr_tag),
    .cpl_valid    (cpl_valid),
    .cpl_tag      (cpl_tag),
    .wdone_valid  (wdone_valid),
    .wdone_tag    (wdone_tag),
    .r_free_valid (r_free_valid),
    .r_free_tag   (r_free_tag),
    .b_free_valid (b_free_valid),
    .b_free_tag   (b_free_tag)
);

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

bind lnc_axi_ni_exclusive lnc_axi_ni_exclusive_chk u_exclusive_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .paired      (paired),
    .reserve     (reserve),
    .reserve_slot(reserve_slot),
    .claim       (claim),
    .claim_slot  (claim_slot),
    .held        (held)
);

bind lnc_axi_ni_skid lnc_axi_ni_skid_chk #(
    .WIDTH(WIDTH)
) u_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .flush    (flush),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);

bind lnc_axi_ni_rob lnc_axi_ni_rob_chk #(
    .DEPTH(DEPTH)
) u_rob_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);

bind lnc_axi_ni_mesh lnc_axi_ni_mesh_chk #(
    .NUM_VC   (NUM_VC),
    .NUM_RVC  (NUM_RVC),
    .VC_DEPTH (VC_DEPTH),
    .RVC_DEPTH(RVC_DEPTH),
    .SOURCES  (SOURCES),
    .CREDIT_W (lnc_pkg::DEPTH_W + 1),
    .COUNT_W  ($clog2(lnc_pkg::DEPTH_MAX + 1))
) u_mesh_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .send          (u_inject.send),
    .sent_vc       (u_inject.sent_vc),
    .credit        (u_inject.credit),
    .src_active    (src_active),
    .src_take      (src_take),
    .abort_held    (u_inject.abort_held),
    .eject_valid   (eject.valid),
    .eject_vc      (eject.sb.vc),
    .count         (u_eject.count),
    .accept        (accept),
    .check_match   (check_match),
    .register_valid(u_tracker.register_valid),
    .register_tag  (u_tracker.register_tag),
    .tag_valid     (u_tracker.valid),
    .alloc_fire    (alloc_fire),
    .alloc_ok      (alloc_ok),
    .free_fire     (u_slots.free_fire),
    .free_slot     (u_slots.lookup_slot),
    .slot_valid    (u_slots.valid),
    .register_stamp(stamp_window[0]),
    .accept_tag    (response_head.ret.tag),
    .accept_stamp  (lnc_pkg::head_stamp(response_head)),
    .response_fresh(response_fresh),
    .request_fresh (request_fresh)
);

bind lnc_axi_ni_tracker lnc_axi_ni_tracker_chk u_tracker_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .register_valid(register_valid),
    .register_tag  (register_tag),
    .register_epoch(register_epoch),
    .slice         (slice),
    .valid         (valid),
    .orphan        (orphan),
    .generation    (generation),
    .abandoned     (abandoned),
    .accept        (accept),
    .check_match   (check_match),
    .late_take     (late_take)
);

bind lnc_axi_ni_target lnc_axi_ni_sync_chk #(
    .WIDTH(NUM_SLOTS)
) u_busy_sync_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .source (slot_busy | held),
    .sync_in(busy)
);

bind lnc_axi_ni lnc_axi_ni_sync_chk #(
    .WIDTH(NUM_TAGS)
) u_unusable_sync_chk (
    .clk    (clk_mesh),
    .rst_n  (rst_mesh_n),
    .source (tag_unusable),
    .sync_in(u_sync_unusable.d)
);
